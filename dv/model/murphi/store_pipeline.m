-- One timestamp store bank and the exchange context pipeline, cycle by cycle.
-- The switches below hold the design's values. Clearing one removes a
-- protection, and the checker then reports the counterexample that it prevents.
-- DUP_BYPASS is 0 because the design has none, and the search shows that none
-- is needed. REUSE_GUARD is an assumption on the environment, not a design feature.

const
  NUM_ENTRIES: 2;
  NUM_TOKENS: 3;
  AGE_LIMIT: 1;
  DUP_BYPASS: 0;
  FREE_BYPASS: 1;
  HOLD_UNTIL_READ: 1;
  CONSUME_OVER_AGE: 1;
  INTERLOCK_STAGES: 3;
  REUSE_GUARD: 1;

type
  EntryIdx: 0..NUM_ENTRIES-1;
  QLen: 0..NUM_ENTRIES;
  Ctx: 0..1;
  Seq: 0..1;
  Client: 0..1;
  Stage: 0..2;
  Age: 0..AGE_LIMIT-1;
  Gap: 0..2;
  Tok: scalarset(NUM_TOKENS);

  Kind: enum {K_SYNC, K_DREQ};
  Cons: enum {C_STORE, C_XCHG};
  EState: enum {E_FREE, E_VALID, E_READING};
  TState: enum {T_FREE, T_INS, T_STORED, T_READ, T_OUT};
  DState: enum {D_IDLE, D_LAUNCHED, D_WAIT};
  EvKind: enum {EV_RESULT, EV_NOTE, EV_SYNC, EV_LAUNCH};
  EnvEv: enum {N_NONE, N_RX, N_TX, N_RXTX, N_TICK, N_FLUSH, N_MRX, N_LAUNCH, N_LOSE};

  Key: record
    ctx: Ctx;
    kind: Kind;
    seq: Seq;
  end;

  Entry: record
    st: EState;
    pend: boolean;
    key: Key;
    age: Age;
    tok: Tok;
  end;

  Ins: record
    v: boolean;
    key: Key;
    cons: Cons;
    tok: Tok;
  end;

  Ins2: record
    v: boolean;
    key: Key;
    cons: Cons;
    tok: Tok;
    dup: boolean;
    full: boolean;
    idx: EntryIdx;
  end;

  Req: record
    v: boolean;
    key: Key;
  end;

  LookA: record
    v: boolean;
    client: Client;
    key: Key;
    held: Gap;
  end;

  Look: record
    v: boolean;
    client: Client;
    key: Key;
    hit: boolean;
    idx: EntryIdx;
    tok: Tok;
  end;

  Context: record
    has_t2: boolean;
    dst: DState;
    dseq: Seq;
    nseq: Seq;
  end;

  XEv: record
    v: boolean;
    ev: EvKind;
    ctx: Ctx;
    hit: boolean;
    tok: Tok;
    key: Key;
    data: Context;
  end;

var
  -- store bank
  entry: array [EntryIdx] of Entry;
  ram: array [EntryIdx] of Tok;
  ram_q: Tok;
  skid: Ins;
  i1: Ins;
  i2: Ins2;
  rx_gap: Gap;
  tx_gap: Gap;
  req: array [Client] of Req;
  rr: Client;
  la: LookA;
  l2: Look;
  l3: Look;
  res: Look;
  -- pending entries in insert order, and the release of the one taken in the cycle before
  oq: array [EntryIdx] of EntryIdx;
  oqn: QLen;
  rel: record v: boolean; idx: EntryIdx; end;

  -- ghost state
  tokst: array [Tok] of TState;
  tokkey: array [Tok] of Key;
  lost: array [Ctx] of array [Seq] of boolean;

  -- msg_rx
  mout: boolean;
  smsg: record v: boolean; ctx: Ctx; has: boolean; tok: Tok; end;

  -- exchange contexts
  ctx: array [Ctx] of Context;
  xp: array [Stage] of XEv;
  xres: record v: boolean; hit: boolean; tok: Tok; key: Key; end;
  xout: boolean;
  lreq: array [Ctx] of boolean;
  txp: array [Ctx] of record v: boolean; seq: Seq; end;

  -- inputs of the current cycle
  inp: record ev: EnvEv; c: Ctx; rt: Tok; tt: Tok; end;

function KeyEq(a: Key; b: Key): boolean;
begin
  return a.ctx = b.ctx & a.kind = b.kind & a.seq = b.seq;
end;

function MakeKey(c: Ctx; k: Kind; s: Seq): Key;
var x: Key;
begin
  x.ctx := c;
  x.kind := k;
  x.seq := s;
  return x;
end;

function CtxEq(a: Context; b: Context): boolean;
begin
  if a.has_t2 != b.has_t2 | a.dst != b.dst | a.nseq != b.nseq then
    return false;
  end;
  if a.dst != D_IDLE & a.dseq != b.dseq then
    return false;
  end;
  return true;
end;

-- an entry whose notification is pending keeps its key until the notification is taken
procedure FreeEntry(var e: Entry);
var p: boolean; k: Key;
begin
  p := e.pend;
  k := e.key;
  undefine e;
  e.st := E_FREE;
  e.pend := p;
  if p then
    e.key := k;
  end;
end;

procedure ClearIns(var x: Ins);
begin
  undefine x;
  x.v := false;
end;

procedure Release(t: Tok);
begin
  tokst[t] := T_FREE;
  undefine tokkey[t];
end;

-- an entry leaves the store without a consumer
procedure Drop(e: Entry);
begin
  assert tokst[e.tok] = T_STORED "dropped entry not owned by the store";
  if e.key.kind = K_DREQ then
    lost[e.key.ctx][e.key.seq] := true;
  end;
  Release(e.tok);
end;

-- reuse of a Delay_Req sequenceId while an older copy of the key is alive
function KeyAlive(k: Key): boolean;
begin
  for t: Tok do
    if tokst[t] != T_FREE then
      if KeyEq(tokkey[t], k) then
        return true;
      end;
    end;
  end;
  for e: EntryIdx do
    if entry[e].pend then
      if KeyEq(entry[e].key, k) then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure Cycle();
var
  oe: array [EntryIdx] of Entry;
  ne: array [EntryIdx] of Entry;
  consumed: array [EntryIdx] of boolean;
  oi1: Ins;
  oi2: Ins2;
  osk: Ins;
  ola: LookA;
  ol2: Look;
  ol3: Look;
  ores: Look;
  oram_q: Tok;
  onote: Req;
  orel: boolean;
  orel_idx: EntryIdx;
  oxp: array [Stage] of XEv;
  octx: array [Ctx] of Context;
  enable: boolean;
  store2: boolean;
  note_pop: boolean;
  fire: boolean;
  a_adv: boolean;
  hit: boolean;
  idx: EntryIdx;
  found: boolean;
  rx: Ins;
  tx: Ins;
  busy: array [Ctx] of boolean;
  sel: boolean;
  client: Client;
  d: Context;
  ev: XEv;
begin
  oe := entry;
  ne := entry;
  oi1 := i1;
  oi2 := i2;
  osk := skid;
  ola := la;
  ol2 := l2;
  ol3 := l3;
  ores := res;
  if !isundefined(ram_q) then
    oram_q := ram_q;
  end;
  undefine onote;
  onote.v := oqn > 0;
  if oqn > 0 then
    onote.key := entry[oq[0]].key;
  end;
  orel := rel.v;
  if rel.v then
    orel_idx := rel.idx;
  end;
  oxp := xp;
  octx := ctx;
  note_pop := false;
  enable := inp.ev != N_FLUSH;
  for e: EntryIdx do
    consumed[e] := false;
  end;

  -- environment inserts
  ClearIns(rx);
  ClearIns(tx);
  if inp.ev = N_RX | inp.ev = N_RXTX then
    rx.v := true;
    rx.key := MakeKey(inp.c, K_SYNC, 0);
    rx.cons := C_STORE;
    rx.tok := inp.rt;
    tokst[inp.rt] := T_INS;
    tokkey[inp.rt] := rx.key;
  end;
  if inp.ev = N_TX | inp.ev = N_RXTX then
    tx.v := true;
    tx.key := MakeKey(inp.c, K_DREQ, txp[inp.c].seq);
    tx.cons := C_XCHG;
    tx.tok := inp.tt;
    tokst[inp.tt] := T_INS;
    tokkey[inp.tt] := tx.key;
    undefine txp[inp.c];
    txp[inp.c].v := false;
  end;

  -- insert stage 2: decide and write
  store2 := oi2.v & enable & !oi2.dup & !oi2.full;
  if store2 then
    assert oe[oi2.idx].st = E_FREE "insert overwrote a live entry";
    assert !oe[oi2.idx].pend "insert overwrote a held entry";
    ne[oi2.idx].st := E_VALID;
    ne[oi2.idx].pend := oi2.cons = C_XCHG;
    ne[oi2.idx].key := oi2.key;
    ne[oi2.idx].age := 0;
    ne[oi2.idx].tok := oi2.tok;
    ram[oi2.idx] := oi2.tok;
    tokst[oi2.tok] := T_STORED;
    if oi2.key.kind = K_DREQ then
      lost[oi2.key.ctx][oi2.key.seq] := false;
    end;
  elsif oi2.v then
    Release(oi2.tok);
  end;

  -- insert stage 1: compare and find a free entry
  if oi1.v then
    undefine i2;
    i2.v := true;
    i2.key := oi1.key;
    i2.cons := oi1.cons;
    i2.tok := oi1.tok;
    i2.dup := false;
    for e: EntryIdx do
      if oe[e].st = E_VALID then
        if KeyEq(oe[e].key, oi1.key) then
          i2.dup := true;
        end;
      end;
    end;
    if DUP_BYPASS = 1 & store2 then
      if KeyEq(oi2.key, oi1.key) then
        i2.dup := true;
      end;
    end;
    found := false;
    for e: EntryIdx do
      if !found & oe[e].st = E_FREE & !oe[e].pend & !(FREE_BYPASS = 1 & store2 & oi2.idx = e) then
        found := true;
        i2.idx := e;
      end;
    end;
    i2.full := !found;
  else
    undefine i2;
    i2.v := false;
  end;

  -- insert select, the second request waits one cycle
  if osk.v then
    assert !rx.v & !tx.v "insert while the skid is full";
    i1 := osk;
    ClearIns(skid);
  elsif rx.v then
    i1 := rx;
    if tx.v then
      skid := tx;
    end;
  elsif tx.v then
    i1 := tx;
  else
    ClearIns(i1);
  end;

  -- the bank's one comparator serves insert stage 1 first, and the lookup waits
  fire := ola.v & !oi1.v;
  a_adv := !ola.v | fire;

  -- lookup stage 3: capture read data, free the entry
  if ol3.v then
    undefine res;
    res.v := true;
    res.client := ol3.client;
    res.key := ol3.key;
    res.hit := ol3.hit;
    if ol3.hit then
      assert !isundefined(oram_q) "read data undefined";
      assert oram_q = ol3.tok "read data belongs to another insert";
      assert tokst[oram_q] = T_READ "read data not owned by the lookup";
      assert KeyEq(tokkey[oram_q], ol3.key) "read data of another key";
      res.tok := oram_q;
      tokst[oram_q] := T_OUT;
      if HOLD_UNTIL_READ = 1 then
        assert ne[ol3.idx].st = E_READING "entry left reading early";
        FreeEntry(ne[ol3.idx]);
      end;
    end;
  else
    undefine res;
    res.v := false;
  end;
  undefine ram_q;

  -- lookup stage 2: read the ram row
  if ol2.v then
    l3 := ol2;
    if ol2.hit then
      assert !store2 "ram read and write in one cycle";
      ram_q := ram[ol2.idx];
    end;
  else
    undefine l3;
    l3.v := false;
  end;

  -- lookup stage 1: compare and consume
  if fire then
    hit := false;
    if enable then
      for e: EntryIdx do
        if oe[e].st = E_VALID then
          if KeyEq(oe[e].key, ola.key) then
            hit := true;
            idx := e;
          end;
        end;
      end;
    end;
    undefine l2;
    l2.v := true;
    l2.client := ola.client;
    l2.key := ola.key;
    l2.hit := hit;
    if hit then
      l2.idx := idx;
      l2.tok := oe[idx].tok;
      assert tokst[oe[idx].tok] = T_STORED "consumed twice";
      tokst[oe[idx].tok] := T_READ;
      consumed[idx] := true;
      if HOLD_UNTIL_READ = 1 then
        ne[idx].st := E_READING;
      else
        FreeEntry(ne[idx]);
      end;
    end;
  else
    undefine l2;
    l2.v := false;
    if ola.v then
      assert la.held < 2 "lookup held at the compare for three cycles";
      la.held := la.held + 1;
    end;
  end;

  -- lookup arbiter
  if a_adv then
    sel := false;
    if req[rr].v then
      sel := true;
      client := rr;
    elsif req[1 - rr].v then
      sel := true;
      client := 1 - rr;
    end;
    undefine la;
    la.v := sel;
    if sel then
      la.client := client;
      la.key := req[client].key;
      la.held := 0;
      undefine req[client];
      req[client].v := false;
      rr := 1 - client;
    end;
  end;

  -- aging and flush
  for e: EntryIdx do
    if oe[e].st = E_VALID & !(consumed[e] & CONSUME_OVER_AGE = 1) then
      if !enable then
        Drop(oe[e]);
        FreeEntry(ne[e]);
      elsif inp.ev = N_TICK & !oe[e].pend then
        if oe[e].age = AGE_LIMIT - 1 then
          if consumed[e] then
            -- consumed and aged together without the priority rule
            tokst[oe[e].tok] := T_STORED;
          end;
          Drop(oe[e]);
          FreeEntry(ne[e]);
        else
          ne[e].age := oe[e].age + 1;
        end;
      end;
    end;
  end;

  -- result delivery
  if ores.v then
    if ores.client = 0 then
      assert !smsg.v "msg_rx result without room";
      mout := false;
      undefine smsg;
      smsg.v := true;
      smsg.ctx := ores.key.ctx;
      smsg.has := ores.hit;
      if ores.hit then
        smsg.tok := ores.tok;
      end;
    else
      assert !xres.v "xchg result without room";
      undefine xres;
      xres.v := true;
      xres.hit := ores.hit;
      xres.key := ores.key;
      if ores.hit then
        xres.tok := ores.tok;
      end;
    end;
  end;

  -- exchange pipeline stage 2: modify and write back
  if oxp[2].v then
    ev := oxp[2];
    d := ev.data;
    assert CtxEq(d, octx[ev.ctx]) "context read stale data";
    switch ev.ev
    case EV_RESULT:
      xout := false;
      assert d.dst = D_WAIT & ev.key.seq = d.dseq "result for no lookup";
      if ev.hit then
        assert d.has_t2 "exchange without Sync";
        assert tokkey[ev.tok].kind = K_DREQ & tokkey[ev.tok].ctx = ev.ctx & tokkey[ev.tok].seq = d.dseq "t3 is not this Delay_Req";
        assert tokst[ev.tok] = T_OUT "exchange from an unowned timestamp";
        Release(ev.tok);
      else
        assert lost[ev.ctx][d.dseq] "notified entry missed";
      end;
      d.dst := D_IDLE;
      undefine d.dseq;
    case EV_NOTE:
      if d.dst = D_LAUNCHED & ev.key.seq = d.dseq then
        assert !req[1].v "xchg lookup without room";
        req[1].v := true;
        req[1].key := ev.key;
        d.dst := D_WAIT;
      else
        xout := false;
      end;
    case EV_SYNC:
      if ev.hit then
        assert tokkey[ev.tok].kind = K_SYNC & tokkey[ev.tok].ctx = ev.ctx "t2 is not this context's Sync";
        assert tokst[ev.tok] = T_OUT "Sync timestamp not owned";
        Release(ev.tok);
        d.has_t2 := true;
      end;
    case EV_LAUNCH:
      if d.has_t2 & d.dst != D_WAIT & !txp[ev.ctx].v & !(REUSE_GUARD = 1 & KeyAlive(MakeKey(ev.ctx, K_DREQ, d.nseq))) then
        d.dseq := d.nseq;
        d.nseq := 1 - d.nseq;
        d.dst := D_LAUNCHED;
        txp[ev.ctx].v := true;
        txp[ev.ctx].seq := d.dseq;
      end;
    end;
    ctx[ev.ctx] := d;
  end;

  -- exchange pipeline stages 0 and 1
  xp[2] := oxp[1];
  xp[1] := oxp[0];
  if oxp[0].v then
    xp[1].data := octx[oxp[0].ctx];
  end;

  -- event select with the same-context interlock
  for c: Ctx do
    busy[c] := false;
  end;
  for s: Stage do
    if s < INTERLOCK_STAGES & oxp[s].v then
      busy[oxp[s].ctx] := true;
    end;
  end;
  undefine ev;
  ev.v := false;
  if xres.v & !busy[xres.key.ctx] then
    ev.v := true;
    ev.ev := EV_RESULT;
    ev.ctx := xres.key.ctx;
    ev.key := xres.key;
    ev.hit := xres.hit;
    if xres.hit then
      ev.tok := xres.tok;
    end;
    undefine xres;
    xres.v := false;
  elsif onote.v & !xout & !busy[onote.key.ctx] then
    ev.v := true;
    ev.ev := EV_NOTE;
    ev.ctx := onote.key.ctx;
    ev.key := onote.key;
    xout := true;
    note_pop := true;
  elsif smsg.v & !busy[smsg.ctx] then
    ev.v := true;
    ev.ev := EV_SYNC;
    ev.ctx := smsg.ctx;
    ev.hit := smsg.has;
    if smsg.has then
      ev.tok := smsg.tok;
    end;
    undefine smsg;
    smsg.v := false;
  else
    for c: Ctx do
      if !ev.v & lreq[c] & !busy[c] then
        ev.v := true;
        ev.ev := EV_LAUNCH;
        ev.ctx := c;
        lreq[c] := false;
      end;
    end;
  end;
  xp[0] := ev;

  -- order queue of pending entries; a taken notification releases its entry a cycle later
  if orel then
    assert ne[orel_idx].pend "release of an entry without a notification";
    ne[orel_idx].pend := false;
    if ne[orel_idx].st = E_FREE then
      FreeEntry(ne[orel_idx]);
    end;
  end;
  undefine rel;
  rel.v := false;
  if note_pop then
    rel.v := true;
    rel.idx := oq[0];
    for i: EntryIdx do
      if i + 1 < oqn then
        oq[i] := oq[i + 1];
      end;
    end;
    undefine oq[oqn - 1];
    oqn := oqn - 1;
  end;
  if store2 & oi2.cons = C_XCHG then
    assert oqn < NUM_ENTRIES "notification order queue full";
    oq[oqn] := oi2.idx;
    oqn := oqn + 1;
  end;

  -- environment requests
  switch inp.ev
  case N_MRX:
    req[0].v := true;
    req[0].key := MakeKey(inp.c, K_SYNC, 0);
    mout := true;
  case N_LAUNCH:
    lreq[inp.c] := true;
  case N_LOSE:
    undefine txp[inp.c];
    txp[inp.c].v := false;
  end;
  -- a shim inserts at most once in three cycles
  if rx.v then
    rx_gap := 2;
  elsif rx_gap > 0 then
    rx_gap := rx_gap - 1;
  end;
  if tx.v then
    tx_gap := 2;
  elsif tx_gap > 0 then
    tx_gap := tx_gap - 1;
  end;

  entry := ne;
  for e: EntryIdx do
    if entry[e].st = E_FREE then
      undefine ram[e];
    end;
  end;
  undefine inp;
end;

-- one clock cycle per rule, with at most one environment event, or an RX and a TX insert together

rule "cycle"
  true
==>
begin
  inp.ev := N_NONE;
  Cycle();
end;

rule "tick"
  true
==>
begin
  inp.ev := N_TICK;
  Cycle();
end;

rule "port disabled for a cycle"
  true
==>
begin
  inp.ev := N_FLUSH;
  Cycle();
end;

ruleset c: Ctx do
  rule "msg_rx lookup"
    !mout & !smsg.v & !req[0].v
  ==>
  begin
    inp.ev := N_MRX;
    inp.c := c;
    Cycle();
  end;

  rule "launch Delay_Req"
    c = 0 & !lreq[c]
  ==>
  begin
    inp.ev := N_LAUNCH;
    inp.c := c;
    Cycle();
  end;

  ruleset t: Tok do
    rule "rx insert"
      tokst[t] = T_FREE & rx_gap = 0
    ==>
    begin
      inp.ev := N_RX;
      inp.c := c;
      inp.rt := t;
      Cycle();
    end;

    rule "tx insert"
      tokst[t] = T_FREE & tx_gap = 0 & txp[c].v
    ==>
    begin
      inp.ev := N_TX;
      inp.c := c;
      inp.tt := t;
      Cycle();
    end;

    ruleset u: Tok do
      rule "rx and tx insert"
        t != u & tokst[t] = T_FREE & tokst[u] = T_FREE & rx_gap = 0 & tx_gap = 0 & txp[c].v
      ==>
      begin
        inp.ev := N_RXTX;
        inp.c := c;
        inp.rt := t;
        inp.tt := u;
        Cycle();
      end;
    end;
  end;
end;

startstate "reset"
begin
  undefine entry;
  undefine ram;
  undefine ram_q;
  undefine tokkey;
  undefine inp;
  for e: EntryIdx do
    entry[e].st := E_FREE;
  end;
  ClearIns(skid);
  ClearIns(i1);
  undefine i2;
  i2.v := false;
  rx_gap := 0;
  tx_gap := 0;
  for c: Client do
    undefine req[c];
    req[c].v := false;
  end;
  rr := 0;
  undefine la;
  la.v := false;
  undefine l2;
  l2.v := false;
  undefine l3;
  l3.v := false;
  undefine res;
  res.v := false;
  undefine oq;
  oqn := 0;
  undefine rel;
  rel.v := false;
  for e: EntryIdx do
    entry[e].pend := false;
  end;
  for t: Tok do
    tokst[t] := T_FREE;
  end;
  for c: Ctx do
    for s: Seq do
      lost[c][s] := false;
    end;
  end;
  mout := false;
  undefine smsg;
  smsg.v := false;
  for c: Ctx do
    undefine ctx[c];
    ctx[c].has_t2 := false;
    ctx[c].dst := D_IDLE;
    ctx[c].nseq := 0;
    lreq[c] := false;
    undefine txp[c];
    txp[c].v := false;
  end;
  for s: Stage do
    undefine xp[s];
    xp[s].v := false;
  end;
  undefine xres;
  xres.v := false;
  xout := false;
end;

invariant "pending entries are queued or released once each"
  forall e: EntryIdx do
    entry[e].pend = ((exists i: EntryIdx do i < oqn & oq[i] = e end) | (rel.v & rel.idx = e))
  end
  & forall i: EntryIdx do forall j: EntryIdx do
    (i < oqn & j < oqn & i != j) -> oq[i] != oq[j]
  end end;

invariant "one entry per key"
  forall a: EntryIdx do forall b: EntryIdx do
    (a != b & entry[a].st = E_VALID & entry[b].st = E_VALID) -> !KeyEq(entry[a].key, entry[b].key)
  end end;

invariant "stored entries own their timestamps"
  forall e: EntryIdx do
    (entry[e].st = E_VALID -> (tokst[entry[e].tok] = T_STORED & KeyEq(tokkey[entry[e].tok], entry[e].key)))
  end;

invariant "reading entries are owned by the lookup"
  forall e: EntryIdx do
    (entry[e].st = E_READING -> tokst[entry[e].tok] = T_READ)
  end;

invariant "stored timestamps sit in an entry"
  forall t: Tok do
    tokst[t] = T_STORED -> exists e: EntryIdx do entry[e].st = E_VALID & entry[e].tok = t end
  end;

liveness "drains with no timestamp lost"
  !skid.v & !i1.v & !i2.v & !la.v & !l2.v & !l3.v & !res.v & oqn = 0 & !rel.v & !req[0].v & !req[1].v
  & !smsg.v & !xres.v & !xout & !xp[0].v & !xp[1].v & !xp[2].v
  & (forall e: EntryIdx do entry[e].st = E_FREE & !entry[e].pend end)
  & (forall t: Tok do tokst[t] = T_FREE end);
