module tb_pps_in;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam longint unsigned NS_PER_SEC = 1_000_000_000;
  localparam int EDGES = 6;
  localparam int EDGE_GAP = 2_000;
  localparam int FILTER = 3;
  localparam s128_t SYNC_DELAY = INPUT_SYNC_DELAY;

  fz_cfg_t cfg;
  fz_config_writer writer;
  logic [31:0] board_delay;
  fz_meas_t seen_meas[$];

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running && dut.u_servo.i_pps_meas_valid && dut.u_servo.o_pps_meas_ready)
      seen_meas.push_back(dut.u_servo.i_pps_meas);
  end
`endif

  // the Pulse per second chapter's measurement of an edge whose synchronized level first shows in
  // the bus cycle of this edge
  function automatic fz_meas_t expected_meas(longint unsigned edge_number, int tb);
    fz_time_bus_t bus = env.time_bus.at(edge_number);
    fz_ts_t stamp = ts_from_units(time_units(bus.dom[tb]) - SYNC_DELAY - s128_t'(board_delay));
    s128_t theta;
    fz_meas_t meas = '0;
    if (stamp.ns < 30'd500_000_000) theta = s128_t'(stamp.ns) * 65536 + s128_t'(stamp.frac);
    else theta = (s128_t'(stamp.ns) - s128_t'(NS_PER_SEC)) * 65536 + s128_t'(stamp.frac);
    meas.tb = fz_tb_t'(tb);
    meas.kind = MEAS_PPS;
    meas.epoch = bus.epoch[tb];
    meas.master_to_slave = 64'(2 * theta);
    meas.slave_to_master = 64'(-2 * theta);
    meas.offset = 64'(2 * theta);
    return meas;
  endfunction

  task automatic run_test();
    int matched = 0;
    int before_second = 0;
    int after_second = 0;
    int offsets[int];
    harness_setup("tb_pps_in");
    writer = new(env.host);
    cfg = reset_config();
    run_edges(12);
    writer.all(cfg, NUM_PORTS);

    // every time base takes its time from the 1PPS input, two just before a second and two just after
    board_delay = $urandom_range(0, 1 << 20);
    env.host.write(16'h0034, {16'd0, 8'(FILTER), 7'd0, 1'b1});
    env.host.write(16'h0038, 32'd0);
    env.host.write(16'h003C, board_delay);
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].source_pps = 1;
      writer.servo(t, cfg.tb[t]);
      env.host.write(tb_reg(t, 16'h40), 32'd0);
      env.host.write(tb_reg(t, 16'h44), 32'(200 + t));
      env.host.write(tb_reg(t, 16'h48), t[0] ? 32'd0 : 32'(NS_PER_SEC - 60_000));
      env.host.write(tb_reg(t, 16'h4C), $urandom);
    end
    run_until_idle(20_000);
    env.time_checker.domains_follow_free = 0;
    env.host.write(REG_TB_COMMAND, 32'h0000_000F);
    run_until_idle(2_000);
    run_edges(50);

    for (int k = 0; k < EDGES; k++) begin
      int first = seen_meas.size();
      longint unsigned pin_edge;
      env.pps_source.width_cycles = 100 + $urandom_range(0, 50);
      env.pps_source.schedule(env.edge_count + 10 + $urandom_range(0, 7));
      run_edges(EDGE_GAP);
      pin_edge = env.pps_source.edges[env.pps_source.edges.size()-1];
      env.checks.check(seen_meas.size() - first == NUM_DOMAINS, $sformatf(
                       "edge %0d: %0d measurements, one per time base expected", k, seen_meas.size() - first));
      for (int i = first; i < seen_meas.size(); i++) begin
        int tb = int'(seen_meas[i].tb);
        bit found = 0;
        // the synchronizer shows the level two cycles after the pin, give or take the edge convention
        for (int delay = 1; delay <= 4 && !found; delay++) begin
          if (seen_meas[i] == expected_meas(pin_edge + delay, tb)) begin
            found = 1;
            offsets[delay] = 1;
          end
        end
        env.checks.check(found, $sformatf("edge %0d time base %0d: measurement %p equals the model", k, tb, seen_meas[i]
                         ));
        if (found) matched++;
        if ($signed(seen_meas[i].offset) < 0) before_second++;
        else after_second++;
      end
    end
    env.checks.check(offsets.size() == 1, $sformatf(
                     "every edge matched the model at one synchronizer delay (%0d delays seen)", offsets.size()));
    env.checks.check(before_second > 0 && after_second > 0, $sformatf(
                     "%0d measurements before a second and %0d after", before_second, after_second));
    foreach (offsets[delay])
      env.checks.note($sformatf("%0d measurements equal the model, level seen %0d cycles after the pin", matched, delay
                      ));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
