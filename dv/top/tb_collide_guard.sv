module tb_collide_guard;

  `include "fz_tb_harness.svh"
  `include "tb_servo_bench.svh"

  localparam int PLACED_NS = 300;
  localparam int SOFTWARE_SLEW_NS = 1_000;
  localparam int LEVEL = 8;
  localparam int MEASUREMENTS = 5;

  // The servo's first measurement after reset finds the time base fresh, and with a window of one
  // and no step threshold it slews in cycle t + 12. A software slew written to execute in cycle
  // t + 11 is answered in t + 12 and loads the guard in t + 14, the cycle in which the done answer
  // of the servo's slew in t + 13 loads it too. The servo's load must stand, so the first clean
  // measurement checked after the servo's guard and inside the software slew's guard must be taken.

  // cycles as the specification counts them, from the last edge that samples reset low
  longint edges;
  longint reset_edge = -1;
  longint cycle;
  // The request starts at zero because it drives the pins whole once forced. From a random start
  // its valid bits can put a stray write address or a read on the bus ahead of the command.
  fz_axil_req_t command_req = '0;
  bit command_armed;
  bit command_on;
  longint command_offer = -1;
  longint command_executed = -1;
  logic [1:0] command_resp;
  longint handovers[$];
  fz_meas_t handed[$];
  fz_epoch_t checked_epochs[$];
  bit epoch_due;
  longint command_cycles[$];
  fz_servo_cmd_t command_values[$];
  longint done_cycles[$];
  longint dropped_cycles[$];
  longint phase_cycles[$];
  longint software_done[$];

  always @(posedge clk) begin
    fz_axil_req_t next;
    next = command_req;
    edges++;
    if (!rst_n) reset_edge = edges;
    cycle = edges - reset_edge - 1;
    if (env_running && rst_n && reset_edge >= 0) begin
      if (epoch_due) checked_epochs.push_back(time_bus_probe.epoch[TB]);
      epoch_due = 0;
      if (dut.u_servo.i_meas_valid && dut.u_servo.o_meas_ready && dut.u_servo.i_meas.tb == TB) begin
        handovers.push_back(cycle);
        handed.push_back(dut.u_servo.i_meas);
        epoch_due = 1;
        if (command_armed && command_offer < 0) command_offer = cycle + 10;
      end
      if (dut.u_phc.i_servo_cmd.valid && dut.u_phc.i_servo_cmd.tb == TB) begin
        command_cycles.push_back(cycle);
        command_values.push_back(dut.u_phc.i_servo_cmd);
      end
      if (dut.u_phc.o_servo_cmd_done) done_cycles.push_back(cycle);
      if (dut.u_phc.o_servo_cmd_dropped) dropped_cycles.push_back(cycle);
      if (dut.u_phc.o_phase_change[TB]) phase_cycles.push_back(cycle);
      if (dut.u_phc.o_sw_slew_done[TB]) software_done.push_back(cycle);

      // the command write, shown on the pins in cycle command_offer
      if (command_on) begin
        if (next.awvalid && axil_awready) next.awvalid = 0;
        if (next.wvalid && axil_wready) next.wvalid = 0;
        if (next.bready && axil_bvalid && !next.awvalid && !next.wvalid) begin
          next.bready = 0;
          command_executed = cycle - 1;
          command_resp = axil_bresp;
          command_on = 0;
        end
      end
      if (command_offer >= 0 && cycle == command_offer - 1) begin
        next.awvalid = 1;
        next.awaddr  = REG_TB_COMMAND;
        next.wvalid  = 1;
        next.wdata   = 32'(1) << (12 + TB);
        next.wstrb   = 4'hF;
        next.bready  = 1;
        command_on   = 1;
      end
    end
    command_req <= next;
  end

  // the software slew in the model's log, in the probe's count of the servo bench
  logic signed [63:0] written_slew;
  bit slew_presented;

  always @(negedge clk) begin
    if (env_running && servo_log != 0 && rst_n && env.first_release() != 0) begin
      if (slew_presented && dut.u_phc.o_phase_change[TB] === 1'b1)
        $fwrite(servo_log, "swslew %0d %0d %0d\n", probe_cycle + 1, TB, written_slew);
      slew_presented = dut.u_phc.i_sw_cmd.slew[TB] === 1'b1;
    end
  end

  function automatic bit phase_near(longint handover);
    foreach (phase_cycles[i])
    if (phase_cycles[i] >= handover - 11 && phase_cycles[i] <= handover + 1) return 1;
    return 0;
  endfunction

  function automatic int command_after(longint handover);
    foreach (command_cycles[i])
    if (command_cycles[i] == handover + 12 || command_cycles[i] == handover + 20) return i;
    return -1;
  endfunction

  function automatic logic [63:0] magnitude(logic signed [63:0] value);
    return value < 0 ? -value : value;
  endfunction

  task automatic check_collision();
    longint first;
    longint theta;
    logic signed [63:0] servo_amount;
    logic [63:0] bound = 64'(cfg.tb[TB].slew_bound);
    logic [63:0] servo_guard;
    logic [63:0] software_guard;
    longint loaded;
    longint servo_end;
    longint software_end;
    int slew;
    int guarded = 0;
    int discriminating = 0;

    env.checks.check(handovers.size() >= 3, $sformatf(
                     "%0d measurements handed to the servo", handovers.size()));
    if (handovers.size() < 3) return;
    first = handovers[0];
    theta = (longint'(handed[0].master_to_slave) - longint'(handed[0].slave_to_master)) >>> 1;
    servo_amount = -(theta <<< 15);
    slew = command_after(first);
    env.checks.check(
        slew >= 0 && command_cycles[slew] == first + 12 && command_values[slew].slew &&
                     !command_values[slew].step && !command_values[slew].rate &&
                     command_values[slew].slew_value == servo_amount,
        $sformatf(
        "first measurement in cycle %0d slews by %0d in cycle %0d", first, servo_amount, first + 12
        ));
    env.checks.check(command_executed == first + 11 && command_resp === 2'b00, $sformatf(
                     "software slew executes in cycle %0d (%0d)", first + 11, command_executed));
    env.checks.check(software_done.size() == 1 && software_done[0] == first + 12, $sformatf(
                     "software slew answered in cycle %0d", first + 12));
    env.checks.check(
        done_cycles.size() != 0 && done_cycles[0] == first + 13 && dropped_cycles.size() == 0,
        $sformatf("servo slew answered as done in cycle %0d and nothing dropped", first + 13));

    // both loads in cycle t + 14, the servo's standing
    loaded = first + 14;
    env.checks.check(
        software_done.size() == 1 && software_done[0] + 2 == loaded &&
                     done_cycles.size() != 0 && done_cycles[0] + 1 == loaded,
        "both slews load the guard in one cycle");
    servo_guard = magnitude(servo_amount) + (bound << (LEVEL + 1));
    software_guard = magnitude(longint'(SOFTWARE_SLEW_NS) <<< 32) + (bound << (LEVEL + 1));
    servo_end = loaded + longint'((servo_guard + bound - 1) / bound);
    software_end = loaded + longint'((software_guard + bound - 1) / bound);
    env.checks.note($sformatf(
                    "guard of the servo's slew ends in cycle %0d, the software slew's would end in %0d",
                    servo_end - first,
                    software_end - first
                    ));

    for (int i = 1; i < handovers.size(); i++) begin
      longint checked = handovers[i] + 1;
      int command = command_after(handovers[i]);
      bit clean = i < checked_epochs.size() && handed[i].epoch == checked_epochs[i] && !phase_near(
          handovers[i]
      );
      if (checked < loaded) continue;
      if (checked < servo_end) begin
        guarded++;
        env.checks.check(
            command < 0, $sformatf(
            "measurement checked %0d cycles after the loads dropped by the guard", checked - loaded
            ));
      end else if (clean) begin
        if (checked < software_end) discriminating++;
        env.checks.check(command >= 0, $sformatf(
                         "measurement checked %0d cycles after the loads, past the servo's guard, gives a command",
                         checked - loaded
                         ));
      end
    end
    env.checks.note($sformatf(
                    "%0d measurements dropped by the guard, %0d taken inside the software slew's",
                    guarded,
                    discriminating
                    ));
    env.checks.check(discriminating != 0, $sformatf(
                     "%0d clean measurements checked after the servo's guard and inside the software slew's",
                     discriminating
                     ));
  endtask

  task automatic run_test();
    logic signed [63:0] amount = longint'(SOFTWARE_SLEW_NS) <<< 32;
    servo_start("tb_collide_guard");
    watchdog_edges = env.edge_count + 64'(MEASUREMENTS + 4) * INTERVAL;

    // quiet links and a master PLACED_NS away, on the side that the seed gives, so that the servo's
    // slew is short
    link_ms.mean_variation_ns = 0.0;
    link_ms.outlier_prob = 0.0;
    link_sm.mean_variation_ns = 0.0;
    link_sm.outlier_prob = 0.0;
    master.clock.offset_ns = 0.0;
    master.clock.offset_ns = slave_ns(env.edge_count - 2) +
        (master_behind() ? -1.0 : 1.0) * real'(PLACED_NS) - master_ns(env.edge_count - 2);

    // a decision on every measurement, never a step, guards at the shortest interval
    cfg.tb[TB].servo.window = 7'd1;
    cfg.tb[TB].servo.interval_log2 = 5'(LEVEL);
    cfg.tb[TB].servo.step_threshold = 0;
    cfg.tb[TB].servo.gate = 0;
    write_servo_config();
    written_slew = amount;
    env.host.write(tb_reg(TB, 16'h64), amount[63:32]);
    env.host.write(tb_reg(TB, 16'h68), amount[31:0]);
    run_until_idle(5_000);
    env.checks.check(handovers.size() == 0, "servo configured before the first measurement");

    force axil_req = command_req;
    command_armed = 1;
    run_exchanges(MEASUREMENTS, watchdog_edges - 1_000);
    run_edges(40);
    release axil_req;
    run_until_idle(20_000);

    check_collision();
    check_sync_edges();
    servo_compare();
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
