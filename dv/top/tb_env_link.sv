module tb_env_link;

  `include "fz_tb_harness.svh"
  `include "tb_servo_bench.svh"
  `include "tb_corner_slave.svh"
  `include "fz_tb_state.svh"

  localparam int MEASUREMENTS = 30;
  localparam int TB_TC = 1;
  localparam logic [7:0] DOMAIN_TC = 8'd31;
  localparam int TC_PORT = 2;
  localparam int TC_FRAMES = 48;
  localparam int CORRUPT_EVERY = 5;
  localparam int DUPLICATE_EVERY = 7;
  localparam int DUPLICATE_GAP = 600;
  localparam real AHEAD_NS = 300.0;
  localparam real DRIFT_PPM_PER_MS = 20.0;
  localparam int ALONE_FRAMES = 8;
  localparam int FLIP_TRIES = 64;

  fz_rx_model rx_model;
  fz_tx_model tx_model;
  int link_frames;
  int corrupted;
  int duplicated;

  // the link's faults on frames queued for a port: every CORRUPT_EVERY-th frame gets one bit
  // flipped, every DUPLICATE_EVERY-th other one arrives twice, the copy DUPLICATE_GAP cycles later
  function automatic void apply_link(int port, int first);
    for (int i = first; i < env.rx_gen[port].queue.size(); i++) begin
      fz_xgmii_frame frame = env.rx_gen[port].queue[i];
      link_frames++;
      if (link_frames % CORRUPT_EVERY == 0) begin
        int position = $urandom_range(frame.data.size() * 8 - 1);
        frame.data[position/8] ^= 8'(1 << (position % 8));
        corrupted++;
      end else if (link_frames % DUPLICATE_EVERY == 0) begin
        fz_xgmii_frame copy = new();
        copy.data = frame.data;
        frame.gap_request = DUPLICATE_GAP;
        env.rx_gen[port].queue.insert(i + 1, copy);
        duplicated++;
        i++;
      end
    end
  endfunction

  // e2e exchanges as the servo tests run them, through the faulty link
  task automatic run_link_exchanges(int measurements, longint unsigned edge_limit);
    while (meas_seen.size() < measurements && env.edge_count < edge_limit) begin
      run_edges(1);
      while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) begin
        fz_xgmii_frame request = env.pcs_tx_mon[PORT].frames[tx_seen];
        int first = env.rx_gen[PORT].queue.size();
        tx_seen++;
        if (master.answer(env.rx_gen[PORT], request.data, request.start_cycle)) begin
          apply_link(PORT, first);
          requests_answered++;
          if (next_sync_edge == 0) next_sync_edge = request.start_cycle + SYNC_AFTER_REQUEST;
        end
      end
      if (next_sync_edge != 0 && env.edge_count + 100 >= next_sync_edge) begin
        int first = env.rx_gen[PORT].queue.size();
        master.send_sync(env.rx_gen[PORT], next_sync_edge);
        apply_link(PORT, first);
        syncs_sent++;
        next_sync_edge += INTERVAL;
      end
    end
    env.checks.check(meas_seen.size() >= measurements, $sformatf(
                     "%0d measurements of %0d taken by edge %0d", meas_seen.size(), measurements, edge_limit));
  endtask

  // transparent Sync and Delay_Req from a port through the same faults
  task automatic run_transparent();
    int mac_first = env.mac_rx_mon[TC_PORT].frames.size();
    int rx_first = env.rx_in_mon[TC_PORT].frames.size();
    int tx_first[NUM_PORTS];
    int good = 0;
    int copies = 0;
    int unmatched = 0;
    foreach (tx_first[q]) tx_first[q] = env.pcs_tx_mon[q].frames.size();
    env.host.write(tb_reg(TB_TC, 16'h00), {23'd0, 1'b1, DOMAIN_TC});
    env.host.write(tb_reg(TB_TC, 16'h04), 32'(TC_E2E));
    cfg.tb[TB_TC].map_valid = 1;
    cfg.tb[TB_TC].domain = DOMAIN_TC;
    cfg.tb[TB_TC].tc_mode = TC_E2E;
    run_until_idle(2_000);
    env.switch_model.flood_domain[DOMAIN_TC] = 1;
    for (int k = 0; k < TC_FRAMES; k++) begin
      fz_frame frame = new();
      fz_xgmii_frame word_frame = new();
      int first = env.rx_gen[TC_PORT].queue.size();
      frame.enc = fz_enc_e'(k % 3);
      frame.vlans = k % 2;
      frame.dst_mac = 48'h011B_1900_0000;
      frame.src_mac = 48'h0200_0000_0E00 | k;
      frame.ipv6_trailer = frame.enc == ENC_IPV6;
      frame.ptp = new(k % 2 ? MSG_DELAY_REQ : MSG_SYNC);
      frame.ptp.domain = DOMAIN_TC;
      frame.ptp.clock_id = 64'h0050_C2FF_FE00_0077;
      frame.ptp.port_num = 16'd2;
      frame.ptp.sequence_id = 16'(k);
      frame.ptp.transport_specific = (frame.enc == ENC_IPV4) ? 4'd1 : 4'd0;
      frame.ptp.correction = 64'($urandom);
      word_frame.data = frame.build_with_fcs();
      word_frame.gap_request = 200;
      env.rx_gen[TC_PORT].push(word_frame);
      apply_link(TC_PORT, first);
    end
    run_until_idle(200_000);
    run_edges(3_000);

    // the receive edit is made on every frame, the bad ones keep a bad FCS and stop at the switch
    for (int i = rx_first; i < env.rx_in_mon[TC_PORT].frames.size(); i++) begin
      fz_xgmii_frame arrived = env.rx_in_mon[TC_PORT].frames[i];
      fz_bytes_t data = arrived.data;
      fz_rx_result rx = rx_model.predict(TC_PORT, data, 0, cfg, arrived.capture, 0);
      int index = mac_first + i - rx_first;
      if (index >= env.mac_rx_mon[TC_PORT].frames.size()) break;
      env.checks.check(env.mac_rx_mon[TC_PORT].frames[index].data == rx.out, $sformatf(
                       "transparent frame %0d towards the switch equals the model", i - rx_first));
      if (fcs_ok(data)) good++;
    end

    // every copy comes from one good frame with the model's egress edit
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == TC_PORT) continue;
      for (int i = tx_first[q]; i < env.pcs_tx_mon[q].frames.size(); i++) begin
        fz_xgmii_frame seen = env.pcs_tx_mon[q].frames[i];
        fz_bytes_t body = seen.data;
        fz_parsed parsed;
        bit found = 0;
        repeat (4) void'(body.pop_back());
        parsed = parse_frame(body);
        if (!parsed.is_ptp || parsed.ptp.domain != DOMAIN_TC) continue;
        copies++;
        for (int j = mac_first; j < env.mac_rx_mon[TC_PORT].frames.size() && !found; j++) begin
          fz_bytes_t   source = env.mac_rx_mon[TC_PORT].frames[j].data;
          fz_drain_t   drain = '0;
          fz_tx_result tx;
          if (!fcs_ok(source)) continue;
          tx = tx_model.predict(q, source, 0, cfg, seen.capture, drain);
          found = tx.out == seen.data;
        end
        if (!found) unmatched++;
      end
    end
    env.checks.check(copies == good * (NUM_PORTS - 1) && good != 0, $sformatf(
                     "%0d transparent copies left, %0d good frames entered", copies, good));
    env.checks.check(unmatched == 0, $sformatf("%0d transparent copies equal to no good frame's model edit", unmatched
                     ));
  endtask

  // frames of the kinds the links carry, each with one bit flipped as apply_link flips it, sent alone.
  // A flip that leaves no PTP frame behind is drawn again, because such a frame reaches no PTP counter.
  task automatic run_damaged_alone();
    for (int k = 0; k < ALONE_FRAMES; k++) begin
      fz_frame frame = new();
      fz_xgmii_frame word_frame = new();
      fz_bytes_t clean;
      fz_bytes_t damaged;
      fz_rx_result result;
      int port = k < ALONE_FRAMES - 2 ? TC_PORT : PORT;
      int tries = 0;
      frame.enc = fz_enc_e'(k % 3);
      frame.vlans = k % 2;
      frame.dst_mac = 48'h011B_1900_0000;
      frame.src_mac = 48'h0200_0000_0F00 | k;
      frame.ipv6_trailer = frame.enc == ENC_IPV6;
      frame.ptp = new(k % 2 ? MSG_DELAY_REQ : MSG_SYNC);
      frame.ptp.domain = port == PORT ? DOMAIN : DOMAIN_TC;
      frame.ptp.clock_id = 64'h0050_C2FF_FE00_0078;
      frame.ptp.port_num = 16'd3;
      frame.ptp.sequence_id = 16'(1000 + k);
      frame.ptp.transport_specific = (frame.enc == ENC_IPV4) ? 4'd1 : 4'd0;
      clean = frame.build_with_fcs();
      do begin
        int position = $urandom_range(clean.size() * 8 - 1);
        damaged = clean;
        damaged[position/8] ^= 8'(1 << (position % 8));
        result = rx_model.parse(damaged, 0, cfg);
        tries++;
      end while (!result.is_ptp && tries < FLIP_TRIES);
      env.checks.check(result.is_ptp, $sformatf("damaged frame %0d: a flip that keeps a PTP frame in %0d draws", k,
                                                tries));
      if (!result.is_ptp) continue;
      word_frame.data = damaged;
      word_frame.gap_request = 0;
      check_malformed(port, word_frame);
    end
    env.checks.check(malformed_checked == ALONE_FRAMES, $sformatf(
                     "%0d of %0d damaged frames sent alone", malformed_checked, ALONE_FRAMES));
  endtask

  task automatic run_test();
    fz_meas_t expected[$];
    longint unsigned no_marks[$];
    longint unsigned first;
    int expected_counts[NUM_PORTS][PORT_COUNTERS];
    harness_setup("tb_env_link");
    watchdog_edges = RESET_DRAIN_CYCLES + 64'(MEASUREMENTS + 40) * INTERVAL;
    rx_model = new();
    tx_model = new();
    setup_master();
    setup_servo_config();
    cfg.tb[TB].servo.window   = 7'd4;
    cfg.port[PORT].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
    cfg.port[PORT].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].enable = 1;
    master.clock.drift_ppm_per_ms = DRIFT_PPM_PER_MS;
    master.extra_sync = 0;
    master.extra_follow_up = 0;
    master.extra_delay_resp = 0;
    link_ms.delay_ns = 700.0;
    link_ms.mean_variation_ns = 0.0;
    link_ms.outlier_prob = 0.0;
    link_sm.delay_ns = 700.0;
    link_sm.mean_variation_ns = 0.0;
    link_sm.outlier_prob = 0.0;

    servo_log_path = {outdir, "/tb_env_link_servo.log"};
    servo_log = $fopen(servo_log_path, "w");
    if (servo_log == 0) $fatal(1, "tb_env_link: cannot open %s", servo_log_path);
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    write_servo_config();
    run_until_idle(40_000);
    wait_reset_drain();
    env.time_checker.domains_follow_free = 0;
    master.clock.offset_ns = 0.0;
    master.clock.offset_ns = slave_ns(env.edge_count - 2) - AHEAD_NS - master_ns(env.edge_count - 2);
    first = env.edge_count;
    cfg.ctx[PORT][TB].role = ROLE_SLAVE;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_SLAVE);

    // a drifting two-step master for half the run, then one-step
    master.two_step = 1;
    run_link_exchanges(MEASUREMENTS / 2, watchdog_edges - 4 * INTERVAL);
    master.two_step = 0;
    run_link_exchanges(MEASUREMENTS, watchdog_edges - 4 * INTERVAL);
    cfg.ctx[PORT][TB].role = ROLE_DISABLED;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(INTERVAL);
    begin
      fz_slave_model slave = corner_predict(
          PORT, TB, cfg, {master.clock_id, master.port_num}, first, env.edge_count, no_marks
      );
      expected = slave.measurements;
    end
    env.checks.check(meas_seen.size() == expected.size(), $sformatf(
                     "%0d measurements taken, model %0d", meas_seen.size(), expected.size()));
    foreach (expected[i]) begin
      if (i >= meas_seen.size()) break;
      env.checks.check(meas_seen[i] == expected[i], $sformatf(
                       "measurement %0d: seen %p model %p", i, meas_seen[i], expected[i]));
    end

    run_transparent();
    run_damaged_alone();

    // receive drop counters of every port against the model of every frame that entered
    foreach (expected_counts[p, k]) expected_counts[p][k] = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.rx_in_mon[p].frames[i]) begin
        fz_bytes_t   data = env.rx_in_mon[p].frames[i].data;
        fz_rx_result result = rx_model.parse(data, env.rx_in_mon[p].frames[i].error_char, cfg);
        if (result.is_ptp) expected_counts[p][result.drop]++;
      end
    writer.read_counters(NUM_PORTS);
    run_until_idle(50_000);
    foreach (env.host.done[i]) begin
      int tag = env.host.done[i].op.tag;
      if (tag >= 1000 && tag < 2000 && (tag - 1000) % 100 <= CNT_TS_OVERFLOW) begin
        int p = (tag - 1000) / 100;
        int k = (tag - 1000) % 100;
        int model = k < CNT_TS_DUPLICATE ? expected_counts[p][k] : 0;
        env.checks.check(env.host.done[i].rdata == model, $sformatf(
                         "port %0d counter %0d reads %0d, model %0d", p, k, env.host.done[i].rdata, model));
      end
    end
    env.checks.note(
        $sformatf(
        "%0d frames through the faulty links, %0d with a bit error, %0d duplicated", link_frames, corrupted, duplicated
        ));
    env.checks.check(corrupted != 0 && duplicated != 0, "bit errors and duplicates were applied");
    servo_compare();

    // frames with a bit error leave the receive side with their bad FCS, as the link gave it
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.mac_rx_mon[p].frames[i])
        if (!fcs_ok(env.mac_rx_mon[p].frames[i].data))
          env.mark_bad_xgmii(env.mac_rx_mon[p].frames[i].tag, "bit error on the link, bad FCS kept");
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
