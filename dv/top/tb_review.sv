`ifndef REVIEW_TOP
`define REVIEW_TOP tb_review
`endif

module `REVIEW_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

`ifndef REVIEW_CASE
  `define REVIEW_CASE 1
`endif

  localparam int CASE = `REVIEW_CASE;
  localparam int LATENCY = SHIM_LATENCY;
  localparam logic [7:0] DOMAIN_PLAIN = 8'd10;
  localparam logic [7:0] DOMAIN_TC = 8'd11;
  localparam int TB_PLAIN = 0;
  localparam int TB_TC = 1;
  localparam int PORT = 0;
  localparam int DELAY_REQ_INTERVAL = 4000;
  localparam int FIRST_DELAY_REQ = 3000;
  localparam int BURST = 64;
  localparam real ASYMMETRY_NS = 100.0;
  localparam real RESIDUAL_LIMIT_NS = 2.0;
  localparam logic [63:0] PEER_CLOCK = 64'h0050_C2FF_FE77_8801;

  fz_cfg_t cfg;
  int slave_port = PORT;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_master master;
  fz_config_writer writer;

  fz_meas_t seen_meas[$];
  fz_meas_t expected_meas[$];
  real true_offset_ns[$];
  longint unsigned phase_change_edges[$];
  longint unsigned servo_step_edges[$];
  longint unsigned servo_slew_edges[$];

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running && rst_n) begin
      if (dut.u_servo.i_meas_valid && dut.u_servo.o_meas_ready)
        seen_meas.push_back(dut.u_servo.i_meas);
      if (dut.u_phc.o_phase_change[TB_PLAIN]) phase_change_edges.push_back(env.edge_count);
      if (dut.u_phc.i_servo_cmd.valid && dut.u_phc.i_servo_cmd.step && dut.u_phc.i_servo_cmd.tb == TB_PLAIN)
        servo_step_edges.push_back(env.edge_count);
      if (dut.u_phc.i_servo_cmd.valid && dut.u_phc.i_servo_cmd.slew && dut.u_phc.i_servo_cmd.tb == TB_PLAIN)
        servo_slew_edges.push_back(env.edge_count);
    end
  end
`endif

  `include "fz_tb_tasks.svh"
  `include "fz_tb_exchange.svh"

  // configuration shared by the cases
  function automatic void base_config();
    common_config();
    random_latencies(1 << 16, 1 << 22);
    port_source_macs();
    map_time_base(TB_PLAIN, DOMAIN_PLAIN, PORT);
    map_time_base(TB_TC, DOMAIN_TC, PORT);
  endfunction

  function automatic void slave_context(int tb);
    cfg.ctx[slave_port][tb].role = ROLE_SLAVE;
    cfg.ctx[slave_port][tb].sync_interval = 200_000;
    cfg.ctx[slave_port][tb].sync_phase = FIRST_DELAY_REQ;
    cfg.ctx[slave_port][tb].delay_req_interval = DELAY_REQ_INTERVAL;
    cfg.ctx[slave_port][tb].parent = {master.clock_id, master.port_num};
  endfunction

  task automatic start(string name);
    start_block(name);
    master = new();
  endtask

  function automatic fz_frame ptp_frame(logic [3:0] msg_type, logic [7:0] domain, int seq_number,
                                        fz_enc_e enc);
    fz_frame frame = new();
    frame.enc = enc;
    frame.vlans = 0;
    frame.dst_mac = 48'h011B_1900_0000;
    frame.src_mac = 48'h0200_0000_0C00 | seq_number;
    frame.ipv6_trailer = enc == ENC_IPV6;
    frame.ptp = new(msg_type);
    frame.ptp.domain = domain;
    frame.ptp.clock_id = 64'h0050_C2FF_FE00_0042;
    frame.ptp.port_num = 16'd3;
    frame.ptp.sequence_id = 16'(seq_number);
    frame.ptp.transport_specific = (enc == ENC_IPV4) ? 4'd1 : 4'd0;
    return frame;
  endfunction

  // domain time at an edge as the ports see it (the bus of the cycle before), 2^-16 ns
  function automatic s128_t slave_units(longint unsigned edge_number, int tb);
    fz_time_bus_t bus = env.time_bus.at(edge_number - 1);
    return time_units(bus.dom[tb]);
  endfunction

  // slave exchanges with the partner master on port PORT, time base tb; a burst of transit
  // Delay_Req from another clock can be queued right behind every Sync
  task automatic slave_exchanges(int tb, int exchanges, int burst_domain = -1);
    int requests = 0;
    int tx_seen = env.pcs_tx_mon[slave_port].frames.size();
    int rx_first = env.rx_in_mon[slave_port].frames.size();
    fz_xgmii_frame syncs_rx[$];
    fz_xgmii_frame responses_rx[$];
    fz_xgmii_frame requests_tx[$];
    fz_xgmii_frame answered[$];
    longint unsigned deadline;
    int burst_seq = 0;
    int formed;

    cfg.ctx[slave_port][tb].role = ROLE_SLAVE;
    env.host.write(ctx_reg(slave_port, tb, 16'h00), ROLE_SLAVE);
    run_until_idle(2_000);
    master.send_sync(env.rx_gen[slave_port], env.edge_count + 500);
    if (burst_domain >= 0) burst_seq = queue_burst(8'(burst_domain), burst_seq);

    deadline = env.edge_count + FIRST_DELAY_REQ + (exchanges + 1) * DELAY_REQ_INTERVAL + BURST * 40;
    while (requests < exchanges) begin
      run_edges(1);
      if (env.edge_count > deadline) break;
      answered.delete();
      answer_requests(slave_port, tx_seen, answered);
      foreach (answered[i]) begin
        requests_tx.push_back(answered[i]);
        requests++;
        if (requests < exchanges) begin
          master.send_sync(env.rx_gen[slave_port], answered[i].start_cycle + 1_500);
          if (burst_domain >= 0) burst_seq = queue_burst(8'(burst_domain), burst_seq);
        end
      end
    end
    env.checks.check(requests == exchanges, $sformatf(
                     "%0d Delay_Req answered of %0d", requests, exchanges));
    run_edges(DELAY_REQ_INTERVAL / 2);
    env.host.write(ctx_reg(slave_port, tb, 16'h00), ROLE_DISABLED);
    run_until_idle(40_000);
    run_edges(DELAY_REQ_INTERVAL);

    for (int i = rx_first; i < env.rx_in_mon[slave_port].frames.size(); i++) begin
      fz_parsed parsed = parse_with_fcs(env.rx_in_mon[slave_port].frames[i].data);
      if (!parsed.is_ptp || parsed.ptp.domain != master.domain) continue;
      if (parsed.ptp.msg_type == 4'h0) syncs_rx.push_back(env.rx_in_mon[slave_port].frames[i]);
      if (parsed.ptp.msg_type == 4'h9) responses_rx.push_back(env.rx_in_mon[slave_port].frames[i]);
    end

    formed = expect_exchanges(slave_port, tb, syncs_rx, requests_tx, responses_rx,
                              $sformatf("time base %0d", tb));

    // slave minus master at the two start characters
    for (int k = 0; k < formed; k++) begin
      s128_t sync_error;
      s128_t request_error;
      sync_error = time_units(syncs_rx[k].capture.dom[tb]) -
          s128_t'(master.clock.amount_at(real'(syncs_rx[k].start_cycle) * 3.2));
      request_error = time_units(requests_tx[k].capture.dom[tb]) -
          s128_t'(master.clock.amount_at(real'(requests_tx[k].start_cycle) * 3.2));
      true_offset_ns.push_back((real'(sync_error) + real'(request_error)) / 2.0 / 65536.0);
    end
  endtask

  // back-to-back minimum-size Delay_Req from a clock behind the port
  function automatic int queue_burst(logic [7:0] domain, int first_seq);
    for (int i = 0; i < BURST; i++) begin
      fz_frame frame = ptp_frame(MSG_DELAY_REQ, domain, first_seq + i, ENC_L2);
      fz_xgmii_frame word_frame = new();
      frame.ptp.correction = 64'($urandom_range(0, 1 << 20));
      word_frame.data = frame.build_with_fcs();
      env.checks.check(word_frame.data.size() == 64, "burst frame has the minimum size");
      env.rx_gen[PORT].push(word_frame);
    end
    return first_seq + BURST;
  endfunction

  function automatic void compare_measurements();
    env.checks.check(seen_meas.size() == expected_meas.size() && expected_meas.size() != 0,
                     $sformatf(
                     "%0d measurements taken, model %0d", seen_meas.size(), expected_meas.size()));
    foreach (expected_meas[i]) begin
      if (i >= seen_meas.size()) break;
      env.checks.check(seen_meas[i] == expected_meas[i], $sformatf(
                       "measurement %0d: seen %p model %p", i, seen_meas[i], expected_meas[i]));
    end
  endfunction

  // reserved bytes from outside, opaque and transparent time bases
  task automatic case_reserved();
    fz_frame sent[int];
    int seq_number = 0;
    int copies = 0;
    base_config();
    cfg.tb[TB_TC].tc_mode = TC_E2E;
    cfg.port[PORT].asymmetry = 0;
    configure_and_wait_drain();
    env.switch_model.flood_domain[DOMAIN_PLAIN] = 1;
    env.switch_model.flood_domain[DOMAIN_TC] = 1;

    for (int enc = 0; enc < 3; enc++)
      for (int tc = 0; tc < 2; tc++) begin
        fz_frame frame = ptp_frame(
            MSG_SYNC, tc ? DOMAIN_TC : DOMAIN_PLAIN, seq_number, fz_enc_e'(enc)
        );
        fz_xgmii_frame word_frame = new();
        frame.ptp.type_specific = tc ? 32'h0000_0001 : 32'h8000_0000;
        frame.ptp.correction = 0;
        frame.ptp.set_two_step(seq_number % 3 == 0);
        frame.ptp.ts_sec = 48'($urandom);
        frame.ptp.ts_ns  = $urandom_range(999_999_999);
        word_frame.data  = frame.build_with_fcs();
        sent[seq_number] = frame;
        env.rx_gen[PORT].push(word_frame);
        seq_number++;
      end
    run_until_idle(50_000);
    run_edges(3_000);

    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == PORT) continue;
      foreach (env.pcs_tx_mon[q].frames[i]) begin
        fz_xgmii_frame seen = env.pcs_tx_mon[q].frames[i];
        fz_parsed parsed = parse_with_fcs(seen.data);
        fz_bytes_t original;
        fz_xgmii_frame arrived;
        int differ = 0;
        if (!parsed.is_ptp || !sent.exists(parsed.ptp.sequence_id)) continue;
        original = sent[parsed.ptp.sequence_id].build_with_fcs();
        foreach (env.rx_in_mon[PORT].frames[k])
        if (env.rx_in_mon[PORT].frames[k].data == original) arrived = env.rx_in_mon[PORT].frames[k];
        if (arrived == null) begin
          env.checks.check(0, $sformatf(
                           "port %0d: sequenceId %0d never entered", q, parsed.ptp.sequence_id));
          continue;
        end
        copies++;
        env.checks.check(
            get32(seen.data, parsed.ptp_off + 16) == sent[parsed.ptp.sequence_id].ptp.type_specific,
            $sformatf("port %0d sequenceId %0d keeps its reserved bytes", q, parsed.ptp.sequence_id
            ));
        if (parsed.ptp.domain == DOMAIN_PLAIN) begin
          env.checks.check(
              seen.data == original, $sformatf(
              "port %0d sequenceId %0d leaves byte for byte unchanged", q, parsed.ptp.sequence_id));
        end else begin
          fz_corr_t expected = expected_residence(PORT, arrived.start_cycle, q, seen.start_cycle);
          fz_parsed original_parsed = parse_with_fcs(original);
          foreach (original[b]) begin
            bit field = (b >= original_parsed.ptp_off + 8 && b < original_parsed.ptp_off + 16) ||
                        (original_parsed.udp_off >= 0 && b >= original_parsed.udp_off + 6 && b < original_parsed.udp_off + 8) ||
                        b >= original.size() - 4;
            if (!field && (b >= seen.data.size() || original[b] != seen.data[b])) differ++;
          end
          env.checks.check(seen.data.size() == original.size() && differ == 0, $sformatf(
                           "port %0d sequenceId %0d changed %0d bytes outside correctionField",
                           q,
                           parsed.ptp.sequence_id,
                           differ
                           ));
          env.checks.check(fz_corr_t'(parsed.ptp.correction) == expected, $sformatf(
                           "port %0d sequenceId %0d gained %0d, residence %0d",
                           q,
                           parsed.ptp.sequence_id,
                           parsed.ptp.correction,
                           expected
                           ));
          env.checks.check(fcs_ok(seen.data), "edited copy has a valid FCS");
          if (parsed.enc != ENC_L2)
            env.checks.check(parsed.udp_csum_ok, "edited copy has a valid UDP checksum");
        end
      end
    end
    env.checks.check(copies == 6 * (NUM_PORTS - 1), $sformatf("%0d forwarded copies checked", copies
                     ));
  endtask

  // peer delay responder after a long uptime, and a restored Sync on a transparent slave
  task automatic case_restore();
    int resp_seen = 0;
    int tx_first;
    fz_bytes_t request_data;
    fz_xgmii_frame request_in;
    fz_frame request;
    fz_xgmii_frame word_frame = new();
    base_config();
    cfg.tb[TB_PLAIN].tc_mode = TC_P2P;
    cfg.tb[TB_TC].tc_mode = TC_E2E;
    cfg.port[PORT].peer_enable = 1;
    cfg.port[PORT].peer_two_step = 0;
    cfg.port[PORT].pdelay_interval = 32'hFFFF_FFFF;
    master.domain = DOMAIN_TC;
    master.clock.offset_ns = 1.3e9;
    master.extra_sync = 64'sd7_000_000;
    master.extra_delay_resp = 64'sd123_456;
    slave_port = 1;
    cfg.tb[TB_TC].source_port = slave_port;
    slave_context(TB_TC);
    cfg.ctx[slave_port][TB_TC].role = ROLE_DISABLED;
    configure_and_wait_drain();

    // the source port is not part of the common configuration, and its reset value is port 0
    writer.servo(TB_TC, cfg.tb[TB_TC]);
    run_until_idle(5_000);
    run_edges(200_000);

    // Pdelay_Req from the peer with correctionField 0
    tx_first = env.pcs_tx_mon[PORT].frames.size();
    request = ptp_frame(MSG_PDELAY_REQ, DOMAIN_PLAIN, 77, ENC_L2);
    request.dst_mac = 48'h0180_C200_000E;
    request.ptp.clock_id = PEER_CLOCK;
    request.ptp.port_num = 16'd1;
    request.ptp.correction = 0;
    word_frame.data = request.build_with_fcs();
    request_data = word_frame.data;
    env.rx_gen[PORT].push(word_frame);
    run_until_idle(20_000);
    run_edges(5_000);
    foreach (env.rx_in_mon[PORT].frames[k])
      if (env.rx_in_mon[PORT].frames[k].data == request_data)
        request_in = env.rx_in_mon[PORT].frames[k];
    env.checks.check(request_in != null, "Pdelay_Req entered the port");
    for (int i = tx_first; i < env.pcs_tx_mon[PORT].frames.size(); i++) begin
      fz_xgmii_frame seen = env.pcs_tx_mon[PORT].frames[i];
      fz_parsed parsed = parse_with_fcs(seen.data);
      fz_corr_t turnaround;
      if (!parsed.is_ptp || parsed.ptp.msg_type != MSG_PDELAY_RESP || request_in == null) continue;
      resp_seen++;
      turnaround = expected_residence(PORT, request_in.start_cycle, PORT, seen.start_cycle);
      env.checks.check(
          !parsed.ptp.two_step() && parsed.ptp.sequence_id == 16'd77 && parsed.ptp.req_clock_id == PEER_CLOCK,
          "one-step Pdelay_Resp answers the request");
      env.checks.check(fz_corr_t'(parsed.ptp.correction) == turnaround, $sformatf(
                       "Pdelay_Resp correctionField %0d, turnaround %0d (uptime %0d cycles)",
                       parsed.ptp.correction,
                       turnaround,
                       env.cycle_of(
                           seen.start_cycle
                       )
                       ));
      env.checks.check(parsed.ptp.ts_sec == 0 && parsed.ptp.ts_ns == 0,
                       "one-step requestReceiptTimestamp zero");
      env.checks.check(fcs_ok(seen.data), "Pdelay_Resp has a valid FCS");
    end
    env.checks.check(resp_seen == 1, $sformatf("%0d Pdelay_Resp seen, 1 expected", resp_seen));

    // Sync on a slave context of the transparent time base reaches the exchange as it arrived
    slave_exchanges(TB_TC, 3);
    compare_measurements();
  endtask

  // a burst of transit Delay_Req while the port's own slave exchange runs
  task automatic case_transit();
    base_config();
    cfg.tb[TB_TC].tc_mode = TC_E2E;
    cfg.port[PORT].sw_timestamps = 0;
    master.domain = DOMAIN_PLAIN;
    master.clock.offset_ns = 2.1e9;
    master.extra_sync = 64'($urandom_range(0, 1 << 20));
    slave_context(TB_PLAIN);
    cfg.ctx[PORT][TB_PLAIN].role = ROLE_DISABLED;
    configure_and_wait_drain();
    env.switch_model.flood_domain[DOMAIN_TC] = 1;

    slave_exchanges(TB_PLAIN, 3, DOMAIN_TC);
    compare_measurements();

    // the model inserts nothing for the transit frames
    begin
      int transit = 0;
      int inserts = 0;
      foreach (env.rx_in_mon[PORT].frames[i]) begin
        fz_xgmii_frame sent = env.rx_in_mon[PORT].frames[i];
        fz_bytes_t data = sent.data;
        fz_parsed parsed = parse_with_fcs(data);
        fz_rx_result rx;
        if (!parsed.is_ptp || parsed.ptp.domain != DOMAIN_TC) continue;
        rx = rx_model.predict(PORT, data, 0, cfg, sent.capture, 0);
        transit++;
        if (rx.insert) inserts++;
      end
      env.checks.check(transit == 3 * BURST, $sformatf("%0d transit Delay_Req entered", transit));
      env.checks.check(inserts == 0, $sformatf("model inserts %0d transit timestamps", inserts));
    end

    read_all_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.checks.check(counter_value(p, CNT_TS_OVERFLOW) == 0, $sformatf(
                       "port %0d TS_OVERFLOW reads %0d", p, counter_value(p, CNT_TS_OVERFLOW)));
      env.checks.check(counter_value(p, CNT_TS_DUPLICATE) == 0, $sformatf(
                       "port %0d TS_DUPLICATE reads %0d", p, counter_value(p, CNT_TS_DUPLICATE)));
    end
  endtask

  // asymmetric link on a slave port
  task automatic case_asymmetry();
    base_config();
    cfg.port[PORT].rx_latency = 0;
    cfg.port[PORT].tx_latency = 0;
    cfg.port[PORT].asymmetry = 32'(longint'(ASYMMETRY_NS * 65536.0));
    master.domain = DOMAIN_PLAIN;
    master.clock.offset_ns = 1.7e9 + $urandom_range(0, 999_999);
    master.delay_ms_ns = 5100.0;
    master.delay_sm_ns = 4900.0;
    master.two_step = seed % 2;
    slave_context(TB_PLAIN);
    cfg.ctx[PORT][TB_PLAIN].role = ROLE_DISABLED;
    configure_and_wait_drain();

    slave_exchanges(TB_PLAIN, 4);
    compare_measurements();
    foreach (expected_meas[i]) begin
      real offset_ns = real'(expected_meas[i].offset) / 131072.0;
      real delay_ns = real'(expected_meas[i].delay) / 131072.0;
      real residual = offset_ns - true_offset_ns[i];
      env.checks.check(
          residual < RESIDUAL_LIMIT_NS && residual > -RESIDUAL_LIMIT_NS, $sformatf(
          "exchange %0d: offset %0.3f ns against the true %0.3f ns", i, offset_ns, true_offset_ns[i]
          ));
      env.checks.check(
          delay_ns > 5000.0 - RESIDUAL_LIMIT_NS && delay_ns < 5000.0 + RESIDUAL_LIMIT_NS, $sformatf(
          "exchange %0d: mean path delay %0.3f ns", i, delay_ns));
    end
  endtask

  // software step while the Delay_Resp is in flight
  task automatic case_step();
    int tx_seen;
    int stale = 0;
    longint unsigned request_edge = 0;
    longint unsigned write_edge = 0;
    longint unsigned response_edge = 0;
    fz_epoch_t old_epoch;
    logic [31:0] discards_before;
    base_config();
    cfg.port[PORT].rx_latency = 0;
    cfg.port[PORT].tx_latency = 0;
    master.domain = DOMAIN_PLAIN;
    master.response_cycles = 2_500;
    slave_context(TB_PLAIN);
    cfg.ctx[PORT][TB_PLAIN].role = ROLE_DISABLED;
    cfg.tb[TB_PLAIN].servo_enable = 1;
    cfg.tb[TB_PLAIN].slew_bound = 31'h1000_0000;
    cfg.tb[TB_PLAIN].servo.window = 7'd1;
    cfg.tb[TB_PLAIN].servo.interval_log2 = 5'd12;
    cfg.tb[TB_PLAIN].servo.kp = 16'd2294;
    cfg.tb[TB_PLAIN].servo.ki = 16'd10276;
    cfg.tb[TB_PLAIN].servo.gate = 1000;
    cfg.tb[TB_PLAIN].servo.step_threshold = 5000;
    cfg.tb[TB_PLAIN].servo.slew_threshold = 1000;
    cfg.tb[TB_PLAIN].servo.lock_threshold = 50;
    cfg.tb[TB_PLAIN].servo.holdover_timeout = 65536;
    configure_and_wait_drain();
    writer.servo(TB_PLAIN, cfg.tb[TB_PLAIN]);
    run_until_idle(5_000);
    env.time_checker.domains_follow_free = 0;

    // the slave is 200 us ahead of the master, which software corrects with one step
    master.clock.offset_ns = 0.0;
    master.clock.offset_ns = real'(slave_units(env.edge_count - 1, TB_PLAIN)) / 65536.0 -
        200_000.0 - real'(master.clock.amount_at(real'(env.edge_count - 1) * 3.2)) / 65536.0;
    read_all_counters();
    discards_before = global_value(GCNT_EPOCH_DISCARD);
    begin
      fz_time_bus_t bus_now = env.time_bus.at(env.edge_count - 1);
      old_epoch = bus_now.epoch[TB_PLAIN];
    end

    // Sync first, then the Delay_Req, then the step while its response is in flight
    cfg.ctx[PORT][TB_PLAIN].role = ROLE_SLAVE;
    env.host.write(ctx_reg(PORT, TB_PLAIN, 16'h00), ROLE_SLAVE);
    run_until_idle(2_000);
    master.send_sync(env.rx_gen[PORT], env.edge_count + 500);
    tx_seen = env.pcs_tx_mon[PORT].frames.size();
    while (request_edge == 0 && env.edge_count < watchdog_edges - 20_000) begin
      run_edges(1);
      while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) begin
        fz_xgmii_frame request = env.pcs_tx_mon[PORT].frames[tx_seen];
        tx_seen++;
        if (master.answer(env.rx_gen[PORT], request.data, request.start_cycle))
          request_edge = request.start_cycle;
      end
    end
    env.checks.check(request_edge != 0, "Delay_Req left the slave");
    response_edge = request_edge + master.response_cycles;
    step_shadow(TB_PLAIN, 1, 0, 200_000);
    step_command(TB_PLAIN);
    while (!env.host.idle() && env.edge_count < request_edge + 2_000) run_edges(1);
    write_edge = env.edge_count;

    // a few more exchanges on the new time
    for (int k = 0; k < 4; k++) begin
      longint unsigned stop_edge = env.edge_count + DELAY_REQ_INTERVAL;
      master.send_sync(env.rx_gen[PORT], env.edge_count + 1_000);
      while (env.edge_count < stop_edge) begin
        run_edges(1);
        while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) begin
          fz_xgmii_frame request = env.pcs_tx_mon[PORT].frames[tx_seen];
          tx_seen++;
          void'(master.answer(env.rx_gen[PORT], request.data, request.start_cycle));
        end
      end
    end
    run_edges(DELAY_REQ_INTERVAL);
    env.host.write(ctx_reg(PORT, TB_PLAIN, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);

    env.checks.check(
        phase_change_edges.size() != 0 && phase_change_edges[0] > request_edge && phase_change_edges[0] < response_edge,
        $sformatf(
        "step applied between t3 (edge %0d) and the Delay_Resp (edge %0d)",
        request_edge,
        response_edge
        ));
    // a slew of the servo also pulses the phase change, in the cycle after its command
    begin
      int steps_seen = 0;
      foreach (phase_change_edges[i]) begin
        bit slew_answer = 0;
        foreach (servo_slew_edges[k])
        if (phase_change_edges[i] == servo_slew_edges[k] + 1) slew_answer = 1;
        if (!slew_answer) steps_seen++;
      end
      env.checks.check(steps_seen == 1, $sformatf(
                       "time base stepped %0d times, once expected (%0d phase changes, %0d servo slews)",
                       steps_seen,
                       phase_change_edges.size(),
                       servo_slew_edges.size()
                       ));
    end
    env.checks.check(
        servo_step_edges.size() == 0, $sformatf(
        "servo issued %0d step commands after the software step", servo_step_edges.size()));
    foreach (seen_meas[i]) if (seen_meas[i].epoch == old_epoch) stale++;
    read_all_counters();
    env.checks.check(global_value(GCNT_EPOCH_DISCARD) - discards_before >= stale, $sformatf(
                     "%0d pre-step measurements reached the servo, %0d epoch discards counted",
                     stale,
                     global_value(
                         GCNT_EPOCH_DISCARD
                     ) - discards_before
                     ));
    env.checks.check(seen_meas.size() != 0, $sformatf(
                     "%0d measurements after the step", seen_meas.size()));
    env.checks.note($sformatf(
                    "step written by edge %0d, %0d measurements, %0d with the pre-step epoch",
                    write_edge,
                    seen_meas.size(),
                    stale
                    ));
  endtask

  // frames held in the switch across a block reset
  function automatic void held_frames(int sync_port, int resp_port, int seq_number,
                                      longint unsigned not_before, ref fz_bytes_t held[int]);
    fz_frame sync = ptp_frame(MSG_SYNC, DOMAIN_TC, seq_number, ENC_IPV4);
    fz_frame resp = ptp_frame(MSG_PDELAY_RESP, DOMAIN_PLAIN, seq_number + 1, ENC_L2);
    fz_xgmii_frame sync_word = new();
    fz_xgmii_frame resp_word = new();
    sync.ptp.correction = 64'sd65_536_000;
    sync.ptp.ts_ns = 32'd12_345;
    resp.dst_mac = 48'h0180_C200_000E;
    resp.ptp.clock_id = cfg.global_cfg.clock_id;
    resp.ptp.port_num = 16'(resp_port + 1);
    resp.ptp.correction = -64'sd1_000_000;
    resp.ptp.req_clock_id = PEER_CLOCK;
    resp.ptp.req_port_num = 16'd1;
    sync_word.data = sync.build_with_fcs();
    sync_word.not_before = not_before;
    resp_word.data = resp.build_with_fcs();
    resp_word.not_before = not_before + 50;
    held[sync_port] = sync_word.data;
    held[resp_port] = resp_word.data;
    env.tx_gen[sync_port].push(sync_word);
    env.tx_gen[resp_port].push(resp_word);
  endfunction

  // a frame after reset leaves spoiled exactly when the shim reads it inside the post-reset window
  function automatic int check_held(int port, fz_bytes_t original, int first, bit after_reset,
                                    string phase, ref int drained);
    int found = 0;
    for (int i = first; i < env.pcs_tx_mon[port].frames.size(); i++) begin
      fz_xgmii_frame seen = env.pcs_tx_mon[port].frames[i];
      fz_bytes_t data = original;
      fz_drain_t drain = '0;
      fz_tx_result tx;
      if (seen.data.size() != original.size()) continue;
      found++;
      if (after_reset)
        drain.all = reset_drain_for(seen.start_cycle - LATENCY, tx_model.parser.parse(data, 0, cfg).ptp_off);
      tx = tx_model.predict(port, data, 0, cfg, seen.capture, drain);
      env.checks.check(fcs_ok(seen.data) == !drain.all, $sformatf(
                       "%s: port %0d frame leaves with %s FCS at cycle %0d",
                       phase,
                       port,
                       fcs_ok(
                           seen.data
                       ) ? "a valid" : "a spoiled",
                       env.cycle_of(
                           seen.start_cycle
                       )
                       ));
      env.checks.check(seen.data == tx.out, $sformatf(
                       "%s: port %0d frame equals the model", phase, port));
      // the block's own window outlasts the hold, which is what this case is about
      if (after_reset && RESET_DRAIN_CYCLES == DEFAULT_RESET_DRAIN)
        env.checks.check(drain.all, "left inside the post-reset window");
      if (drain.all) begin
        drained++;
        env.mark_bad_xgmii(seen.tag, "fcs spoiled in the post-reset drain window");
      end
    end
    return found;
  endfunction

  task automatic case_reset_drain();
    fz_bytes_t held[int];
    int first[NUM_PORTS];
    int drained[NUM_PORTS];
    localparam int SYNC_PORT = 2;
    localparam int RESP_PORT = 5;
    base_config();
    cfg.tb[TB_TC].tc_mode = TC_E2E;
    cfg.port[RESP_PORT].peer_enable = 1;
    cfg.port[RESP_PORT].pdelay_interval = 32'hFFFF_FFFF;
    configure_and_wait_drain();

    // the same frames outside any window leave with a valid FCS
    foreach (first[p]) first[p] = env.pcs_tx_mon[p].frames.size();
    held_frames(SYNC_PORT, RESP_PORT, 100, env.edge_count + 100, held);
    run_until_idle(20_000);
    run_edges(500);
    env.checks.check(check_held(SYNC_PORT, held[SYNC_PORT], first[SYNC_PORT], 0, "before reset", drained[SYNC_PORT]
                     ) == 1, "transparent Sync left once before reset");
    env.checks.check(check_held(RESP_PORT, held[RESP_PORT], first[RESP_PORT], 0, "before reset", drained[RESP_PORT]
                     ) == 1, "one-step Pdelay_Resp left once before reset");

    // held in the switch while the block is reset, then released inside the post-reset window
    foreach (first[p]) first[p] = env.pcs_tx_mon[p].frames.size();
    held_frames(SYNC_PORT, RESP_PORT, 200, env.edge_count + 150_000, held);
    run_edges(100);
    env.assert_reset(16);
    run_edges(40);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(200_000);
    run_edges(2_000);
    // the counters restart at reset, so only the frames after it count
    drained = '{default: 0};
    env.checks.check(check_held(SYNC_PORT, held[SYNC_PORT], first[SYNC_PORT], 1, "after reset", drained[SYNC_PORT]
                     ) == 1, "transparent Sync left once after reset");
    env.checks.check(check_held(RESP_PORT, held[RESP_PORT], first[RESP_PORT], 1, "after reset", drained[RESP_PORT]
                     ) == 1, "one-step Pdelay_Resp left once after reset");
    read_all_counters();
    env.checks.check(
        counter_value(SYNC_PORT, CNT_TX_DRAINED) == drained[SYNC_PORT], $sformatf(
        "port %0d TX_DRAINED reads %0d, model %0d", SYNC_PORT, counter_value(SYNC_PORT, CNT_TX_DRAINED),
        drained[SYNC_PORT]));
    env.checks.check(
        counter_value(RESP_PORT, CNT_TX_DRAINED) == drained[RESP_PORT], $sformatf(
        "port %0d TX_DRAINED reads %0d, model %0d", RESP_PORT, counter_value(RESP_PORT, CNT_TX_DRAINED),
        drained[RESP_PORT]));
  endtask

  task automatic run_test();
    start($sformatf("tb_review_%0d", CASE));
    case (CASE)
      1: case_reserved();
      2: case_restore();
      3: case_transit();
      4: case_step();
      5: case_asymmetry();
      6: case_reset_drain();
      default: $fatal(1, "tb_review: no case %0d", CASE);
    endcase
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
