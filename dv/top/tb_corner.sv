`ifndef CORNER_TOP
`define CORNER_TOP tb_corner
`endif

module `CORNER_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

`ifndef CORNER_CASE
  `define CORNER_CASE 1
`endif
`ifndef CORNER_STEPS
  `define CORNER_STEPS 4
`endif

  localparam int CASE = `CORNER_CASE;
  localparam int STEPS = `CORNER_STEPS;
  localparam int PORT = 0;
  localparam int TB = 0;
  localparam int TB_OTHER = 1;
  localparam logic [7:0] DOMAIN = 8'd30;
  localparam logic [7:0] DOMAIN_OTHER = 8'd31;
  localparam int DELAY_REQ_INTERVAL = 4000;
  localparam int FIRST_DELAY_REQ = 3000;
  localparam int PPS_INPUT_DELAY = INPUT_SYNC_DELAY;
  localparam int BANK_DEPTH = 64;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_master master;
  fz_config_writer writer;

  fz_meas_t seen_meas[$];
  longint unsigned phase_edges[NUM_DOMAINS][$];

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running && rst_n) begin
      if (dut.u_servo.i_meas_valid && dut.u_servo.o_meas_ready)
        seen_meas.push_back(dut.u_servo.i_meas);
      for (int t = 0; t < NUM_DOMAINS; t++)
      if (dut.u_phc.o_phase_change[t]) phase_edges[t].push_back(env.edge_count);
    end
  end
`endif

  `include "fz_tb_tasks.svh"
  `include "tb_corner_slave.svh"
  `include "tb_irq.svh"

  // common set-up

  function automatic void base_config();
    common_config();
    port_source_macs();
    map_time_base(TB, DOMAIN, PORT);
    map_time_base(TB_OTHER, DOMAIN_OTHER, PORT);
  endfunction

  task automatic start(string name);
    start_block(name);
    master = new();
    master.domain = DOMAIN;
  endtask

  task automatic read_counters();
    writer.read_counters(NUM_PORTS);
    env.host.read(REG_IRQ_STATUS, 3000);
    run_until_idle(50_000);
  endtask

  function automatic logic [31:0] irq_status();
    return read_result(3000);
  endfunction

  function automatic void compare_measurements(const ref fz_meas_t expected[$], input string what);
    env.checks.check(
        seen_meas.size() == expected.size(), $sformatf(
        "%s: %0d measurements taken, model %0d", what, seen_meas.size(), expected.size()));
    foreach (expected[i]) begin
      if (i >= seen_meas.size()) break;
      env.checks.check(seen_meas[i] == expected[i], $sformatf(
                       "%s: measurement %0d seen %p model %p", what, i, seen_meas[i], expected[i]));
    end
  endfunction

  // residence across a second boundary of the time base, stepped while the frame is in the switch

  task automatic case_residence();
    localparam int ROUNDS = 3;
    localparam int HOLD = 3_000;
    int copies = 0;
    base_config();
    cfg.tb[TB_OTHER].tc_mode = TC_E2E;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
    end
    configure_and_wait_drain();
    env.time_checker.domains_follow_free = 0;
    env.switch_model.flood_domain[DOMAIN_OTHER] = 1;
    env.switch_model.fixed_delay = HOLD;

    for (int round = 0; round < ROUNDS; round++) begin
      fz_time_t near_boundary;
      fz_frame frame = new();
      fz_xgmii_frame word_frame = new();
      fz_xgmii_frame arrived;
      fz_xgmii_frame forwarded;
      int rx_first = env.rx_in_mon[PORT].frames.size();
      int mac_first = env.mac_rx_mon[PORT].frames.size();
      int tx_first[NUM_PORTS];
      int phase_first = phase_edges[TB_OTHER].size();
      fz_bytes_t original;
      foreach (tx_first[q]) tx_first[q] = env.pcs_tx_mon[q].frames.size();

      // the time base 3,125 cycles before a second boundary, the frame 1,600 cycles before it
      near_boundary.sec  = 48'(1000 + 7 * round);
      near_boundary.ns   = 30'd999_990_000;
      near_boundary.frac = 32'($urandom);
      set_time(TB_OTHER, near_boundary);
      run_until_idle(2_000);
      frame.enc = fz_enc_e'(round % 3);
      frame.vlans = round;
      frame.dst_mac = 48'h011B_1900_0000;
      frame.src_mac = 48'h0200_0000_0C00 | round;
      frame.ipv6_trailer = frame.enc == ENC_IPV6;
      frame.ptp = new(round == 2 ? MSG_DELAY_REQ : MSG_SYNC);
      frame.ptp.domain = DOMAIN_OTHER;
      frame.ptp.clock_id = 64'h0050_C2FF_FE00_0042;
      frame.ptp.port_num = 16'd3;
      frame.ptp.sequence_id = 16'(100 + round);
      frame.ptp.transport_specific = (frame.enc == ENC_IPV4) ? 4'd1 : 4'd0;
      frame.ptp.correction = round == 1 ? -64'sd123_456_789 : 64'($urandom);
      frame.ptp.set_two_step(round == 0);
      word_frame.data = frame.build_with_fcs();
      word_frame.not_before = env.edge_count + 1_500;
      original = word_frame.data;
      env.rx_gen[PORT].push(word_frame);

      // step once the frame has left the receive side, after the boundary has passed
      while (env.mac_rx_mon[PORT].frames.size() == mac_first && env.edge_count < watchdog_edges - 50_000)
      run_edges(1);
      run_edges(1_800);
      case (round)
        0: step_shadow(TB_OTHER, 0, 0, 250_000_000);
        1: step_shadow(TB_OTHER, 1, 1, 0);
        default: step_shadow(TB_OTHER, 1, 0, 700);
      endcase
      step_command(TB_OTHER);
      run_until_idle(20_000);
      run_edges(HOLD + 2_000);

      for (int i = rx_first; i < env.rx_in_mon[PORT].frames.size(); i++)
      if (env.rx_in_mon[PORT].frames[i].data == original) arrived = env.rx_in_mon[PORT].frames[i];
      if (mac_first < env.mac_rx_mon[PORT].frames.size())
        forwarded = env.mac_rx_mon[PORT].frames[mac_first];
      env.checks.check(arrived != null && forwarded != null, $sformatf(
                       "round %0d: frame entered and left port %0d", round, PORT));
      if (arrived == null || forwarded == null) continue;

      // the receive edit against the model
      begin
        fz_bytes_t   data = arrived.data;
        fz_rx_result rx = rx_model.predict(PORT, data, 0, cfg, arrived.capture, 0);
        env.checks.check(rx.edited && forwarded.data == rx.out, $sformatf(
                         "round %0d: frame towards the switch equals the model", round));
      end

      // the step landed while the frame was in the switch and after the second boundary
      env.checks.check(phase_edges[TB_OTHER].size() == phase_first + 2, $sformatf(
                       "round %0d: %0d phase changes, set-time and step expected",
                       round,
                       phase_edges[TB_OTHER].size() - phase_first
                       ));
      if (phase_edges[TB_OTHER].size() == phase_first + 2) begin
        longint unsigned step_edge = phase_edges[TB_OTHER][phase_first+1];
        fz_time_bus_t before_step = env.time_bus.at(step_edge + 5);
        env.checks.check(
            step_edge > forwarded.term_cycle && step_edge + 12 < forwarded.term_cycle + HOLD,
            $sformatf(
            "round %0d: step at edge %0d while the frame was held (left the port at %0d)",
            round,
            step_edge,
            forwarded.term_cycle
            ));
        env.checks.check(before_step.dom[TB_OTHER].sec == arrived.capture.dom[TB_OTHER].sec + 1,
                         $sformatf(
                         "round %0d: second boundary passed before the step (%0d s at ingress, %0d s before the step)",
                         round,
                         arrived.capture.dom[TB_OTHER].sec,
                         before_step.dom[TB_OTHER].sec
                         ));
      end

      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q == PORT) continue;
        for (int i = tx_first[q]; i < env.pcs_tx_mon[q].frames.size(); i++) begin
          fz_xgmii_frame seen = env.pcs_tx_mon[q].frames[i];
          fz_parsed parsed = parse_with_fcs(seen.data);
          fz_bytes_t copy = forwarded.data;
          fz_drain_t drain = '0;
          fz_tx_result tx;
          fz_corr_t residence;
          if (!parsed.is_ptp || parsed.ptp.sequence_id != 16'(100 + round)) continue;
          copies++;
          tx = tx_model.predict(q, copy, 0, cfg, seen.capture, drain);
          env.checks.check(seen.data == tx.out, $sformatf(
                           "round %0d port %0d: copy equals the model", round, q));
          residence = expected_residence(PORT, arrived.start_cycle, q, seen.start_cycle);
          env.checks.check(
              fz_corr_t'(parsed.ptp.correction) - fz_corr_t'(frame.ptp.correction) == residence,
              $sformatf(
              "round %0d port %0d: correctionField gained %0d, residence %0d",
              round,
              q,
              fz_corr_t'(parsed.ptp.correction) - fz_corr_t'(frame.ptp.correction),
              residence
              ));
          env.checks.check(
              seen.capture.epoch[TB_OTHER] != arrived.capture.epoch[TB_OTHER], $sformatf(
              "round %0d port %0d: time base stepped between ingress and egress", round, q));
          env.checks.check(fcs_ok(seen.data) && (parsed.enc == ENC_L2 || parsed.udp_csum_ok),
                           $sformatf("round %0d port %0d: FCS and UDP checksum valid", round, q));
        end
      end
    end
    env.checks.check(copies == ROUNDS * (NUM_PORTS - 1), $sformatf(
                     "%0d forwarded copies checked of %0d", copies, ROUNDS * (NUM_PORTS - 1)));
  endtask

  // sequenceId wrap with lost and late messages, two-step then one-step master

  typedef enum int {
    ACT_SYNC,
    ACT_SYNC_HOLD,
    ACT_SYNC_LOSE,
    ACT_RELEASE,
    ACT_SKIP,
    ACT_LATE_COPY,
    ACT_BAD_NS,
    ACT_SYNC_TWICE,
    ACT_SET_SEQ
  } action_e;

  typedef struct {
    action_e action;
    int value;
  } script_step_t;

  script_step_t script[$][$];
  fz_xgmii_frame sync_words[int];

  function automatic void add(int window, action_e action, int value = 0);
    script_step_t item = '{action: action, value: value};
    while (script.size() <= window) begin
      script_step_t empty[$];
      script.push_back(empty);
    end
    script[window].push_back(item);
  endfunction

  function automatic void act(script_step_t item, longint unsigned edge_number);
    case (item.action)
      ACT_SET_SEQ: master.sync_sequence = 16'(item.value);
      ACT_SKIP: master.sync_sequence++;
      ACT_SYNC, ACT_SYNC_HOLD, ACT_SYNC_LOSE: begin
        int seq_number = master.sync_sequence;
        master.hold_follow_up = item.action != ACT_SYNC;
        master.send_sync(env.rx_gen[PORT], edge_number);
        sync_words[seq_number] = env.rx_gen[PORT].queue[env.rx_gen[PORT].queue.size() -
                                                        ((master.two_step && item.action == ACT_SYNC) ? 2 : 1)];
        // a lost Follow_Up is dropped here and never sent
        if (item.action == ACT_SYNC_LOSE && master.two_step) void'(master.held.pop_back());
        master.hold_follow_up = 0;
      end
      ACT_RELEASE: master.release_held(env.rx_gen[PORT], edge_number);
      ACT_SYNC_TWICE: begin
        fz_xgmii_frame copy = new();
        master.hold_follow_up = 0;
        master.send_sync(env.rx_gen[PORT], edge_number);
        copy.data = env.rx_gen[PORT].queue[env.rx_gen[PORT].queue.size()-1].data;
        env.rx_gen[PORT].push(copy);
      end
      ACT_BAD_NS: begin
        fz_frame frame = new();
        fz_xgmii_frame word_frame = new();
        frame.enc = ENC_L2;
        frame.src_mac = 48'h0050_C212_3401;
        frame.dst_mac = 48'h011B_1900_0000;
        frame.ptp = new(MSG_SYNC);
        frame.ptp.domain = master.domain;
        frame.ptp.clock_id = master.clock_id;
        frame.ptp.port_num = master.port_num;
        frame.ptp.sequence_id = master.sync_sequence;
        frame.ptp.ts_sec = 48'd5;
        frame.ptp.ts_ns = 32'(item.value);
        word_frame.data = frame.build_with_fcs();
        word_frame.not_before = edge_number;
        env.rx_gen[PORT].push(word_frame);
      end
      ACT_LATE_COPY: begin
        fz_xgmii_frame copy = new();
        copy.data = sync_words[item.value].data;
        copy.not_before = edge_number;
        env.rx_gen[PORT].push(copy);
      end
      default: ;
    endcase
  endfunction

  task automatic run_script(string what, output longint unsigned first,
                            output longint unsigned last);
    int window = 0;
    int tx_seen;
    first = env.edge_count;
    cfg.ctx[PORT][TB].role = ROLE_SLAVE;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_SLAVE);
    run_until_idle(2_000);
    tx_seen = env.pcs_tx_mon[PORT].frames.size();
    while (window < script.size() && env.edge_count < watchdog_edges - 20_000) begin
      run_edges(1);
      while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) begin
        fz_xgmii_frame request = env.pcs_tx_mon[PORT].frames[tx_seen];
        tx_seen++;
        if (master.answer(env.rx_gen[PORT], request.data, request.start_cycle)) begin
          for (int i = 0; i < script[window].size(); i++)
          act(script[window][i], request.start_cycle + 800 + 600 * i);
          window++;
        end
      end
    end
    env.checks.check(window == script.size(), $sformatf(
                     "%s: script played %0d windows of %0d", what, window, script.size()));
    run_edges(2 * DELAY_REQ_INTERVAL);
    cfg.ctx[PORT][TB].role = ROLE_DISABLED;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(DELAY_REQ_INTERVAL);
    last = env.edge_count;
  endtask

  // plays the script, then adds the slave model's exchanges and discards for the frames it sent
  task automatic play_script(string what, ref fz_meas_t expected[$], ref int identity,
                             ref int ns_range);
    longint unsigned first;
    longint unsigned last;
    longint unsigned no_marks[$];
    fz_slave_model   slave;
    run_script(what, first, last);
    slave =
        corner_predict(PORT, TB, cfg, {master.clock_id, master.port_num}, first, last, no_marks);
    foreach (slave.measurements[i]) expected.push_back(slave.measurements[i]);
    identity += slave.identity_discards;
    ns_range += slave.range_discards;
    env.checks.note($sformatf("%s: %0d exchanges predicted", what, slave.measurements.size()));
  endtask

  task automatic case_wrap();
    fz_meas_t expected[$];
    int identity = 0;
    int ns_range = 0;
    base_config();
    master.clock.offset_ns = 3.0e9 + $urandom_range(0, 999_999);
    master.clock.ppm = -25.0;
    cfg.port[PORT].rx_latency = 32'h0010_0000;
    cfg.port[PORT].tx_latency = 32'h0012_0000;
    cfg.port[PORT].asymmetry = 32'sd70_000;
    cfg.ctx[PORT][TB].role = ROLE_DISABLED;
    cfg.ctx[PORT][TB].sync_interval = 6_000;
    cfg.ctx[PORT][TB].pending_limit = 4'd0;
    cfg.ctx[PORT][TB].sync_phase = FIRST_DELAY_REQ;
    cfg.ctx[PORT][TB].delay_req_interval = DELAY_REQ_INTERVAL;
    cfg.ctx[PORT][TB].parent = {master.clock_id, master.port_num};
    configure_and_wait_drain();

    // two-step: the Follow_Up of 65535 is lost, 65534's arrives after Sync 0
    master.two_step = 1;
    script.delete();
    add(0, ACT_SET_SEQ, 65532);
    add(0, ACT_SYNC);
    add(1, ACT_SYNC);
    add(2, ACT_SYNC_HOLD);
    add(3, ACT_SYNC_LOSE);
    add(4, ACT_SYNC);
    add(4, ACT_RELEASE);
    add(5, ACT_SYNC_LOSE);
    add(6, ACT_SYNC);
    add(7, ACT_SYNC);
    play_script("two-step", expected, identity, ns_range);

    // one-step: Sync 65535 is lost, a copy of 65534 arrives late after Sync 0
    master.two_step = 0;
    script.delete();
    add(0, ACT_SET_SEQ, 65533);
    add(0, ACT_SYNC);
    add(1, ACT_SYNC);
    add(2, ACT_SKIP);
    add(3, ACT_SYNC);
    add(3, ACT_LATE_COPY, 65534);
    add(4, ACT_SYNC);
    add(4, ACT_LATE_COPY, 0);
    add(5, ACT_BAD_NS, 1_000_000_007);
    add(5, ACT_SYNC_TWICE);
    play_script("one-step", expected, identity, ns_range);

    compare_measurements(expected, "wrap");
    read_counters();
    env.checks.check(
        global_value(GCNT_IDENTITY_DISCARD) == identity, $sformatf(
        "IDENTITY_DISCARD reads %0d, model %0d", global_value(GCNT_IDENTITY_DISCARD), identity));
    // the copy right behind a Sync finds the first entry still stored, so it has no timestamp
    env.checks.check(global_value(GCNT_SYNC_NO_TS) == 1 && counter_value(PORT, CNT_TS_DUPLICATE
                     ) == 1, $sformatf(
                     "SYNC_NO_TS reads %0d and TS_DUPLICATE %0d after a Sync sent twice back to back",
                     global_value(
                         GCNT_SYNC_NO_TS
                     ),
                     counter_value(
                         PORT, CNT_TS_DUPLICATE
                     )
                     ));
    env.checks.check(
        global_value(GCNT_NS_RANGE_DISCARD) == ns_range && ns_range == 1, $sformatf(
        "NS_RANGE_DISCARD reads %0d, model %0d", global_value(GCNT_NS_RANGE_DISCARD), ns_range));
  endtask

  // eight two-step Syncs into full banks

  task automatic case_overflow();
    localparam int SYNC_INTERVAL = 30_000;
    localparam int FIRST_SYNC = 6_000;
    localparam int TIMEOUT = 3_000;
    localparam int ROUNDS = 3;
    int syncs_per_round[ROUNDS];
    int refused = 0;
    int matched = 0;
    int follow_ups = 0;
    int wrong = 0;
    longint unsigned roles_edge;
    longint unsigned freed_edge;
    bit used[int];
    base_config();
    cfg.global_cfg.age_tick = 0;
    cfg.global_cfg.age_limit = 0;
    cfg.global_cfg.follow_up_timeout = TIMEOUT;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].sw_timestamps = 1;
      cfg.port[p].tx_latency = 32'($urandom_range(0, 1 << 20));
      cfg.ctx[p][TB].role = ROLE_DISABLED;
      cfg.ctx[p][TB].two_step = 1;
      cfg.ctx[p][TB].sync_interval = SYNC_INTERVAL;
      cfg.ctx[p][TB].sync_phase = FIRST_SYNC;
    end
    configure_and_wait_drain();

    // every bank filled with ingress timestamps that no consumer takes
    env.switch_model.flood_domain[DOMAIN_OTHER] = 1;
    env.switch_model.flood_mask = '0;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < BANK_DEPTH; k++) begin
        fz_frame frame = new();
        fz_xgmii_frame word_frame = new();
        frame.enc = ENC_L2;
        frame.dst_mac = 48'h011B_1900_0000;
        frame.src_mac = 48'h0200_0000_0D00 | p;
        frame.ptp = new(MSG_DELAY_REQ);
        frame.ptp.domain = DOMAIN_OTHER;
        frame.ptp.clock_id = 64'h0050_C2FF_FE00_0100 | p;
        frame.ptp.port_num = 16'd1;
        frame.ptp.sequence_id = 16'(k);
        word_frame.data = frame.build_with_fcs();
        env.rx_gen[p].push(word_frame);
      end
    run_until_idle(50_000);
    run_edges(500);
    read_counters();
    for (int p = 0; p < NUM_PORTS; p++)
      env.checks.check(
          counter_value(p, CNT_TS_OVERFLOW) == 0, $sformatf(
          "port %0d: bank filled without overflow (%0d)", p, counter_value(p, CNT_TS_OVERFLOW)));

    // the master contexts start together, the first Syncs meet full banks
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.ctx[p][TB].role = ROLE_MASTER;
      env.host.write(ctx_reg(p, TB, 16'h00), ROLE_MASTER);
    end
    run_until_idle(2_000);
    roles_edge = env.edge_count;
    run_edges(FIRST_SYNC + 1_000 + TIMEOUT + 2_000);
    read_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      refused += counter_value(p, CNT_TS_OVERFLOW);
      env.checks.check(counter_value(p, CNT_TS_OVERFLOW) == 1, $sformatf(
                       "port %0d: TS_OVERFLOW reads %0d after one Sync into a full bank",
                       p,
                       counter_value(
                           p, CNT_TS_OVERFLOW
                       )
                       ));
    end
    env.checks.check(global_value(GCNT_FOLLOW_UP_TIMEOUT) == NUM_PORTS, $sformatf(
                     "FOLLOW_UP_TIMEOUT reads %0d, %0d credits owed",
                     global_value(
                         GCNT_FOLLOW_UP_TIMEOUT
                     ),
                     NUM_PORTS
                     ));
    irq_cycle(4, 0, "TS_OVERFLOW");

    // age the fill out once, then stop aging so no later entry is taken by a tick
    env.host.write(REG_AGE, {12'd0, 4'd1, 16'd1_000});
    run_until_idle(2_000);
    run_edges(2_500);
    env.host.write(REG_AGE, 32'd0);
    run_until_idle(2_000);
    freed_edge = env.edge_count;
    read_counters();
    for (int p = 0; p < NUM_PORTS; p++)
      env.checks.check(
          counter_value(p, CNT_TS_AGED) == BANK_DEPTH, $sformatf(
          "port %0d: TS_AGED reads %0d, %0d filled", p, counter_value(p, CNT_TS_AGED), BANK_DEPTH));
    env.checks.check(freed_edge < roles_edge + FIRST_SYNC + SYNC_INTERVAL - 2_000,
                     "banks freed before the next Syncs");
    run_edges(roles_edge + FIRST_SYNC + (ROUNDS - 1) * SYNC_INTERVAL + 2_000 - env.edge_count);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.ctx[p][TB].role = ROLE_DISABLED;
      env.host.write(ctx_reg(p, TB, 16'h00), ROLE_DISABLED);
    end
    run_until_idle(20_000);
    run_edges(TIMEOUT + 2_000);

    // every Sync on the wire: none of the first round has a Follow_Up, every later one has its own
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.pcs_tx_mon[p].frames[i]) begin
        fz_xgmii_frame sync = env.pcs_tx_mon[p].frames[i];
        fz_drain_t drain = '0;
        fz_tx_result predicted;
        fz_gen_desc_t desc;
        fz_bytes_t expected;
        int found = -1;
        int round;
        if (sync.start_cycle < roles_edge) continue;
        predicted = tx_model.predict(p, sync.data, 0, cfg, sync.capture, drain);
        if (!predicted.parsed.is_ptp || predicted.parsed.ptp.msg_type != 4'h0 || predicted.parsed.tb != TB)
          continue;
        round = sync.start_cycle < freed_edge ? 0 : (sync.start_cycle < roles_edge + FIRST_SYNC + SYNC_INTERVAL +
                                                     SYNC_INTERVAL / 2 ? 1 : 2);
        syncs_per_round[round]++;
        desc = follow_up_desc(p, TB, predicted);
        expected = gen_frame(cfg, desc);
        foreach (env.cpu_out.frames[j]) begin
          fz_bytes_t body = env.cpu_out.frames[j].data;
          fz_parsed  parsed = parse_frame(body);
          if (used.exists(
                  j
              ) || env.cpu_out.frames[j].port != p || !parsed.is_ptp || parsed.ptp.msg_type !=
                  4'h8 || parsed.ptp.sequence_id != desc.sequence_id || parsed.ptp.domain != DOMAIN)
            continue;
          found   = j;
          used[j] = 1;
          if (env.cpu_out.frames[j].data != expected) wrong++;
          break;
        end
        if (round == 0)
          env.checks.check(
              found < 0, $sformatf(
              "port %0d Sync %0d refused by the full bank has no Follow_Up", p, desc.sequence_id));
        else
          env.checks.check(found >= 0 && env.cpu_out.frames[found].data == expected, $sformatf(
                           "port %0d Sync %0d after the banks were freed: Follow_Up equal to the model",
                           p,
                           desc.sequence_id
                           ));
        if (found >= 0) matched++;
      end
    foreach (env.cpu_out.frames[j]) begin
      fz_bytes_t body = env.cpu_out.frames[j].data;
      fz_parsed  parsed = parse_frame(body);
      if (parsed.is_ptp && parsed.ptp.msg_type == 4'h8) follow_ups++;
    end
    foreach (syncs_per_round[r])
      env.checks.check(syncs_per_round[r] == NUM_PORTS, $sformatf(
                       "round %0d: %0d Syncs left, %0d expected", r, syncs_per_round[r], NUM_PORTS
                       ));
    env.checks.check(wrong == 0 && follow_ups == matched, $sformatf(
                     "%0d Follow_Ups on the generated stream, %0d matched to their Sync, %0d with a wrong body",
                     follow_ups,
                     matched,
                     wrong
                     ));
    env.checks.note($sformatf("%0d inserts refused for a full bank", refused));
  endtask

  // 1PPS input: a short glitch just ahead of an edge, a dropout inside the filter, and a long glitch
  // that the window rejects

  localparam int PPS_FILTER = 4;
  localparam int PPS_SPACING = 40_000;
  localparam int PPS_WINDOW_NS = 999_900_000;

  int records_checked;
  fz_epoch_t [NUM_DOMAINS-1:0] pps_epochs;

  function automatic void pps_read_record(int base_tag);
    for (int w = 0; w < INPUT_TS_WORDS; w++) env.host.read(input_ts_reg(w), base_tag + w);
  endfunction

  // the record of an edge whose synchronized level first showed in the bus cycle of sync_edge
  function automatic void pps_check_record(int base_tag, longint unsigned sync_edge, string what);
    fz_time_bus_t bus = env.time_bus.at(sync_edge);
    fz_ts_t [NUM_DOMAINS-1:0] stamps;
    logic [31:0] expected[INPUT_TS_WORDS];
    int wrong = 0;
    for (int t = 0; t < NUM_DOMAINS; t++)
      stamps[t] = ts_from_units(
          time_units(bus.dom[t]) - s128_t'(PPS_INPUT_DELAY) - s128_t'(cfg.global_cfg.pps_in_delay)
      );
    input_ts_record(0, stamps, pps_epochs, expected);
    for (int w = 0; w < INPUT_TS_WORDS; w++) begin
      if (read_result(base_tag + w) === expected[w]) continue;
      if (wrong == 0)
        env.checks.note($sformatf("%s: word %0d read %08h, model %08h (bus cycle %0d)", what, w,
                                  read_result(base_tag + w), expected[w], env.cycle_of(sync_edge)));
      wrong++;
    end
    records_checked++;
    env.checks.check(wrong == 0, $sformatf(
                     "%s: record equals the time bases at bus cycle %0d less the input delay, with their epochs (%0d words wrong)",
                     what,
                     env.cycle_of(
                         sync_edge
                     ),
                     wrong
                     ));
  endfunction

  task automatic pps_wait_edge(int count);
    while (env.pps_source.edges.size() < count && env.edge_count < watchdog_edges - 10_000)
      run_edges(1);
  endtask

  task automatic case_pps();
    longint unsigned edge_1;
    longint unsigned edge_2;
    longint unsigned edge_3;
    longint unsigned edge_4;
    fz_time_t other_time;
    base_config();
    cfg.global_cfg.pps_in_enable = 1;
    cfg.global_cfg.pps_filter = 8'(PPS_FILTER);
    cfg.global_cfg.pps_window = 30'(PPS_WINDOW_NS);
    cfg.global_cfg.pps_in_delay = 32'($urandom_range(0, 1 << 24));
    configure_and_wait_drain();
    env.host.write(16'h0034, {16'd0, 8'(PPS_FILTER), 5'd0, 2'd0, 1'b1});
    env.host.write(16'h0038, PPS_WINDOW_NS);
    env.host.write(16'h003C, cfg.global_cfg.pps_in_delay);
    other_time.sec  = 48'h0001_2345_6789;
    other_time.ns   = 30'd999_999_000;
    other_time.frac = 32'hDEAD_BEEF;
    set_time(TB_OTHER, other_time);
    pps_epochs = '0;
    pps_epochs[TB_OTHER] = 1;
    run_until_idle(2_000);
    env.time_checker.domains_follow_free = 0;
    env.pps_source.width_cycles = 1_000;

    // edge 1, clean
    edge_1 = env.edge_count + 2_000;
    env.pps_source.schedule(edge_1);
    pps_wait_edge(1);
    run_edges(1_500);
    irq_cycle(2, 1, "INPUT_TS with a record held");
    pps_read_record(100);
    run_until_idle(2_000);
    pps_check_record(100, edge_1 + 2, "clean edge");

    // edge 2 with a glitch of one cycle less than the filter, ending three cycles before it
    edge_2 = edge_1 + PPS_SPACING;
    env.pps_source.schedule(edge_2);
    env.pps_source.glitch_at = edge_2 - 3 - (PPS_FILTER - 1);
    env.pps_source.glitch_width = PPS_FILTER - 1;
    pps_wait_edge(2);
    run_edges(1_500);
    pps_read_record(200);
    env.host.read(REG_INPUT_TS, 250);
    run_until_idle(2_000);
    pps_check_record(200, edge_2 + 2, "edge after a short glitch");
    env.checks.check(read_result(250) == 0, "short glitch gave no record of its own");

    // edge 3 drops out for two cycles after two high ones, so the filter starts again
    edge_3 = edge_2 + PPS_SPACING;
    env.pps_source.schedule(edge_3);
    env.pps_source.width_cycles = 2;
    pps_wait_edge(3);
    env.pps_source.glitch_at = edge_3 + 4;
    env.pps_source.glitch_width = 1_000;
    env.pps_source.width_cycles = 1_000;
    run_edges(1_500);
    pps_read_record(300);
    run_until_idle(2_000);
    pps_check_record(300, edge_3 + 4 + 2, "edge with a dropout inside the filter");

    // a glitch that passes the filter 16 us after edge 3 is outside the window, a short one later is ignored
    env.pps_source.glitch_at = edge_3 + 5_000;
    env.pps_source.glitch_width = PPS_FILTER + 6;
    run_edges(edge_3 + 5_000 + 1_000 - env.edge_count);
    env.pps_source.glitch_at = edge_3 + 20_000;
    env.pps_source.glitch_width = PPS_FILTER - 1;
    run_edges(edge_3 + 20_000 + 1_000 - env.edge_count);
    env.host.read(REG_INPUT_TS, 350);
    read_counters();
    env.checks.check(read_result(350) == 0, "rejected and filtered glitches gave no record");
    env.checks.check(global_value(7) == 1, $sformatf(
                     "PPS_REJECTED reads %0d after one glitch outside the window", global_value(7)
                     ));
    irq_cycle(9, 0, "PPS_REJECTED");

    // edge 4, clean again
    edge_4 = edge_3 + 2 * PPS_SPACING;
    env.pps_source.schedule(edge_4);
    pps_wait_edge(4);
    run_edges(1_500);
    pps_read_record(400);
    run_until_idle(2_000);
    pps_check_record(400, edge_4 + 2, "clean edge after the glitches");
    env.checks.check(records_checked == 4, $sformatf("%0d records checked", records_checked));
  endtask

  // a burst of software steps between t2 and t3, two-step then one-step master

  task automatic case_epoch();
    localparam int EXCHANGES = 4;
    localparam int STEP_NS = 20_000;
    localparam real DELAY_NS = 1000.0;
    localparam real ACROSS_NS = 5_000.0;
    longint unsigned marks[$];
    fz_meas_t expected[$];
    int epoch_expected = 0;
    int across = 0;
    logic [31:0] discards_before;
    base_config();
    master.clock.offset_ns = 2.2e9 + $urandom_range(0, 999_999);
    cfg.ctx[PORT][TB].role = ROLE_DISABLED;
    cfg.ctx[PORT][TB].sync_interval = 200_000;
    cfg.ctx[PORT][TB].sync_phase = FIRST_DELAY_REQ;
    cfg.ctx[PORT][TB].delay_req_interval = DELAY_REQ_INTERVAL;
    cfg.ctx[PORT][TB].parent = {master.clock_id, master.port_num};
    configure_and_wait_drain();
    env.time_checker.domains_follow_free = 0;
    step_shadow(TB, 0, 0, STEP_NS);
    read_counters();
    discards_before = global_value(GCNT_EPOCH_DISCARD);

    for (int phase = 0; phase < 2; phase++) begin
      int requests = 0;
      int tx_seen;
      longint unsigned burst_edge = 0;
      longint unsigned first = env.edge_count;
      longint unsigned deadline;
      master.two_step = phase == 0;
      cfg.ctx[PORT][TB].role = ROLE_SLAVE;
      env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_SLAVE);
      run_until_idle(2_000);
      tx_seen = env.pcs_tx_mon[PORT].frames.size();
      master.send_sync(env.rx_gen[PORT], env.edge_count + 500);
      deadline = env.edge_count + FIRST_DELAY_REQ + (EXCHANGES + 2) * DELAY_REQ_INTERVAL;
      while (requests < EXCHANGES && env.edge_count < deadline) begin
        run_edges(1);
        while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) begin
          fz_xgmii_frame request = env.pcs_tx_mon[PORT].frames[tx_seen];
          tx_seen++;
          if (master.answer(env.rx_gen[PORT], request.data, request.start_cycle)) begin
            requests++;
            if (requests < EXCHANGES)
              master.send_sync(env.rx_gen[PORT], request.start_cycle + 1_500);
            // the steps fall after the next Sync's t2 and before the next Delay_Req's t3
            if (requests == 1) burst_edge = request.start_cycle + 2_200;
          end
        end
        if (burst_edge != 0 && env.edge_count >= burst_edge) begin
          marks.push_back(env.edge_count);
          repeat (STEPS) step_command(TB);
          burst_edge = 0;
        end
      end
      env.checks.check(requests == EXCHANGES, $sformatf(
                       "phase %0d: %0d Delay_Req answered of %0d", phase, requests, EXCHANGES));
      run_edges(DELAY_REQ_INTERVAL / 2);
      cfg.ctx[PORT][TB].role = ROLE_DISABLED;
      env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_DISABLED);
      run_until_idle(20_000);
      run_edges(DELAY_REQ_INTERVAL);
      begin
        fz_slave_model slave = corner_predict(
            PORT, TB, cfg, {master.clock_id, master.port_num}, first, env.edge_count, marks
        );
        foreach (slave.measurements[i]) begin
          fz_meas_t meas = slave.measurements[i];
          // the bus epoch after k bursts of STEPS steps
          meas.epoch = fz_epoch_t'(STEPS * meas.epoch);
          expected.push_back(meas);
        end
        epoch_expected += slave.epoch_discards;
      end
    end

    env.checks.check(phase_edges[TB].size() == 2 * STEPS, $sformatf(
                     "%0d phase changes of %0d steps", phase_edges[TB].size(), 2 * STEPS));
    foreach (seen_meas[i]) begin
      real delay_ns = real'(seen_meas[i].delay) / 131072.0;
      if (delay_ns > DELAY_NS + ACROSS_NS || delay_ns < DELAY_NS - ACROSS_NS) across++;
    end
    env.checks.check(across == 0, $sformatf(
                     "%0d of %0d measurements pair timestamps across the %0d steps",
                     across,
                     seen_meas.size(),
                     STEPS
                     ));
    compare_measurements(expected, $sformatf("%0d steps", STEPS));
    read_counters();
    env.checks.check(global_value(GCNT_EPOCH_DISCARD) - discards_before == epoch_expected,
                     $sformatf(
                     "EPOCH_DISCARD gained %0d, model %0d",
                     global_value(
                         GCNT_EPOCH_DISCARD
                     ) - discards_before,
                     epoch_expected
                     ));
  endtask

  task automatic run_test();
    case (CASE)
      1: begin
        start("tb_corner_residence");
        case_residence();
      end
      2: begin
        start("tb_corner_wrap");
        case_wrap();
      end
      3: begin
        start("tb_corner_overflow");
        case_overflow();
      end
      4: begin
        start("tb_corner_pps");
        case_pps();
      end
      5: begin
        start($sformatf("tb_corner_epoch%0d", STEPS));
        case_epoch();
      end
      default: $fatal(1, "tb_corner: no case %0d", CASE);
    endcase
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
