module tb_servo_target;

  `include "fz_tb_harness.svh"
  `include "tb_servo_bench.svh"

  localparam int SETTLE = 512;
  localparam int SCORED = 1000;

  task automatic run_test();
    int  passing;
    real worst;
    real p99;
    int  exchanges = SETTLE + SCORED;
    // +exchanges=N stops after the first N exchanges, and a run that stops before the last one does
    // not judge the servo target
    void'($value$plusargs("exchanges=%d", exchanges));
    servo_start("tb_servo_target");
    watchdog_edges = RESET_DRAIN_CYCLES + 64'(exchanges + 40) * INTERVAL;
    run_exchanges(exchanges, watchdog_edges - 1_000);
    run_edges(1_000);
    run_until_idle(20_000);
    check_sync_edges();

    passing = count_within(SETTLE, SCORED, worst, p99);
    env.checks.note($sformatf(
                    "%s master, %s ppm, %0d Syncs, %0d Delay_Req answered, %0d measurements, %0d steps",
                    master.two_step ? "two-step" : "one-step",
                    "+40",
                    syncs_sent,
                    requests_answered,
                    meas_seen.size(),
                    count_steps(
                        0, probe_cycle + 1
                    )
                    ));
    env.checks.check(errors.size() >= exchanges, $sformatf(
                     "%0d time error samples of %0d", errors.size(), exchanges));
    if (exchanges >= SETTLE + SCORED) begin
      env.checks.note($sformatf(
                      "time error after %0d exchanges: %0d of %0d within +-%0.0f ns (%0.1f %%), 99th percentile %0.2f ns, worst %0.2f ns",
                      SETTLE,
                      passing,
                      SCORED,
                      ERROR_LIMIT_NS,
                      100.0 * passing / SCORED,
                      p99,
                      worst
                      ));
      env.checks.check(passing * 100 >= SCORED * 99, $sformatf(
                       "servo target: %0d of %0d exchanges within +-16 ns, at least 99 %% required", passing, SCORED));
    end else env.checks.note($sformatf("servo target not judged, the run stopped after %0d exchanges", exchanges));
    servo_compare();
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
