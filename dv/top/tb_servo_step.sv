module tb_servo_step;

  `include "fz_tb_harness.svh"
  `include "tb_servo_bench.svh"

  localparam int BEFORE = 64;
  localparam int AFTER = 128;
  localparam int RECOVERED = 64;
  localparam int STEP_NS = 300_000;
  localparam real STRADDLE_DELAY_NS = 100_000.0;
  localparam int AFTER_REQUEST = 1000;

  // software step of the time base through the shadow registers and the command register
  function automatic void software_step(bit neg, int ns);
    env.host.write(tb_reg(TB, 16'h50), {neg, 31'd0});
    env.host.write(tb_reg(TB, 16'h54), 32'd0);
    env.host.write(tb_reg(TB, 16'h58), 32'(ns));
    env.host.write(tb_reg(TB, 16'h5C), 32'd0);
    env.host.write(REG_TB_COMMAND, 32'(1 << (4 + TB)));
  endfunction

  task automatic run_test();
    longint unsigned step_edge;
    longint unsigned step_cycle;
    int first_after;
    int straddling = 0;
    int stale = 0;
    int passing;
    real worst;
    real p99;
    logic [31:0] epoch_discards = '1;
    servo_start("tb_servo_step");
    watchdog_edges = RESET_DRAIN_CYCLES + 64'(BEFORE + AFTER + 40) * INTERVAL;

    // converge, then step between a Delay_Req and the Sync that follows it, the two that form the
    // next exchange because the first Delay_Req leaves before the first Sync
    run_exchanges(BEFORE, watchdog_edges - 1_000);
    step_edge = next_sync_edge - SYNC_AFTER_REQUEST + AFTER_REQUEST;
    run_exchanges(BEFORE + AFTER, watchdog_edges - 1_000, step_edge);
    env.checks.check(
        env.edge_count >= step_edge && env.edge_count < next_sync_edge - 200, $sformatf(
        "software step at edge %0d, between a Delay_Req and the Sync at %0d", env.edge_count, next_sync_edge));
    step_cycle  = probe_cycle;
    first_after = meas_seen.size();
    software_step(0, STEP_NS);
    run_exchanges(BEFORE + AFTER, watchdog_edges - 1_000);
    run_edges(1_000);
    run_until_idle(20_000);
    check_sync_edges();

    // the step reached the time base once, from the command register
    begin
      int software_phase = 0;
      foreach (phase_edges[i]) if (phase_edges[i] > step_cycle && phase_edges[i] < step_cycle + 200) software_phase++;
      env.checks.check(software_phase == 1, $sformatf(
                       "%0d phase changes follow the command write, 1 expected", software_phase));
    end
    // a pair across the step shows a path delay near half the step, far above 5 us plus two outliers
    foreach (meas_seen[i]) begin
      real delay_ns = real'(meas_seen[i].delay) / 131072.0;
      if (i < first_after) continue;
      if (delay_ns > STRADDLE_DELAY_NS || delay_ns < -STRADDLE_DELAY_NS) straddling++;
      if (meas_seen[i].epoch != meas_bus_epoch[i]) stale++;
    end
    env.checks.check(straddling == 0, $sformatf("%0d measurements after the step pair timestamps across it", straddling
                     ));
    env.checks.note($sformatf("%0d measurements after the step carried an old epoch and were left to the servo", stale
                    ));

    // one servo step for the initial offset, one for the software step, none after
    env.checks.check(count_steps(0, step_cycle) == 1, $sformatf(
                     "%0d servo steps before the software step, 1 expected", count_steps(0, step_cycle)));
    env.checks.check(count_steps(step_cycle, probe_cycle + 1) == 1, $sformatf(
                     "%0d servo steps after the software step, 1 expected", count_steps(step_cycle, probe_cycle + 1)));

    // the straddling exchange is discarded by the exchange unit and counted
    env.host.read(global_counter(GCNT_EPOCH_DISCARD), 7);
    run_until_idle(5_000);
    foreach (env.host.done[i])
      if (!env.host.done[i].op.write && env.host.done[i].op.tag == 7) epoch_discards = env.host.done[i].rdata;
    env.checks.check(epoch_discards == 1, $sformatf("EPOCH_DISCARD reads %0d, 1 expected", epoch_discards));

    passing = count_within(errors.size() - RECOVERED, RECOVERED, worst, p99);
    env.checks.note($sformatf(
                    "last %0d exchanges after the step: %0d within +-%0.0f ns, worst %0.2f ns",
                    RECOVERED,
                    passing,
                    ERROR_LIMIT_NS,
                    worst
                    ));
    env.checks.check(passing * 100 >= RECOVERED * 99, "time error recovered after the software step");
    servo_compare();
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
