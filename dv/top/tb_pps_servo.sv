module tb_pps_servo;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int IDLE_CYCLES = 20_000;
  localparam longint unsigned FIRST_SECOND = 40;
  // the edge comes this long after the set-time, in true time
  localparam longint unsigned LEAD_NS = 200_000;
  localparam int SLEWED = 0;
  localparam int STEPPED = 1;
  localparam longint signed PHASE_NS[2] = '{700, -3000};
  localparam logic [31:0] STEP_THRESHOLD[2] = '{32'd0, 32'd2000};
  localparam logic [31:0] SLEW_THRESHOLD = 32'd1000;
  localparam logic [30:0] SLEW_BOUND = 31'h1000_0000;
  localparam logic [31:0] HOLDOVER_TIMEOUT = 32'd1_000_000_000;
  localparam int TAIL_CYCLES = 2_000;
  localparam u128_t FRAC_PER_SEC = 128'd1_000_000_000 << 32;
  // the synchronized level shows 3.2 to 6.4 ns after the edge, 4.8 ns on average
  localparam real SYNC_MEAN_NS = 4.8;
  // truncation of the timestamp to 2^-16 ns and the rounding of the compensation
  localparam real QUANT_TOLERANCE_NS = 3.1e-5;
  localparam real QUANT_HALF_RANGE_NS = 1.6;

  fz_cfg_t cfg;
  fz_config_writer writer;

  // servo boundary log for the double-precision model, cycles counted from the start of the test
  int servo_log;
  string servo_log_path;
  longint unsigned probe_cycle;
  fz_tb_t last_command_tb;
  bit pin_seen;
  longint unsigned sync_cycle;
  // the bus in the cycle that holds the pin edge and in the cycle that shows it synchronized
  fz_time_bus_t edge_bus;
  fz_time_bus_t sync_bus;
  fz_meas_t meas_seen[$];
  fz_servo_cmd_t commands_seen[$];
  longint unsigned command_cycles[$];
  longint unsigned phase_cycles[NUM_DOMAINS][$];
  // offset of time bases 0 and 1 from the free-running time, from the edge on
  bit tracking;
  longint unsigned track_start;
  s128_t offsets[2][$];

  function automatic s128_t offset_of(fz_time_t dom, fz_time_t free_time);
    s128_t difference = s128_t'(time_total(dom)) - s128_t'(time_total(free_time));
    s128_t modulus = s128_t'(TIME_MOD);
    if (difference > modulus / 2) difference -= modulus;
    if (difference < -modulus / 2) difference += modulus;
    return difference;
  endfunction

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running) begin
      probe_cycle++;
      if (servo_log != 0 && rst_n && env.first_release() != 0) begin
        // the pin level of this edge shows on the synchronized input two cycles later
        if (pps_in && !pin_seen) begin
          pin_seen   = 1;
          sync_cycle = probe_cycle + 2;
          edge_bus   = time_bus_probe;
        end
        if (probe_cycle == sync_cycle) sync_bus = time_bus_probe;
        if (probe_cycle == sync_cycle)
          for (int t = 0; t < 2; t++)
          $fwrite(
              servo_log,
              "pps %0d %0d %0d %0d %0d %0d 0\n",
              probe_cycle,
              t,
              time_bus_probe.epoch[t],
              time_bus_probe.dom[t].sec,
              time_bus_probe.dom[t].ns,
              time_bus_probe.dom[t].frac
          );
        if (dut.u_servo.i_pps_meas_valid && dut.u_servo.o_pps_meas_ready) begin
          automatic fz_meas_t meas = dut.u_servo.i_pps_meas;
          $fwrite(servo_log, "meas %0d %0d %0d %0d %0d %0d %0d %0d\n", probe_cycle, meas.tb,
                  meas.kind, meas.epoch, time_bus_probe.epoch[meas.tb], meas.saturated,
                  meas.master_to_slave, meas.slave_to_master);
          meas_seen.push_back(meas);
        end
        if (dut.u_phc.i_servo_cmd.valid) begin
          automatic fz_servo_cmd_t command = dut.u_phc.i_servo_cmd;
          $fwrite(servo_log, "command %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", probe_cycle,
                  command.tb, command.step, command.rate, command.slew, command.step_value.neg,
                  command.step_value.sec, command.step_value.ns, command.step_value.frac,
                  command.rate_word, command.slew_value);
          last_command_tb = command.tb;
          commands_seen.push_back(command);
          command_cycles.push_back(probe_cycle);
        end
        if (dut.u_phc.o_servo_cmd_done)
          $fwrite(servo_log, "answer %0d %0d 0\n", probe_cycle, last_command_tb);
        if (dut.u_phc.o_servo_cmd_dropped)
          $fwrite(servo_log, "answer %0d %0d 1\n", probe_cycle, last_command_tb);
        for (int t = 0; t < NUM_DOMAINS; t++)
        if (phase_change_probe[t]) begin
          $fwrite(servo_log, "phase %0d %0d\n", probe_cycle, t);
          phase_cycles[t].push_back(probe_cycle);
        end
        if (tracking) begin
          if (track_start == 0) track_start = probe_cycle;
          for (int t = 0; t < 2; t++)
          offsets[t].push_back(offset_of(time_bus_probe.dom[t], time_bus_probe.free_time));
        end
      end
    end
  end
`endif

  // the settings of the Servo chapter's table for a 1PPS source, time bases 0 and 1
  function automatic void write_servo_config(int t);
    fz_tb_cfg_t tb_cfg = cfg.tb[t];
    tb_cfg.servo_enable = 1;
    tb_cfg.source_pps = 1;
    tb_cfg.slew_bound = SLEW_BOUND;
    tb_cfg.servo.window = 7'd4;
    tb_cfg.servo.interval_log2 = 5'd28;
    tb_cfg.servo.kp = 16'd32768;
    tb_cfg.servo.ki = 16'd65535;
    tb_cfg.servo.gate = 32'd0;
    tb_cfg.servo.step_threshold = STEP_THRESHOLD[t];
    tb_cfg.servo.slew_threshold = SLEW_THRESHOLD;
    tb_cfg.servo.lock_threshold = 16'd50;
    tb_cfg.servo.holdover_timeout = HOLDOVER_TIMEOUT;
    cfg.tb[t] = tb_cfg;
    env.host.write(tb_reg(t, 16'h0C), {tb_cfg.servo.ki, tb_cfg.servo.kp});
    env.host.write(tb_reg(t, 16'h10), tb_cfg.servo.gate);
    env.host.write(tb_reg(t, 16'h14), tb_cfg.servo.step_threshold);
    env.host.write(tb_reg(t, 16'h18), tb_cfg.servo.slew_threshold);
    env.host.write(tb_reg(t, 16'h1C), {16'd0, tb_cfg.servo.lock_threshold});
    env.host.write(tb_reg(t, 16'h20), tb_cfg.servo.holdover_timeout);
    env.host.write(tb_reg(t, 16'h24), {1'b0, tb_cfg.slew_bound});
    env.host.write(tb_reg(t, 16'h08), {
                   11'd0,
                   tb_cfg.servo.interval_log2,
                   1'b0,
                   tb_cfg.servo.window,
                   1'b0,
                   tb_cfg.source_port,
                   2'd0,
                   tb_cfg.source_pps,
                   tb_cfg.servo_enable
                   });
    $fwrite(servo_log, "config %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", t,
            probe_cycle, tb_cfg.servo.window, tb_cfg.servo.interval_log2, tb_cfg.servo.kp,
            tb_cfg.servo.ki, tb_cfg.servo.gate, tb_cfg.servo.step_threshold,
            tb_cfg.servo.slew_threshold, tb_cfg.servo.lock_threshold, tb_cfg.servo.holdover_timeout,
            tb_cfg.servo_enable, tb_cfg.source_pps, tb_cfg.slew_bound);
  endfunction

  task automatic read_register(logic [15:0] addr, output logic [31:0] value);
    int tag = 100 + env.host.done.size();
    value = 'x;
    env.host.read(addr, tag);
    run_until_idle(5_000);
    foreach (env.host.done[i])
      if (!env.host.done[i].op.write && env.host.done[i].op.tag == tag)
        value = env.host.done[i].rdata;
  endtask

  // per-cycle offset increments from the command's step cycle on, as the Time bases chapter gives them for a
  // slew (the bound in each cycle until the amount is used up) or a step (the amount in the step cycle)
  function automatic int check_offsets(int t, longint unsigned command_cycle, bit is_step,
                                       s128_t amount, output int slew_cycles);
    s128_t pending = is_step ? 0 : amount;
    int mismatches = 0;
    longint unsigned step_cycle = command_cycle + 10;
    slew_cycles = 0;
    for (int i = 0; i + 1 < offsets[t].size(); i++) begin
      longint unsigned n = track_start + 64'(i);
      s128_t seen = offsets[t][i+1] - offsets[t][i];
      s128_t wanted = 0;
      if (is_step && n == step_cycle) wanted = amount;
      else if (!is_step && n >= step_cycle && pending != 0) begin
        wanted = pending > 0 ? s128_t'(SLEW_BOUND) : -s128_t'(SLEW_BOUND);
        if ((pending > 0 && pending < wanted) || (pending < 0 && pending > wanted))
          wanted = pending;
        pending -= wanted;
        slew_cycles++;
      end
      if (seen != wanted) begin
        if (mismatches < 5)
          $display(
              "tb_pps_servo: time base %0d cycle %0d: offset moved by %0d, %0d expected (2^-32 ns)",
              t,
              n,
              seen,
              wanted
          );
        mismatches++;
      end
    end
    if (pending != 0) mismatches++;
    return mismatches;
  endfunction

  task automatic run_test();
    real started;
    real idle_seconds;
    longint unsigned reference_edge;
    fz_time_bus_t reference;
    longint unsigned pin_edge;
    u128_t true_time;
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic [31:0] irq_status;
    logic [31:0] discards;
    logic [31:0] epoch_words[2][2];
    int status;
    harness_setup("tb_pps_servo");
    watchdog_edges = 400_000;
    writer = new(env.host);
    cfg = reset_config();
    servo_log_path = {outdir, "/tb_pps_servo_servo.log"};
    servo_log = $fopen(servo_log_path, "w");
    if (servo_log == 0) $fatal(1, "tb_pps_servo: cannot open %s", servo_log_path);
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);

    // the whole block idle, configured, for the rate of the simulator
    started = fz_tb_util_pkg::wall_seconds(outdir);
    run_edges(IDLE_CYCLES);
    idle_seconds = fz_tb_util_pkg::wall_seconds(outdir) - started;
    env.checks.note($sformatf(
                    "idle block: %0d cycles in %.2f s, %.0f cycles a second",
                    IDLE_CYCLES,
                    idle_seconds,
                    real'(IDLE_CYCLES) / idle_seconds
                    ));

    // 1PPS input on with the reset window and filter, time bases 0 and 1 steered from it
    env.host.write(REG_PPS_IN_CTRL, {16'd0, 8'd4, 7'd0, 1'b1});
    for (int t = 0; t < 2; t++) write_servo_config(t);
    run_until_idle(20_000);

    // set-time: true time is LEAD_NS before second FIRST_SECOND when the bus shows the new times, and time
    // base t runs PHASE_NS[t] ahead of it
    env.time_checker.domains_follow_free = 0;
    for (int t = 0; t < 2; t++) begin
      fz_time_t value = time_norm(
          u128_t'(s128_t'(u128_t'(FIRST_SECOND) * FRAC_PER_SEC -
                                                   (u128_t'(LEAD_NS) << 32)) + (s128_t'(PHASE_NS[t]) <<< 32))
      );
      env.host.write(tb_reg(t, 16'h40), {16'd0, value.sec[47:32]});
      env.host.write(tb_reg(t, 16'h44), value.sec[31:0]);
      env.host.write(tb_reg(t, 16'h48), {2'd0, value.ns});
      env.host.write(tb_reg(t, 16'h4C), value.frac);
    end
    env.host.write(REG_TB_COMMAND, 32'h0000_0003);
    run_until_idle(2_000);
    run_edges(20);
    read_register(REG_TB_STATUS, status_before);

    // the edge at the true second, taken from time base 0 as the ports see it
    reference_edge = env.edge_count - 2;
    reference = env.time_bus.at(reference_edge);
    true_time = time_total(reference.dom[0]) - (u128_t'(PHASE_NS[0]) << 32);
    pin_edge = reference_edge + 64'((u128_t'(FIRST_SECOND) * FRAC_PER_SEC - true_time) * 5 / (u128_t'(16) << 32));
    env.pps_source.width_cycles = 1_000;
    env.pps_source.schedule(pin_edge);
    env.checks.check(
        pin_edge > env.edge_count + 10_000 && pin_edge < env.edge_count + 100_000, $sformatf(
        "1PPS edge at edge %0d, %0d edges ahead", pin_edge, pin_edge - env.edge_count));
    run_edges(pin_edge - env.edge_count - 100);
    tracking = 1;

    // the slew of 700 ns at the bound takes 11,200 cycles
    run_edges(16_000);
    tracking = 0;
    read_register(REG_TB_STATUS, status_after);
    for (int t = 0; t < 2; t++) begin
      read_register(tb_reg(t, TB_EPOCH_LO), epoch_words[t][0]);
      read_register(tb_reg(t, TB_EPOCH_HI), epoch_words[t][1]);
    end
    read_register(REG_IRQ_STATUS, irq_status);
    read_register(global_counter(GCNT_EPOCH_DISCARD), discards);
    run_edges(TAIL_CYCLES);
    $fwrite(servo_log, "end %0d\n", probe_cycle);
    $fclose(servo_log);
    servo_log = 0;

    // one measurement per time base, and the model's commands: a slew for time base 0, a step for 1
    env.checks.check(meas_seen.size() == 2, $sformatf(
                     "%0d 1PPS measurements, 2 expected", meas_seen.size()));
    status = $system({"python3 dv/model/servo_model.py compare ", servo_log_path});
    env.checks.check(status == 0, {
                     "1PPS measurements and servo commands agree with the double-precision model: ",
                     servo_log_path
                     });

    // each reading against the time error at the edge: the pin changes at a clock edge, the start of
    // its cycle, so the reading is high by the synchronizer's largest delay less its mean
    foreach (meas_seen[i]) begin
      int t = int'(meas_seen[i].tb);
      s128_t offset_in_second = s128_t'(time_total(edge_bus.dom[t]) % FRAC_PER_SEC);
      s128_t two_cycles = s128_t'(time_total(sync_bus.dom[t]) - time_total(edge_bus.dom[t]));
      real error_ns;
      real reading_ns = real'($signed(meas_seen[i].master_to_slave)) / 131072.0;
      real quant_ns;
      real expected_ns;
      string summary;
      if (offset_in_second > s128_t'(FRAC_PER_SEC / 2)) offset_in_second -= s128_t'(FRAC_PER_SEC);
      error_ns = real'(offset_in_second) / 4294967296.0;
      quant_ns = reading_ns - error_ns;
      expected_ns = real'(two_cycles) / 4294967296.0 - SYNC_MEAN_NS;
      summary = $sformatf(
          "time base %0d: reading %.6f ns at a time error of %.6f ns, %.6f ns more, %.6f expected",
          t,
          reading_ns,
          error_ns,
          quant_ns,
          expected_ns
      );
      env.checks.note(summary);
      env.checks.check(
          quant_ns - expected_ns <= QUANT_TOLERANCE_NS && expected_ns - quant_ns <= QUANT_TOLERANCE_NS
          && quant_ns > -QUANT_HALF_RANGE_NS && quant_ns <= QUANT_HALF_RANGE_NS + QUANT_TOLERANCE_NS,
          summary);
    end
    env.checks.check(commands_seen.size() == 2, $sformatf(
                     "%0d servo commands, 2 expected", commands_seen.size()));
    foreach (commands_seen[i]) begin
      fz_servo_cmd_t command = commands_seen[i];
      int t = int'(command.tb);
      int slew_cycles;
      int mismatches;
      if (t > 1) continue;
      if (command.slew) begin
        mismatches =
            check_offsets(t, command_cycles[i], 0, s128_t'(command.slew_value), slew_cycles);
        env.checks.check(mismatches == 0, $sformatf(
                         "time base %0d: slew of %0d on the bus at %0d per cycle over %0d cycles, %0d cycles differ",
                         t,
                         command.slew_value,
                         SLEW_BOUND,
                         slew_cycles,
                         mismatches
                         ));
      end else if (command.step) begin
        s128_t amount = s128_t'(time_total(
            '{
                sec: command.step_value.sec,
                ns: command.step_value.ns,
                frac: command.step_value.frac
            }
        ));
        if (command.step_value.neg) amount = -amount;
        mismatches = check_offsets(t, command_cycles[i], 1, amount, slew_cycles);
        env.checks.check(
            mismatches == 0, $sformatf(
            "time base %0d: step of %0d on the bus, %0d cycles differ", t, amount, mismatches));
      end
      env.checks.check(phase_cycles[t].size() == 2 && phase_cycles[t][1] == command_cycles[i] + 1,
                       $sformatf("time base %0d: phase change in the cycle after the command", t));
    end
    env.checks.check(
        command_cycles.size() == 2 && commands_seen[0].tb == 0 && commands_seen[0].slew &&
                     commands_seen[1].tb == 1 && commands_seen[1].step,
        "a slew of time base 0, then a step of 1");

    // epochs: one from the set-time, one from the servo's slew or step, time bases 2 and 3 untouched
    env.checks.check(status_before == 32'h0000_0500, $sformatf(
                     "TB_STATUS after the set-time reads %08h, 00000500 expected", status_before));
    env.checks.check(status_after == 32'h0000_0A00, $sformatf(
                     "TB_STATUS after the edge reads %08h, 00000A00 expected", status_after));
    for (int t = 0; t < 2; t++)
      env.checks.check(epoch_words[t][0] == 32'd2 && epoch_words[t][1] == 32'd0, $sformatf(
                       "time base %0d: TB_EPOCH_LO %0d and TB_EPOCH_HI %0d after the edge, 2 and 0 expected",
                       t,
                       epoch_words[t][0],
                       epoch_words[t][1]
                       ));
    env.checks.check(irq_status[27:24] == 4'b0010, $sformatf(
                     "IRQ_STATUS STEPPED bits %04b, 0010 expected", irq_status[27:24]));
    env.checks.check(discards == 0, $sformatf("EPOCH_DISCARD reads %0d, 0 expected", discards));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
