-- Exchange messages between one master context and one slave context.
-- Time advances in Sync intervals (rule "tick"). The master launches one Sync
-- per interval, the slave at most one Delay_Req. The link loses, duplicates and
-- reorders, and a message leaves the link LIFETIME intervals after it entered.
--
-- Every message and every stored timestamp carries a launch age that the
-- hardware does not see: the number of Syncs (or Delay_Reqs) launched since
-- the one it belongs to. Ages instead of absolute launch numbers keep the state
-- space small. The invariants use them to check which launch a timestamp came
-- from, how old it is, and that no launch is used twice.

const
  SEQ_MOD: 4;
  LIFETIME: 2;
  PENDING_LIMIT: 2;
  NET_SIZE: 2;

  -- oldest launch age that may still be held anywhere
  SYNC_AGE_MAX: PENDING_LIMIT + LIFETIME + 2;
  DREQ_AGE_MAX: LIFETIME + 2;

  -- message kinds, ordered for the canonical link
  K_SYNC_ONE: 0;
  K_SYNC_TWO: 1;
  K_FOLLOW_UP: 2;
  K_DELAY_REQ: 3;
  K_DELAY_RESP: 4;

type
  seq_t: 0..SEQ_MOD-1;
  launch_t: 0..SYNC_AGE_MAX;
  age_t: 0..LIFETIME;
  kind_t: 0..4;
  slot_t: 0..NET_SIZE-1;

  msg_t: record
    valid: boolean;
    kind: kind_t;
    seq: seq_t;
    launch: launch_t;
    age: age_t;
  end;

  half_t: enum { EMPTY, WAITING, COMPLETE };

var
  net: array [slot_t] of msg_t;

  -- master
  m_seq: seq_t;
  m_fu_owed: boolean;
  m_fu_seq: seq_t;

  -- slave, Sync side
  s_last_valid: boolean;
  s_last_seq: seq_t;
  s_age: 0..PENDING_LIMIT;
  s_half: half_t;
  s_t2_launch: launch_t;
  s_t1_launch: launch_t;
  s_efu_valid: boolean;
  s_efu_seq: seq_t;
  s_efu_launch: launch_t;

  -- slave, Delay_Req side
  s_dreq_allowed: boolean;
  s_dreq_seq_next: seq_t;
  s_out_valid: boolean;
  s_out_seq: seq_t;
  s_out_launch: launch_t;
  s_t3_valid: boolean;
  s_t3_launch: launch_t;
  s_resp_valid: boolean;
  s_resp_launch: launch_t;

  -- store result in flight
  t3_busy: boolean;
  t3_seq: seq_t;
  t3_launch: launch_t;

  -- checks
  g_sync_formed_valid: boolean;
  g_sync_formed: launch_t;
  g_dreq_formed_valid: boolean;
  g_dreq_formed: launch_t;
  g_formed: boolean;

function ahead(a: seq_t; b: seq_t): boolean;
var d: 0..SEQ_MOD-1;
begin
  d := (a + SEQ_MOD - b) % SEQ_MOD;
  return d >= 1 & d < SEQ_MOD / 2;
end;

function is_sync_kind(k: kind_t): boolean;
begin
  return k = K_SYNC_ONE | k = K_SYNC_TWO | k = K_FOLLOW_UP;
end;

function msg_key(m: msg_t): 0..10000;
begin
  return (((m.kind * SEQ_MOD) + m.seq) * (SYNC_AGE_MAX + 1) + m.launch) * (LIFETIME + 1) + m.age;
end;

-- the link is kept sorted, valid slots first, so equal multisets are one state
procedure canon();
var tmp: msg_t;
    swap: boolean;
begin
  for pass: 0..NET_SIZE-2 do
    for i: 0..NET_SIZE-2 do
      swap := false;
      if !net[i].valid & net[i+1].valid then
        swap := true;
      elsif net[i].valid & net[i+1].valid then
        if msg_key(net[i]) > msg_key(net[i+1]) then
          swap := true;
        end;
      end;
      if swap then
        tmp := net[i];
        net[i] := net[i+1];
        net[i+1] := tmp;
      end;
    end;
  end;
end;

procedure clear_slot(i: slot_t);
begin
  undefine net[i];
  net[i].valid := false;
end;

-- a send into a full link is a loss
procedure send_aged(k: kind_t; s: seq_t; l: launch_t; a: age_t);
var placed: boolean;
begin
  placed := false;
  for i: slot_t do
    if !placed & !net[i].valid then
      net[i].valid := true;
      net[i].kind := k;
      net[i].seq := s;
      net[i].launch := l;
      net[i].age := a;
      placed := true;
    end;
  end;
  canon();
end;

procedure send(k: kind_t; s: seq_t; l: launch_t);
begin
  send_aged(k, s, l, 0);
end;

function older(l: launch_t; limit: launch_t): launch_t;
begin
  assert l < limit "launch age past its bound";
  return l + 1;
end;

procedure clear_sync_half();
begin
  s_half := EMPTY;
  undefine s_t2_launch;
  undefine s_t1_launch;
end;

procedure clear_efu();
begin
  s_efu_valid := false;
  undefine s_efu_seq;
  undefine s_efu_launch;
end;

procedure clear_dreq_half();
begin
  s_out_valid := false;
  undefine s_out_seq;
  undefine s_out_launch;
  s_t3_valid := false;
  undefine s_t3_launch;
  s_resp_valid := false;
  undefine s_resp_launch;
end;

-- an exchange is formed when the second half completes
procedure try_form();
begin
  if s_half = COMPLETE & s_out_valid & s_t3_valid & s_resp_valid then
    assert s_t1_launch = s_t2_launch "t1 and t2 from different Syncs";
    assert s_t3_launch = s_out_launch & s_resp_launch = s_out_launch "t3 and t4 from different Delay_Reqs";
    assert s_t2_launch <= PENDING_LIMIT + LIFETIME "stale Sync in exchange";
    assert s_out_launch = 0 "Delay_Req half not the latest";
    if g_sync_formed_valid then
      assert s_t2_launch < g_sync_formed "Sync used twice or out of order";
    end;
    if g_dreq_formed_valid then
      assert s_out_launch < g_dreq_formed "Delay_Req used twice or out of order";
    end;
    g_sync_formed_valid := true;
    g_sync_formed := s_t2_launch;
    g_dreq_formed_valid := true;
    g_dreq_formed := s_out_launch;
    g_formed := true;
    clear_sync_half();
    clear_dreq_half();
  end;
end;

-- slave handling; every case is listed, anything else is an error
procedure slave_sync(two_step: boolean; s: seq_t; l: launch_t);
begin
  if s_last_valid & !ahead(s, s_last_seq) then
    -- late or duplicate
    return;
  end;
  s_last_valid := true;
  s_last_seq := s;
  s_age := 0;
  if !two_step then
    s_half := COMPLETE;
    s_t2_launch := l;
    s_t1_launch := l;
    if s_efu_valid & !ahead(s_efu_seq, s) then
      clear_efu();
    end;
  elsif s_efu_valid & s_efu_seq = s then
    s_half := COMPLETE;
    s_t2_launch := l;
    s_t1_launch := s_efu_launch;
    clear_efu();
  else
    s_half := WAITING;
    s_t2_launch := l;
    undefine s_t1_launch;
    if s_efu_valid & !ahead(s_efu_seq, s) then
      clear_efu();
    end;
  end;
  try_form();
end;

procedure slave_follow_up(s: seq_t; l: launch_t);
begin
  switch s_half
  case WAITING:
    if s = s_last_seq then
      s_half := COMPLETE;
      s_t1_launch := l;
      try_form();
      return;
    end;
  case EMPTY, COMPLETE:
  else
    error "Follow_Up meets an unknown Sync half state";
  end;
  if !s_last_valid | ahead(s, s_last_seq) then
    s_efu_valid := true;
    s_efu_seq := s;
    s_efu_launch := l;
  end;
end;

procedure slave_delay_resp(s: seq_t; l: launch_t);
begin
  if !s_out_valid | s != s_out_seq | s_resp_valid then
    -- identity discard
    return;
  end;
  s_resp_valid := true;
  s_resp_launch := l;
  try_form();
end;

procedure slave_t3(s: seq_t; l: launch_t; hit: boolean);
begin
  if !s_out_valid | s != s_out_seq then
    -- result for a request that was replaced or ended
    return;
  end;
  if s_t3_valid then
    error "second t3 for one Delay_Req";
  end;
  if hit then
    s_t3_valid := true;
    s_t3_launch := l;
    try_form();
  else
    clear_dreq_half();
  end;
end;

startstate
begin
  for i: slot_t do
    clear_slot(i);
  end;
  m_seq := 0;
  m_fu_owed := false;
  undefine m_fu_seq;
  s_last_valid := false;
  undefine s_last_seq;
  s_age := 0;
  clear_sync_half();
  clear_efu();
  s_dreq_allowed := true;
  s_dreq_seq_next := 0;
  clear_dreq_half();
  t3_busy := false;
  undefine t3_seq;
  undefine t3_launch;
  g_sync_formed_valid := false;
  undefine g_sync_formed;
  g_dreq_formed_valid := false;
  undefine g_dreq_formed;
  g_formed := false;
end;

-- one Sync interval: age the link, launch a Sync, age the slave's pending state
ruleset two_step: boolean do
  rule "tick"
    true ==>
  begin
    g_formed := false;

    -- the link forgets old messages, every Sync launch age grows
    for i: slot_t do
      if net[i].valid then
        if net[i].age + 1 >= LIFETIME then
          clear_slot(i);
        else
          net[i].age := net[i].age + 1;
          if is_sync_kind(net[i].kind) then
            net[i].launch := older(net[i].launch, SYNC_AGE_MAX);
          end;
        end;
      end;
    end;
    if s_half != EMPTY then
      s_t2_launch := older(s_t2_launch, SYNC_AGE_MAX);
    end;
    if s_half = COMPLETE then
      s_t1_launch := older(s_t1_launch, SYNC_AGE_MAX);
    end;
    if s_efu_valid then
      s_efu_launch := older(s_efu_launch, SYNC_AGE_MAX);
    end;
    if g_sync_formed_valid then
      if g_sync_formed + 1 >= SYNC_AGE_MAX then
        g_sync_formed_valid := false;
        undefine g_sync_formed;
      else
        g_sync_formed := g_sync_formed + 1;
      end;
    end;

    -- a Follow_Up not sent by now is given up (credit timeout)
    m_fu_owed := false;
    undefine m_fu_seq;
    if two_step then
      send(K_SYNC_TWO, m_seq, 0);
      m_fu_owed := true;
      m_fu_seq := m_seq;
    else
      send(K_SYNC_ONE, m_seq, 0);
    end;
    m_seq := (m_seq + 1) % SEQ_MOD;

    -- pending age
    if s_age + 1 >= PENDING_LIMIT then
      s_age := 0;
      clear_sync_half();
      clear_efu();
      s_last_valid := false;
      undefine s_last_seq;
    else
      s_age := s_age + 1;
    end;
    s_dreq_allowed := true;
  end;
end;

rule "master sends Follow_Up"
  m_fu_owed ==>
begin
  g_formed := false;
  send(K_FOLLOW_UP, m_fu_seq, 0);
  m_fu_owed := false;
  undefine m_fu_seq;
end;

rule "slave launches Delay_Req"
  s_dreq_allowed & !t3_busy ==>
begin
  g_formed := false;
  s_dreq_allowed := false;

  -- every Delay_Req launch age grows
  for i: slot_t do
    if net[i].valid & !is_sync_kind(net[i].kind) then
      net[i].launch := older(net[i].launch, DREQ_AGE_MAX);
    end;
  end;
  canon();
  if g_dreq_formed_valid then
    if g_dreq_formed + 1 >= DREQ_AGE_MAX then
      g_dreq_formed_valid := false;
      undefine g_dreq_formed;
    else
      g_dreq_formed := g_dreq_formed + 1;
    end;
  end;

  clear_dreq_half();
  s_out_valid := true;
  s_out_seq := s_dreq_seq_next;
  s_out_launch := 0;
  send(K_DELAY_REQ, s_dreq_seq_next, 0);
  t3_busy := true;
  t3_seq := s_dreq_seq_next;
  t3_launch := 0;
  s_dreq_seq_next := (s_dreq_seq_next + 1) % SEQ_MOD;
end;

ruleset hit: boolean do
  rule "store returns t3"
    t3_busy ==>
  var s: seq_t;
      l: launch_t;
  begin
    g_formed := false;
    s := t3_seq;
    l := t3_launch;
    t3_busy := false;
    undefine t3_seq;
    undefine t3_launch;
    slave_t3(s, l, hit);
  end;
end;

ruleset i: slot_t do
  rule "link loses"
    net[i].valid ==>
  begin
    g_formed := false;
    clear_slot(i);
    canon();
  end;

  rule "link duplicates"
    net[i].valid & !net[NET_SIZE-1].valid ==>
  begin
    g_formed := false;
    -- a copy keeps the age of the original
    send_aged(net[i].kind, net[i].seq, net[i].launch, net[i].age);
  end;

  rule "deliver"
    net[i].valid ==>
  var m: msg_t;
  begin
    g_formed := false;
    m := net[i];
    clear_slot(i);
    canon();
    switch m.kind
    case K_SYNC_ONE:
      slave_sync(false, m.seq, m.launch);
    case K_SYNC_TWO:
      slave_sync(true, m.seq, m.launch);
    case K_FOLLOW_UP:
      slave_follow_up(m.seq, m.launch);
    case K_DELAY_REQ:
      -- the master's responder keeps no state
      send(K_DELAY_RESP, m.seq, m.launch);
    case K_DELAY_RESP:
      slave_delay_resp(m.seq, m.launch);
    else
      error "unexpected message kind";
    end;
  end;
end;

invariant "Sync half fields defined exactly when held"
  (s_half = EMPTY) = isundefined(s_t2_launch);

invariant "a waiting Sync half is the last accepted Sync"
  s_half = WAITING -> s_last_valid;

invariant "an early Follow_Up is ahead of the last Sync"
  (s_efu_valid & s_last_valid) -> ahead(s_efu_seq, s_last_seq);

liveness "an exchange can always be formed again"
  g_formed;
