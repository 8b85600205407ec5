module tb_hold_room;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int PORT = 0;
  localparam int TB_LAUNCH = 0;
  localparam int TB_INJECT = 1;
  localparam logic [7:0] DOMAINS[2] = '{8'd60, 8'd61};
  localparam logic [63:0] PARTNER_CLOCK = 64'h0011_22FF_FE77_0000;
  localparam logic [15:0] INJECT_SEQUENCE = 16'h5000;

  // sizes that the chapters give
  localparam int BANK_DEPTH = 64;
  localparam int GENERATOR_TAKEN = 3;
  localparam int XCHG_LOOKUPS = 4;
  localparam int SYNC_QUEUE = 4;
  localparam int OWED_LIMIT = 8;
  localparam int TIMEOUT_SLACK = 4;
  localparam int GENERATOR_LATENCY = 12;
  localparam int VISIT_ROUND = 8 * 4 * NUM_PORTS;
  localparam int SWITCH_HOLD = 380;

  // stimulus
  localparam int INJECTED_SYNCS = 20;
  localparam int EXTRA_DELAY_REQS = 5;
  localparam int LATE_SYNCS = 2;
  localparam int SYNC_INTERVAL = 256;
  localparam int FOLLOW_UP_TIMEOUT = 2_500;
  localparam int HOLD_CYCLES = 6_000;
  localparam int SYNCS_BEFORE_HOLD = 4;
  localparam int AFTER_RELEASE = 5_000;

  // An idle generator is taken to take a launched Sync within eight cycles, which the chapters do
  // not bound. A counter read this close to a timeout window is undecided.
  localparam int TAKE_SLACK = 8;
  localparam int READ_MARGIN = 16;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;

  `include "fz_tb_tasks.svh"
  `include "tb_irq.svh"
  `include "fz_tb_state.svh"

  // Follow_Up credits by the exchange chapter (Follow_Up path). A launch is known only within a range
  // of cycles, so a count near a timeout window, or a report that may or may not find a credit, is
  // undecided and fails the bench rather than guessing.
  class credit_model;
    int timeout;
    longint launch_low[$];
    longint launch_high[$];
    int timed_out;
    bit undecided;
    string why;

    function new(int timeout);
      this.timeout = timeout;
    endfunction

    function void launch(longint low, longint high);
      launch_low.push_back(low);
      launch_high.push_back(high);
    endfunction

    // credits timed out before cycle, with a margin for the counter's own delay
    function void advance(longint cycle, int margin = 0);
      while (launch_low.size() != 0) begin
        if (launch_high[0] + timeout + TIMEOUT_SLACK + margin < cycle) begin
          void'(launch_low.pop_front());
          void'(launch_high.pop_front());
          timed_out++;
        end else begin
          if (launch_low[0] + timeout <= cycle) begin
            undecided = 1;
            why = $sformatf("cycle %0d meets the timeout window of a credit launched in %0d to %0d", cycle,
                            launch_low[0], launch_high[0]);
          end
          return;
        end
      end
    endfunction

    // some owed credit may time out within cycles first to last
    function bit window_meets(longint first, longint last);
      foreach (launch_low[i])
      if (launch_low[i] + timeout <= last && launch_high[i] + timeout + TIMEOUT_SLACK >= first) return 1;
      return 0;
    endfunction

    // a report returns the oldest credit, and finds none once all have gone
    function void report(longint cycle);
      advance(cycle);
      if (launch_low.size() == 0) return;
      void'(launch_low.pop_front());
      void'(launch_high.pop_front());
    endfunction

    function int owed();
      return launch_low.size();
    endfunction
  endclass

  function automatic void setup_config();
    common_config();
    cfg.global_cfg.age_tick = 0;
    cfg.global_cfg.age_limit = 0;
    cfg.global_cfg.follow_up_timeout = FOLLOW_UP_TIMEOUT;
    for (int t = 0; t < 2; t++) begin
      map_time_base(t, DOMAINS[t]);
      cfg.ctx[PORT][t].two_step = 1;
      cfg.ctx[PORT][t].log_delay_req_interval = 8'h02;
    end
    port_source_macs();
    random_latencies(1 << 16, 1 << 22);
    // launches nothing, so the Syncs of its time base come from the MAC side only
    cfg.ctx[PORT][TB_INJECT].role = ROLE_MASTER;
    cfg.ctx[PORT][TB_INJECT].sync_interval = 32'h7FFF_FFFF;
    // started after the first hold
    cfg.ctx[PORT][TB_LAUNCH].role = ROLE_DISABLED;
    cfg.ctx[PORT][TB_LAUNCH].sync_interval = SYNC_INTERVAL;
    cfg.ctx[PORT][TB_LAUNCH].sync_phase = 500;
  endfunction

  function automatic fz_bytes_t partner_delay_req(int sequence_id);
    fz_frame frame = new();
    frame.enc = ENC_L2;
    frame.src_mac = 48'h0200_0077_0000;
    frame.ptp = new(MSG_DELAY_REQ);
    frame.ptp.domain = DOMAINS[TB_INJECT];
    frame.ptp.clock_id = PARTNER_CLOCK;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(sequence_id);
    frame.ptp.correction = 64'($urandom_range(0, 1 << 24));
    frame.ptp.log_interval = 8'h7F;
    return frame.build_with_fcs();
  endfunction

  function automatic fz_bytes_t expected_follow_up(int tb, fz_xgmii_frame sync);
    fz_tx_result predicted = tx_model.predict(PORT, sync.data, 0, cfg, sync.capture, '0);
    return gen_frame(cfg, follow_up_desc(PORT, tb, predicted));
  endfunction

  function automatic fz_parsed parse_generated(fz_stream_frame frame);
    fz_bytes_t data = frame.data;
    return parse_frame(data);
  endfunction

  // own Syncs of a time base that left the port on the link since an edge, in link order
  function automatic void link_syncs(int tb, longint unsigned from_edge, ref fz_xgmii_frame syncs[$]);
    syncs.delete();
    foreach (env.pcs_tx_mon[PORT].frames[i]) begin
      fz_xgmii_frame frame = env.pcs_tx_mon[PORT].frames[i];
      fz_parsed parsed;
      if (frame.start_cycle < from_edge) continue;
      parsed = parse_with_fcs(frame.data);
      if (parsed.is_ptp && parsed.ptp.msg_type == MSG_SYNC && parsed.ptp.domain == DOMAINS[tb])
        syncs.push_back(frame);
    end
  endfunction

  // generated frames of one message type and time base since an edge, in stream order
  function automatic void generated(logic [3:0] msg_type, int tb, longint unsigned from_edge,
                                    ref fz_stream_frame frames[$]);
    frames.delete();
    foreach (env.cpu_out.frames[j]) begin
      fz_parsed parsed = parse_generated(env.cpu_out.frames[j]);
      if (env.cpu_out.frames[j].first_cycle < from_edge || !parsed.is_ptp) continue;
      if (parsed.ptp.msg_type == msg_type && parsed.ptp.domain == DOMAINS[tb])
        frames.push_back(env.cpu_out.frames[j]);
    end
  endfunction

  // every Sync on the link up to a cut-off has exactly one Follow_Up, equal to the model, and the
  // Follow_Ups leave in the order of their Syncs
  function automatic int check_follow_ups(int tb, longint unsigned from_edge, longint unsigned cut_edge,
                                          string where);
    fz_xgmii_frame syncs[$];
    fz_stream_frame follow_ups[$];
    int matched = 0;
    link_syncs(tb, from_edge, syncs);
    generated(MSG_FOLLOW_UP, tb, from_edge, follow_ups);
    foreach (syncs[i]) begin
      fz_bytes_t expected;
      if (syncs[i].start_cycle > cut_edge) break;
      expected = expected_follow_up(tb, syncs[i]);
      if (i < follow_ups.size() && follow_ups[i].data == expected && follow_ups[i].port == PORT) matched++;
      else
        env.checks.check(0, $sformatf(
                         "%s: Follow_Up %0d of %0d is not the model's Follow_Up of the Sync at link cycle %0d",
                         where,
                         i,
                         follow_ups.size(),
                         env.cycle_of(
                             syncs[i].start_cycle
                         )
                         ));
    end
    env.checks.check(follow_ups.size() <= syncs.size(), $sformatf(
                     "%s: %0d Follow_Ups for %0d Syncs on the link", where, follow_ups.size(), syncs.size()));
    return matched;
  endfunction

  // trapped frames that the switch keeps back while it holds its CPU port
  bit holding_traps;
  fz_stream_frame held_traps[$];

  always @(posedge clk)
    if (holding_traps) while (env.cpu_in.queue.size() != 0) held_traps.push_back(env.cpu_in.queue.pop_front());

  // the master keeps the switch's transmit queue busy, so only the register host is waited for
  task automatic read_counters_running();
    writer.read_counters(NUM_PORTS);
    while (!env.host.idle()) run_edges(1);
  endtask

  // first hold: room left in the bank while notifications wait

  task automatic hold_room();
    fz_xgmii_frame syncs[$];
    fz_stream_frame follow_ups[$];
    fz_stream_frame responses[$];
    fz_bytes_t requests[$];
    fz_ts_t t4[$];
    longint unsigned start_edge;
    longint unsigned release_edge;
    int occupancy[] = new[NUM_PORTS];
    int pending = INJECTED_SYNCS - GENERATOR_TAKEN - XCHG_LOOKUPS;
    int room;
    int delay_reqs;
    int accepted_syncs;
    int answered = 0;
    int matched;

    // with the stream held the generator keeps three Follow_Ups taken and fz_xchg four lookups
    // outstanding, and the other notifications wait in the bank
    if (pending < 0) pending = 0;
    room = BANK_DEPTH - pending;
    delay_reqs = room + EXTRA_DELAY_REQS;
    accepted_syncs = INJECTED_SYNCS;

    env.cpu_out.ready_percent = 0;
    holding_traps = 1;
    start_edge = env.edge_count;
    for (int i = 0; i < INJECTED_SYNCS; i++)
      env.queue_tx(PORT, own_sync_frame(cfg, PORT, TB_INJECT, INJECT_SEQUENCE + 16'(i)), 40);
    run_until_idle(INJECTED_SYNCS * 80 + 1_000);
    run_edges(SHIM_LATENCY + 200);
    occupancy[PORT] = pending;
    check_occupancy(occupancy, "own Syncs waiting for the stream");

    for (int i = 0; i < delay_reqs; i++) env.queue_rx(PORT, partner_delay_req(i));
    run_until_idle(delay_reqs * 40 + 1_000);
    run_edges(SHIM_LATENCY + 200);
    occupancy[PORT] = BANK_DEPTH;
    check_occupancy(occupancy, "bank full");

    // own Syncs into the full bank are refused and get no Follow_Up
    for (int i = 0; i < LATE_SYNCS; i++)
      env.queue_tx(PORT, own_sync_frame(cfg, PORT, TB_INJECT, INJECT_SEQUENCE + 16'(INJECTED_SYNCS + i)), 40);
    run_until_idle(LATE_SYNCS * 80 + 1_000);
    run_edges(SHIM_LATENCY + 200);
    read_all_counters();
    env.checks.check(counter_value(PORT, CNT_TS_OVERFLOW) == EXTRA_DELAY_REQS + LATE_SYNCS, $sformatf(
                     "TS_OVERFLOW reads %0d while held, %0d inserts past the room of %0d",
                     counter_value(
                         PORT, CNT_TS_OVERFLOW
                     ),
                     EXTRA_DELAY_REQS + LATE_SYNCS,
                     room
                     ));
    env.checks.check(counter_value(PORT, CNT_TS_DUPLICATE) == 0, "no insert refused as a duplicate");
    env.checks.check(global_value(GCNT_NOTE_OVERFLOW) == 0, "NOTE_OVERFLOW reads zero while held");
    env.checks.check(env.cpu_out.frames.size() == 0 || env.cpu_out.frames[$].first_cycle < start_edge,
                     "no generated frame while the stream is held");
    irq_cycle(4, 0, "TS_OVERFLOW");

    // the switch takes the stream again and hands over the trapped Delay_Reqs
    env.cpu_out.ready_percent = 100;
    holding_traps = 0;
    foreach (held_traps[i]) begin
      held_traps[i].not_before = env.edge_count;
      env.cpu_in.push(held_traps[i]);
    end
    release_edge = env.edge_count;
    run_until_idle(20_000);
    run_edges(3_000);

    // Follow_Ups of the own Syncs that found room, in their order on the link
    link_syncs(TB_INJECT, start_edge, syncs);
    env.checks.check(syncs.size() == INJECTED_SYNCS + LATE_SYNCS, $sformatf(
                     "%0d own Syncs left the port", syncs.size()));
    generated(MSG_FOLLOW_UP, TB_INJECT, start_edge, follow_ups);
    env.checks.check(follow_ups.size() == accepted_syncs, $sformatf(
                     "%0d Follow_Ups after the release for %0d Syncs stored", follow_ups.size(), accepted_syncs));
    matched = check_follow_ups(TB_INJECT, start_edge, syncs[accepted_syncs-1].start_cycle, "first hold");
    env.checks.check(matched == accepted_syncs, $sformatf(
                     "first hold: %0d of %0d Follow_Ups equal to the model and in order", matched, accepted_syncs));
    foreach (follow_ups[j])
    env.checks.check(follow_ups[j].first_cycle >= release_edge, "Follow_Up after the release");

    // a Delay_Resp for every Delay_Req that found room, in request order, and none for the rest
    foreach (env.rx_in_mon[PORT].frames[i]) begin
      fz_bytes_t   data = env.rx_in_mon[PORT].frames[i].data;
      fz_rx_result rx;
      if (env.rx_in_mon[PORT].frames[i].start_cycle < start_edge) continue;
      rx = rx_model.predict(PORT, data, 0, cfg, env.rx_in_mon[PORT].frames[i].capture, 0);
      if (!rx.is_ptp || rx.ptp.msg_type != MSG_DELAY_REQ || !rx.insert) continue;
      t4.push_back(rx.entry.ts);
      requests.push_back(strip_fcs(data));
    end
    env.checks.check(requests.size() == delay_reqs, $sformatf(
                     "%0d Delay_Reqs inserted by the model, %0d sent", requests.size(), delay_reqs));
    generated(MSG_DELAY_RESP, TB_INJECT, start_edge, responses);
    foreach (responses[j]) begin
      fz_parsed request;
      fz_gen_desc_t desc = '0;
      fz_bytes_t data;
      if (j >= room || j >= requests.size()) break;
      data = requests[j];
      request = parse_frame(data);
      desc.kind = GEN_DELAY_RESP;
      desc.port = fz_port_t'(PORT);
      desc.tb = fz_tb_t'(TB_INJECT);
      desc.sequence_id = request.ptp.sequence_id;
      desc.log_interval = cfg.ctx[PORT][TB_INJECT].log_delay_req_interval;
      desc.correction = request.ptp.correction;
      desc.timestamp = t4[j];
      desc.requesting = {request.ptp.clock_id, request.ptp.port_num};
      if (responses[j].data == gen_frame(cfg, desc) && responses[j].port == PORT) answered++;
      else env.checks.check(0, $sformatf("Delay_Resp %0d is not the model's answer to Delay_Req %0d", j, j));
    end
    env.checks.check(responses.size() == room && answered == room, $sformatf(
                     "%0d Delay_Resps, %0d equal to the model in request order, for the %0d Delay_Reqs stored",
                     responses.size(),
                     answered,
                     room
                     ));

    read_all_counters();
    env.checks.check(global_value(GCNT_DELAY_REQ_NO_TS) == EXTRA_DELAY_REQS, $sformatf(
                     "DELAY_REQ_NO_TS reads %0d, %0d Delay_Reqs refused", global_value(GCNT_DELAY_REQ_NO_TS),
                     EXTRA_DELAY_REQS));
    env.checks.check(counter_value(PORT, CNT_TS_OVERFLOW) == EXTRA_DELAY_REQS + LATE_SYNCS, $sformatf(
                     "TS_OVERFLOW reads %0d after the release", counter_value(PORT, CNT_TS_OVERFLOW)));
    env.checks.check(counter_value(PORT, CNT_TS_AGED) == 0 && counter_value(PORT, CNT_TS_DUPLICATE) == 0,
                     "no entry aged or refused as a duplicate");
    env.checks.check(global_value(GCNT_NOTE_OVERFLOW) == 0 && global_value(GCNT_FOLLOW_UP_TIMEOUT) == 0,
                     "NOTE_OVERFLOW and FOLLOW_UP_TIMEOUT read zero, no credit was launched");
    occupancy[PORT] = 0;
    check_occupancy(occupancy, "first hold released");
    env.checks.note($sformatf(
                    "first hold: %0d notifications waited in the bank, room %0d of %0d, %0d inserts refused, %0d Follow_Ups and %0d Delay_Resps checked",
                    pending,
                    room,
                    BANK_DEPTH,
                    EXTRA_DELAY_REQS + LATE_SYNCS,
                    matched,
                    answered
                    ));
  endtask

  // second hold: credits of launched Syncs time out while the stream is held

  task automatic hold_credits();
    credit_model credits = new(FOLLOW_UP_TIMEOUT);
    fz_stream_frame syncs[$];
    fz_stream_frame follow_ups[$];
    longint launch_low[$];
    longint launch_high[$];
    longint read_cycles[$];
    int read_tags[$];
    longint unsigned start_edge;
    longint unsigned hold_edge;
    longint unsigned release_edge;
    longint unsigned end_edge;
    longint last_low;
    longint last_high;
    longint next_due;
    int held;
    int behind;
    int timeouts_at_release;
    int free_credits;
    int first_follow_up = -1;
    longint first_beat;
    longint settle;
    longint final_read = -1;
    longint first_due;
    int expected_first;
    int before_first = 0;
    int matched;
    int most_owed = 0;
    bit gaps_ok = 1;
    longint reports[$];
    logic [31:0] value;
    int occupancy[] = new[NUM_PORTS];
    string timeout_reads = "";

    start_edge = env.edge_count;
    cfg.ctx[PORT][TB_LAUNCH].role = ROLE_MASTER;
    writer.port_context(PORT, TB_LAUNCH, cfg.ctx[PORT][TB_LAUNCH]);
    run_until_idle(2_000);

    // let a few Syncs and their Follow_Ups through, then hold right after a Follow_Up
    while (1) begin
      run_edges(1);
      generated(MSG_FOLLOW_UP, TB_LAUNCH, start_edge, follow_ups);
      if (follow_ups.size() >= SYNCS_BEFORE_HOLD) break;
      if (env.edge_count > start_edge + 20 * SYNC_INTERVAL) begin
        env.checks.check(0, "Syncs and Follow_Ups flow before the second hold");
        return;
      end
    end
    env.cpu_out.ready_percent = 0;
    env.switch_model.generated_delay = SWITCH_HOLD;
    hold_edge = env.edge_count;
    generated(MSG_SYNC, TB_LAUNCH, start_edge, syncs);

    // launches before the hold, each taken at once by the idle generator
    foreach (syncs[i]) begin
      credits.launch(longint'(syncs[i].first_cycle) - GENERATOR_LATENCY - TAKE_SLACK,
                     longint'(syncs[i].first_cycle) - GENERATOR_LATENCY);
      launch_low.push_back(longint'(syncs[i].first_cycle) - GENERATOR_LATENCY - TAKE_SLACK);
      launch_high.push_back(longint'(syncs[i].first_cycle) - GENERATOR_LATENCY);
    end
    foreach (follow_ups[j]) credits.report(longint'(follow_ups[j].last_cycle) + 1);
    env.checks.check(syncs.size() == SYNCS_BEFORE_HOLD && credits.owed() == 0 && !credits.undecided, $sformatf(
                     "%0d Syncs before the hold, %0d credits owed at the hold", syncs.size(), credits.owed()));
    last_low = launch_low[$];
    last_high = launch_high[$];

    // launches while held: due every interval, into the generator and then the Sync queue, and
    // only while fewer than eight are owed
    held = 0;
    next_due = last_low + SYNC_INTERVAL;
    while (next_due < longint'(hold_edge) + HOLD_CYCLES && held < GENERATOR_TAKEN + SYNC_QUEUE) begin
      credit_model probe = new credits;
      probe.advance(next_due);
      if (probe.owed() >= OWED_LIMIT) break;
      credits.launch(last_low + (held + 1) * SYNC_INTERVAL, last_high + (held + 1) * SYNC_INTERVAL);
      held++;
      next_due += SYNC_INTERVAL;
    end
    env.checks.check(longint'(hold_edge) + 20 < last_low + SYNC_INTERVAL, "the hold starts before the next launch");

    // FOLLOW_UP_TIMEOUT read halfway between timeout windows, and once before the first
    for (int j = 0; j <= held; j++) begin
      longint at;
      if (j == 0) at = last_low + SYNC_INTERVAL + FOLLOW_UP_TIMEOUT - SYNC_INTERVAL / 2;
      else at = last_low + j * SYNC_INTERVAL + FOLLOW_UP_TIMEOUT + SYNC_INTERVAL / 2;
      if (at < longint'(hold_edge) + HOLD_CYCLES - 100) read_cycles.push_back(at);
    end
    foreach (read_cycles[r]) begin
      if (longint'(env.edge_count) < read_cycles[r]) run_edges(read_cycles[r] - longint'(env.edge_count));
      env.host.read(global_counter(GCNT_FOLLOW_UP_TIMEOUT), 3000 + r);
      read_tags.push_back(3000 + r);
      if (r == 0) begin
        occupancy[PORT] = 0;
        check_occupancy(occupancy, "launched Syncs held in the generator");
      end
    end
    run_until_idle(5_000);
    run_edges(longint'(hold_edge) + HOLD_CYCLES - longint'(env.edge_count));

    env.cpu_out.ready_percent = 100;
    release_edge = env.edge_count;
    run_edges(AFTER_RELEASE);
    read_counters_running();
    end_edge = env.edge_count;
    run_edges(2 * SWITCH_HOLD);

    // the counter reads against the credit model
    foreach (read_tags[r]) begin
      longint at = -1;
      foreach (env.host.done[i])
      if (!env.host.done[i].op.write && env.host.done[i].op.tag == read_tags[r])
        at = longint'(env.host.done[i].address_cycle) + 1;
      begin
        credit_model replay = new credits;
        replay.advance(at, READ_MARGIN);
        value = read_result(read_tags[r]);
        timeout_reads = {timeout_reads, $sformatf(" %0d@%0d", value, at - longint'(hold_edge))};
        env.checks.check(!replay.undecided && value == replay.timed_out, $sformatf(
                         "FOLLOW_UP_TIMEOUT reads %0d in cycle %0d of the hold, the model %0d%s",
                         value,
                         at - longint'(hold_edge),
                         replay.timed_out,
                         replay.undecided ? {" undecided: ", replay.why} : ""
                         ));
      end
    end

    // credits left at the release
    credits.advance(longint'(release_edge), READ_MARGIN);
    timeouts_at_release = credits.timed_out;
    env.checks.check(!credits.undecided && held == GENERATOR_TAKEN + SYNC_QUEUE, $sformatf(
                     "model: %0d launches while held, %0d credits owed at the release%s", held, credits.owed(),
                     credits.undecided ? {", undecided: ", credits.why} : ""));

    generated(MSG_SYNC, TB_LAUNCH, start_edge, syncs);
    generated(MSG_FOLLOW_UP, TB_LAUNCH, start_edge, follow_ups);
    foreach (syncs[i]) begin
      fz_gen_desc_t desc = '0;
      desc.kind = GEN_SYNC;
      desc.port = fz_port_t'(PORT);
      desc.tb = fz_tb_t'(TB_LAUNCH);
      desc.sequence_id = 16'(i);
      desc.two_step = 1;
      desc.log_interval = cfg.ctx[PORT][TB_LAUNCH].log_sync_interval;
      env.checks.check(syncs[i].data == gen_frame(cfg, desc), $sformatf("Sync %0d equals the model", i));
    end
    foreach (follow_ups[j])
    if (follow_ups[j].first_cycle >= release_edge) begin
      first_follow_up = j;
      break;
    end
    env.checks.check(first_follow_up == SYNCS_BEFORE_HOLD, $sformatf(
                     "first Follow_Up after the release is Follow_Up %0d", first_follow_up));
    if (first_follow_up < 0) return;

    // Syncs after the release up to the first Follow_Up: the held ones, then one per visit while
    // fewer than eight are owed. A held credit that times out close to that Follow_Up, or a
    // catch-up that may not fit before it, leaves the count undecided.
    first_beat = longint'(follow_ups[first_follow_up].first_cycle);
    settle = VISIT_ROUND + GENERATOR_LATENCY + 32;
    credits.advance(first_beat - settle);
    free_credits = OWED_LIMIT - credits.owed();
    behind = int'((first_beat - settle - next_due) / SYNC_INTERVAL) + 1;
    expected_first = held + (free_credits < behind ? free_credits : behind);
    env.checks.check(!credits.undecided && !credits.window_meets(first_beat - settle, first_beat) &&
                     longint'(release_edge) + (free_credits + 1) * VISIT_ROUND + settle < first_beat &&
                     free_credits < behind, $sformatf(
                     "model decides the Syncs ahead of the first Follow_Up (%0d free, %0d behind, %0d owed)",
                     free_credits, behind, credits.owed()));
    foreach (syncs[i])
    if (syncs[i].first_cycle >= release_edge && syncs[i].first_cycle < first_beat) before_first++;
    env.checks.check(before_first == expected_first && expected_first > OWED_LIMIT, $sformatf(
                     "%0d Syncs left after the release before the first Follow_Up, the model %0d (%0d held, %0d credits free, %0d intervals behind)",
                     before_first,
                     expected_first,
                     held,
                     free_credits,
                     behind
                     ));

    // with every credit owed, the next launch waits for the first report
    foreach (syncs[i])
    if (i == SYNCS_BEFORE_HOLD + before_first)
      env.checks.check(syncs[i].first_cycle > follow_ups[first_follow_up].last_cycle, $sformatf(
                       "Sync %0d waits for the first report after the release (first beat %0d, report %0d)",
                       i, env.cycle_of(syncs[i].first_cycle), env.cycle_of(follow_ups[first_follow_up].last_cycle + 1)));

    // Syncs owed a Follow_Up at once, as the stream shows them
    foreach (follow_ups[j]) begin
      int owed = 0;
      foreach (syncs[i]) if (syncs[i].first_cycle < follow_ups[j].first_cycle) owed++;
      owed -= j;
      if (owed > most_owed) most_owed = owed;
    end
    env.checks.check(most_owed == expected_first, $sformatf(
                     "%0d Syncs owed a Follow_Up at once, the model %0d", most_owed, expected_first));

    matched = check_follow_ups(TB_LAUNCH, start_edge, end_edge - 2 * SWITCH_HOLD - 200, "second hold");
    env.checks.check(matched >= SYNCS_BEFORE_HOLD + expected_first, $sformatf(
                     "second hold: %0d Follow_Ups equal to the model and in the order of their Syncs", matched));

    // Held credits are older than every launch after the release, so the reports return them
    // first, and any left time out.
    foreach (follow_ups[j])
    if (follow_ups[j].first_cycle >= release_edge) reports.push_back(longint'(follow_ups[j].last_cycle) + 1);
    foreach (reports[j]) if (credits.owed() != 0) credits.report(reports[j]);
    foreach (env.host.done[i])
    if (!env.host.done[i].op.write && env.host.done[i].op.tag == 2000 + GCNT_FOLLOW_UP_TIMEOUT)
      final_read = longint'(env.host.done[i].address_cycle) + 1;
    credits.advance(final_read, READ_MARGIN);

    // A report that finds no credit comes only while fewer credits are owed than Syncs wait for a
    // Follow_Up, so owed credits never outnumber those Syncs, and with Follow_Ups in Sync order a
    // credit is returned by its own Sync's report at the latest. A launch after the release
    // therefore cannot time out when that report comes within the timeout of the earliest cycle
    // the schedule allows for the launch.
    first_due = launch_low[0] - VISIT_ROUND - TAKE_SLACK;
    for (int i = SYNCS_BEFORE_HOLD + held; i < syncs.size(); i++) begin
      longint low = first_due + i * SYNC_INTERVAL;
      if (low < longint'(release_edge)) low = longint'(release_edge);
      if (low + FOLLOW_UP_TIMEOUT >= final_read) break;
      if (i >= follow_ups.size() || longint'(follow_ups[i].last_cycle) + 1 >= low + FOLLOW_UP_TIMEOUT) gaps_ok = 0;
    end
    env.checks.check(gaps_ok && !credits.undecided && global_value(GCNT_FOLLOW_UP_TIMEOUT) == credits.timed_out,
                     $sformatf(
                     "FOLLOW_UP_TIMEOUT reads %0d after the release, the model %0d%s%s",
                     global_value(
                         GCNT_FOLLOW_UP_TIMEOUT
                     ),
                     credits.timed_out,
                     gaps_ok ? "" : ", undecided: a report may come after its credit timed out",
                     credits.undecided ? {", undecided: ", credits.why} : ""
                     ));
    env.checks.check(counter_value(PORT, CNT_TS_OVERFLOW) == EXTRA_DELAY_REQS + LATE_SYNCS &&
                     global_value(GCNT_NOTE_OVERFLOW) == 0,
                     "no insert refused and no notification lost in the second hold");
    env.checks.note({"second hold: FOLLOW_UP_TIMEOUT read (value@cycle of the hold):", timeout_reads});
    env.checks.note($sformatf(
                    "second hold: %0d launches held, %0d credits timed out, %0d Syncs owed at once, %0d Follow_Ups checked",
                    held,
                    timeouts_at_release,
                    most_owed,
                    matched
                    ));
  endtask

  task automatic run_test();
    start_block("tb_hold_room");
    watchdog_edges = RESET_DRAIN_CYCLES + 80_000;
    setup_config();
    configure_and_wait_drain();
    hold_room();
    hold_credits();
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
