module tb_pps;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam longint unsigned NS_PER_SEC = 1_000_000_000;
  // the time bus history holds 8,192 cycles
  localparam int RUN_CYCLES = 7_000;

  fz_cfg_t cfg;
  fz_config_writer writer;

  // per time base: compensation as written, width as written, and whether the output is enabled
  logic [29:0] compensation[NUM_DOMAINS];
  logic [31:0] width[NUM_DOMAINS];
  bit enabled[NUM_DOMAINS];
  longint unsigned before_boundary[NUM_DOMAINS];

  function automatic longint unsigned threshold(int tb);
    longint unsigned c = compensation[tb] >= NS_PER_SEC ? NS_PER_SEC - 1 : compensation[tb];
    return c == 0 ? 0 : NS_PER_SEC - c;
  endfunction

  // the Pulse per second chapter's crossing rule on two consecutive bus values
  function automatic bit crossing(fz_time_t now, fz_time_t earlier, longint unsigned h);
    if (now.sec == earlier.sec) return earlier.ns < h && h <= now.ns;
    return earlier.ns < h || now.ns >= h;
  endfunction

  task automatic run_test();
    longint unsigned first_edge;
    longint unsigned last_edge;
    int crossings[NUM_DOMAINS];
    int high_cycles = 0;
    int mismatches = 0;
    harness_setup("tb_pps");
    env.trace_words = 1;
    writer = new(env.host);
    cfg = reset_config();
    run_edges(12);
    writer.all(cfg, NUM_PORTS);

    // four time bases set a few microseconds before a second boundary, each with its own pulse
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      compensation[t] = t == 0 ? 30'd0 : (t == 2 ? 30'd1_000_000_005 : 30'($urandom_range(1, 2_000)));
      width[t] = t == 0 ? 32'd0 : 32'($urandom_range(1, 300));
      enabled[t] = t != 3;
      before_boundary[t] = 3_000 + 1_500 * t + $urandom_range(0, 999);
      env.host.write(tb_reg(t, 16'h2C), {2'd0, compensation[t]});
      env.host.write(tb_reg(t, 16'h30), width[t]);
      env.host.write(tb_reg(t, 16'h28), {31'd0, enabled[t]});
      env.host.write(tb_reg(t, 16'h40), 32'd0);
      env.host.write(tb_reg(t, 16'h44), 32'(100 + t));
      env.host.write(tb_reg(t, 16'h48), 32'(NS_PER_SEC - before_boundary[t]));
      env.host.write(tb_reg(t, 16'h4C), $urandom);
    end
    run_until_idle(20_000);
    first_edge = env.edge_count + 2;
    env.time_checker.domains_follow_free = 0;
    env.host.write(REG_TB_COMMAND, 32'h0000_000F);
    run_until_idle(2_000);
    run_edges(RUN_CYCLES);
    last_edge = env.edge_count - 2;

    // expected output from the bus history: high from the cycle after a crossing for the width
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      longint unsigned high_until = 0;
      longint unsigned w = width[t] == 0 ? 1 : width[t];
      for (longint unsigned e = first_edge; e <= last_edge; e++) begin
        bit expected;
        fz_time_bus_t now;
        fz_time_bus_t earlier;
        if (!env.time_bus.has(e) || !env.time_bus.has(e - 1) || !env.pps_words.exists(e)) begin
          mismatches++;
          continue;
        end
        expected = enabled[t] && e <= high_until;
        if (env.pps_words[e][t] !== expected) begin
          if (mismatches < 5)
            $error(
                "tb_pps: o_pps[%0d] at cycle %0d is %b, expected %b", t, env.cycle_of(e), env.pps_words[e][t], expected
            );
          mismatches++;
        end
        if (expected) high_cycles++;
        now = env.time_bus.at(e);
        earlier = env.time_bus.at(e - 1);
        if (crossing(now.dom[t], earlier.dom[t], threshold(t))) begin
          high_until = e + w;
          crossings[t]++;
        end
      end
    end
    env.checks.check(mismatches == 0, $sformatf(
                     "o_pps follows the crossings of every time base over %0d cycles (%0d differ)",
                     last_edge - first_edge + 1,
                     mismatches
                     ));
    for (int t = 0; t < NUM_DOMAINS; t++)
      env.checks.check(crossings[t] >= 2, $sformatf(
                       "time base %0d crossed its threshold %0d times (set-time and second boundary)", t, crossings[t]
                       ));
    env.checks.check(high_cycles > 0, $sformatf("%0d cycles of pulse expected and seen", high_cycles));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
