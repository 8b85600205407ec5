`ifndef NEGATIVE_TOP
`define NEGATIVE_TOP tb_corner_negative
`endif

module `NEGATIVE_TOP;

  `include "fz_tb_harness.svh"
  `include "tb_servo_bench.svh"
  `include "tb_corner_slave.svh"
  `include "tb_irq.svh"
`ifdef NEGATIVE_TLV
  `include "tb_swq_host.svh"
`endif

  localparam int PER_MASTER = 12;
  localparam real LATENCY_NS = 3000.0;
  localparam real ASYMMETRY_NS = 1000.0;
  localparam real SYNC_CORRECTION_NS = -200.0;
  localparam real RESPONSE_CORRECTION_NS = -100.0;
  localparam real LINK_NS = 500.0;
  // slave ahead by this much, so the estimate (ahead less 950 ns) starts inside the lock threshold
  localparam real AHEAD_NS = 965.0;

  function automatic logic [31:0] scaled(real ns);
    return 32'(longint'(ns * 65536.0));
  endfunction

  task automatic run_test();
    fz_meas_t expected[$];
    longint unsigned no_marks[$];
    longint unsigned first;
    int negative = 0;
    int rate_commands = 0;
    int other_commands = 0;
    int slew_commands = 0;
`ifdef NEGATIVE_TLV
    harness_setup("tb_corner_negative_tlv");
`else
    harness_setup(TB == 0 ? "tb_corner_negative" : $sformatf("tb_corner_negative_tb%0d", TB));
`endif
    watchdog_edges = RESET_DRAIN_CYCLES + 64'(2 * PER_MASTER + 60) * INTERVAL;
    setup_master();
    setup_servo_config();

    // timestamps taken 3 us early on both sides, negative corrections and an asymmetry
    cfg.port[PORT].rx_latency = scaled(LATENCY_NS);
    cfg.port[PORT].tx_latency = scaled(LATENCY_NS);
    cfg.port[PORT].asymmetry = scaled(ASYMMETRY_NS);
    cfg.tb[TB].servo.window = 7'd4;
    master.extra_sync = 64'(longint'(SYNC_CORRECTION_NS * 65536.0));
    master.extra_follow_up = 0;
    master.extra_delay_resp = 64'(longint'(RESPONSE_CORRECTION_NS * 65536.0));
`ifdef NEGATIVE_TLV
    // every message of the master carries a TLV, so each is also copied to software
    master.tlv_bytes = 10;
    cfg.port[PORT].rate_period = 0;
`endif
    link_ms.delay_ns = LINK_NS;
    link_ms.mean_variation_ns = 0.0;
    link_ms.outlier_prob = 0.0;
    link_sm.delay_ns = LINK_NS;
    link_sm.mean_variation_ns = 0.0;
    link_sm.outlier_prob = 0.0;

    servo_log_path = {outdir, "/tb_corner_negative_servo.log"};
    servo_log = $fopen(servo_log_path, "w");
    if (servo_log == 0) $fatal(1, "tb_corner_negative: cannot open %s", servo_log_path);
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    write_servo_config();
    run_until_idle(40_000);
    wait_reset_drain();
    env.time_checker.domains_follow_free = 0;
    master.clock.offset_ns = 0.0;
    master.clock.offset_ns = slave_ns(env.edge_count - 2) - AHEAD_NS -
        master_ns(env.edge_count - 2);
    first = env.edge_count;
    cfg.ctx[PORT][TB].role = ROLE_SLAVE;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_SLAVE);

    // two-step master first, then one-step
    master.two_step = 1;
    run_exchanges(PER_MASTER, watchdog_edges - 2 * INTERVAL);
    master.two_step = 0;
    run_exchanges(2 * PER_MASTER, watchdog_edges - 2 * INTERVAL);
    cfg.ctx[PORT][TB].role = ROLE_DISABLED;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(INTERVAL);

`ifdef NEGATIVE_TLV
    // each message of the master reached the slave context, as the measurements below show, and
    // software holds an untouched copy with the copy bit and, for a Sync, the slave's entry
    begin
      fz_rx_model rx_model = new();
      fz_cfg_t settings = cfg;
      bit taken[int];
      int copies = 0;
      // the context was a slave while the frames passed
      settings.ctx[PORT][TB].role = ROLE_SLAVE;
      service_queue();
      foreach (env.rx_in_mon[PORT].frames[i]) begin
        fz_xgmii_frame arrived = env.rx_in_mon[PORT].frames[i];
        fz_bytes_t data = arrived.data;
        fz_rx_result rx = rx_model.predict(PORT, data, 0, settings, arrived.capture, 0);
        fz_bytes_t body = data;
        logic [31:0] meta[6];
        int found = -1;
        if (arrived.start_cycle < first || !rx.is_ptp) continue;
        repeat (4) void'(body.pop_back());
        foreach (records[r])
        if (!taken.exists(r) && records[r].data == body) begin
          taken[r] = 1;
          found = r;
          break;
        end
        env.checks.check(found >= 0, $sformatf(
                         "message type %0h seq %0d of the master reached software as a copy",
                         rx.ptp.msg_type,
                         rx.ptp.sequence_id
                         ));
        if (found < 0) continue;
        swq_meta(body, PORT, 1, TB, rx.ptp.msg_type, rx.insert, rx.entry, meta);
        meta[0][19] = 1'b1;
        foreach (meta[w])
        env.checks.check(records[found].meta[w] == meta[w], $sformatf(
                         "type %0h seq %0d copy: record word %0d reads %08h, model %08h",
                         rx.ptp.msg_type,
                         rx.ptp.sequence_id,
                         w,
                         records[found].meta[w],
                         meta[w]
                         ));
        copies++;
      end
      env.checks.check(copies > 2 * PER_MASTER && copies == records.size(), $sformatf(
                       "%0d copies checked, %0d records read", copies, records.size()));
      env.checks.note($sformatf("%0d copies with TLVs read from the software queue", copies));
    end
`endif

    begin
      fz_slave_model slave = corner_predict(
          PORT, TB, cfg, {master.clock_id, master.port_num}, first, env.edge_count, no_marks
      );
      expected = slave.measurements;
    end
    env.checks.check(meas_seen.size() == expected.size() && expected.size() >= 2 * PER_MASTER,
                     $sformatf(
                     "%0d measurements taken, model %0d", meas_seen.size(), expected.size()));
    foreach (expected[i]) begin
      if (i >= meas_seen.size()) break;
      env.checks.check(meas_seen[i] == expected[i], $sformatf(
                       "measurement %0d: seen %p model %p", i, meas_seen[i], expected[i]));
      if (expected[i].delay < 0) negative++;
    end
    env.checks.check(negative == expected.size(), $sformatf(
                     "%0d of %0d measurements with a negative path delay", negative, expected.size()
                     ));

    // the gate passes them: the first decision of the fresh time base slews, every later one runs the filter
    foreach (commands_seen[i]) begin
      if (commands_seen[i].rate && !commands_seen[i].step && !commands_seen[i].slew)
        rate_commands++;
      else if (i == 0 && commands_seen[i].slew && !commands_seen[i].step) slew_commands++;
      else other_commands++;
    end
    env.checks.check(rate_commands > 0 && slew_commands == 1 && other_commands == 0, $sformatf(
                     "first command a slew (%0d), then %0d rate commands and %0d others for %0d measurements",
                     slew_commands,
                     rate_commands,
                     other_commands,
                     meas_seen.size()
                     ));
    servo_compare();

    // the loop locked on the negative delays; without measurements it enters holdover and loses the lock.
    // The holdover command is left to the servo tests, so the log ends before it.
    run_edges(cfg.tb[TB].servo.holdover_timeout + 2 * INTERVAL);
    begin
      int first = env.host.done.size();
      logic [31:0] status;
      env.host.read(REG_TB_STATUS, 0);
      run_until_idle(5_000);
      status = env.host.done[first].rdata;
      env.checks.check(status[TB] === 1'b0 && status[4+TB] === 1'b1, $sformatf(
                       "TB_STATUS shows holdover and no lock (0x%08h)", status));
    end
    irq_cycle(12 + TB, 0, "LOCKED");
    irq_cycle(16 + TB, 0, "LOCK_LOST");
    irq_cycle(20 + TB, 0, "HOLDOVER");
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
