  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

  localparam int PORT = 0;
`ifdef SERVO_TB
  localparam int TB = `SERVO_TB;
`else
  localparam int TB = 0;
`endif
  localparam logic [7:0] DOMAIN = 8'd0;
  localparam int INTERVAL = 4096;
  localparam int SYNC_AFTER_REQUEST = 2048;
  localparam int FIRST_REQUEST = 1000;
  localparam real OFFSET_NS = 200_000.0;
  localparam real MASTER_PPM = 40.0;
  localparam real ERROR_LIMIT_NS = 16.0;

  fz_cfg_t cfg;
  fz_master master;
  fz_link link_ms;
  fz_link link_sm;
  fz_config_writer writer;

  // servo boundary log for the double-precision model
  int servo_log;
  string servo_log_path;
  longint unsigned probe_cycle;
  int last_command_tb;
  fz_meas_t meas_seen[$];
  longint unsigned meas_edges[$];
  fz_epoch_t meas_bus_epoch[$];
  fz_servo_cmd_t commands_seen[$];
  longint unsigned command_edges[$];
  longint unsigned phase_edges[$];
  int dropped_seen;

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running) begin
      probe_cycle++;
      // nothing is logged until reset has been released, the state before it is random
      if (servo_log != 0 && rst_n && env.first_release() != 0) begin
        if (dut.u_servo.i_meas_valid && dut.u_servo.o_meas_ready) begin
          automatic fz_meas_t meas = dut.u_servo.i_meas;
          $fwrite(servo_log, "meas %0d %0d %0d %0d %0d %0d %0d %0d\n", probe_cycle, meas.tb, meas.kind, meas.epoch,
                  time_bus_probe.epoch[meas.tb], meas.saturated, meas.master_to_slave, meas.slave_to_master);
          meas_seen.push_back(meas);
          meas_edges.push_back(probe_cycle);
          meas_bus_epoch.push_back(time_bus_probe.epoch[meas.tb]);
        end
        if (dut.u_phc.i_servo_cmd.valid) begin
          automatic fz_servo_cmd_t command = dut.u_phc.i_servo_cmd;
          $fwrite(servo_log, "command %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", probe_cycle, command.tb,
                  command.step, command.rate, command.slew, command.step_value.neg, command.step_value.sec,
                  command.step_value.ns, command.step_value.frac, command.rate_word, command.slew_value);
          last_command_tb = command.tb;
          commands_seen.push_back(command);
          command_edges.push_back(probe_cycle);
        end
        if (dut.u_phc.o_servo_cmd_done) $fwrite(servo_log, "answer %0d %0d 0\n", probe_cycle, last_command_tb);
        if (dut.u_phc.o_servo_cmd_dropped) begin
          $fwrite(servo_log, "answer %0d %0d 1\n", probe_cycle, last_command_tb);
          dropped_seen++;
        end
        for (int t = 0; t < NUM_DOMAINS; t++)
          if (dut.u_phc.o_phase_change[t]) begin
            $fwrite(servo_log, "phase %0d %0d\n", probe_cycle, t);
            if (t == TB) phase_edges.push_back(probe_cycle);
          end
      end
    end
  end
`endif

  function automatic void setup_servo_config();
    fz_tb_cfg_t tb_cfg;
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    cfg.tb[TB].source_port = PORT;
    cfg.port[PORT].enable = 1;
    cfg.port[PORT].template_hdr.src_mac = 48'h0200_00AA_BB01;
    cfg.ctx[PORT][TB].role = ROLE_DISABLED;
    cfg.ctx[PORT][TB].sync_interval = INTERVAL;
    cfg.ctx[PORT][TB].sync_phase = FIRST_REQUEST;
    cfg.ctx[PORT][TB].delay_req_interval = INTERVAL;
    cfg.ctx[PORT][TB].parent = {master.clock_id, master.port_num};

    // servo fields at the Registers chapter's reset values, servo enabled
    tb_cfg = cfg.tb[TB];
    tb_cfg.servo_enable = 1;
    tb_cfg.source_pps = 0;
    tb_cfg.slew_bound = 31'h1000_0000;
    tb_cfg.servo.window = 7'd32;
    tb_cfg.servo.interval_log2 = 5'd12;
    tb_cfg.servo.kp = 16'd2294;
    tb_cfg.servo.ki = 16'd10276;
    tb_cfg.servo.gate = 1000;
    tb_cfg.servo.step_threshold = 5000;
    tb_cfg.servo.slew_threshold = 1000;
    tb_cfg.servo.lock_threshold = 50;
    tb_cfg.servo.holdover_timeout = 65536;
    cfg.tb[TB] = tb_cfg;
  endfunction

  function automatic void write_servo_config();
    fz_tb_cfg_t tb_cfg = cfg.tb[TB];
    env.host.write(tb_reg(TB, 16'h08), {11'd0, tb_cfg.servo.interval_log2, 1'b0, tb_cfg.servo.window, 1'b0,
                                        tb_cfg.source_port, 2'd0, tb_cfg.source_pps, tb_cfg.servo_enable});
    env.host.write(tb_reg(TB, 16'h0C), {tb_cfg.servo.ki, tb_cfg.servo.kp});
    env.host.write(tb_reg(TB, 16'h10), tb_cfg.servo.gate);
    env.host.write(tb_reg(TB, 16'h14), tb_cfg.servo.step_threshold);
    env.host.write(tb_reg(TB, 16'h18), tb_cfg.servo.slew_threshold);
    env.host.write(tb_reg(TB, 16'h1C), {16'd0, tb_cfg.servo.lock_threshold});
    env.host.write(tb_reg(TB, 16'h20), tb_cfg.servo.holdover_timeout);
    env.host.write(tb_reg(TB, 16'h24), {1'b0, tb_cfg.slew_bound});
    $fwrite(servo_log, "config %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", TB, probe_cycle,
            tb_cfg.servo.window, tb_cfg.servo.interval_log2, tb_cfg.servo.kp, tb_cfg.servo.ki, tb_cfg.servo.gate,
            tb_cfg.servo.step_threshold, tb_cfg.servo.slew_threshold, tb_cfg.servo.lock_threshold,
            tb_cfg.servo.holdover_timeout, tb_cfg.servo_enable, tb_cfg.source_pps, tb_cfg.slew_bound);
  endfunction

  // two-step master on odd seeds, one-step on even ones
  function automatic void setup_master();
    master = new();
    master.domain = DOMAIN;
    master.two_step = seed % 2;
    master.clock.ppm = MASTER_PPM;
    master.response_cycles = 400;
    link_ms = new();
    link_sm = new();
    link_ms.delay_ns = 5000.0;
    link_ms.mean_variation_ns = 100.0;
    link_ms.outlier_prob = 0.05;
    link_ms.outlier_ns = 50_000.0;
    link_sm.delay_ns = 5000.0;
    link_sm.mean_variation_ns = 100.0;
    link_sm.outlier_prob = 0.05;
    link_sm.outlier_ns = 50_000.0;
  endfunction

  // domain time as the ports see it at an edge (the bus of the cycle before), ns
  function automatic real slave_ns(longint unsigned edge_number);
    fz_time_t value = env.time_bus.at(edge_number - 1).dom[TB];
    return real'(value.sec) * 1.0e9 + real'(value.ns) + real'(value.frac) / 4294967296.0;
  endfunction

  function automatic real master_ns(longint unsigned edge_number);
    fz_partner_clock clock = master.clock;
    longint unsigned amount = clock.amount_at(real'(edge_number) * 3.2);
    return real'(amount) / 65536.0;
  endfunction

  function automatic real time_error_ns(longint unsigned edge_number);
    return slave_ns(edge_number) - master_ns(edge_number);
  endfunction

  function automatic bit master_behind();
    return (seed / 2) % 2 != 0;
  endfunction

  // master clock placed OFFSET_NS ahead of the time base at this edge for seeds 1, 4, 5, 8, ...
  // and behind it for the others
  function automatic void place_master(longint unsigned edge_number);
    real sign = master_behind() ? -1.0 : 1.0;
    master.clock.offset_ns = 0.0;
    master.clock.offset_ns = slave_ns(edge_number) + sign * OFFSET_NS - master_ns(edge_number);
  endfunction

  // exchange loop: the block's first Delay_Req sets the phase, the master sends each Sync half an
  // interval after a Delay_Req, and every measurement the servo takes samples the time error
  real errors[$];
  int requests_answered;
  int syncs_sent;
  int tx_seen;
  longint unsigned next_sync_edge;
  longint unsigned sync_edges[$];

  task automatic run_exchanges(int measurements, longint unsigned edge_limit, longint unsigned stop_edge = 0);
    int taken = meas_seen.size();
    while (meas_seen.size() < measurements && (stop_edge == 0 || env.edge_count < stop_edge)) begin
      run_edges(1);
      if (env.edge_count > edge_limit) begin
        env.checks.check(0, $sformatf("%0d measurements of %0d taken by edge %0d", meas_seen.size(),
                                      measurements, edge_limit));
        return;
      end

      // Delay_Req leaving the port
      while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) begin
        fz_xgmii_frame request = env.pcs_tx_mon[PORT].frames[tx_seen];
        tx_seen++;
        master.delay_sm_ns = link_sm.sample_delay();
        if (master.answer(env.rx_gen[PORT], request.data, request.start_cycle)) begin
          requests_answered++;
          if (next_sync_edge == 0) next_sync_edge = request.start_cycle + SYNC_AFTER_REQUEST;
        end
      end

      // Sync, queued a little ahead so the word source starts it exactly on its edge
      if (next_sync_edge != 0 && env.edge_count + 100 >= next_sync_edge) begin
        master.delay_ms_ns = link_ms.sample_delay();
        master.send_sync(env.rx_gen[PORT], next_sync_edge);
        sync_edges.push_back(next_sync_edge);
        syncs_sent++;
        next_sync_edge += INTERVAL;
      end

      while (taken < meas_seen.size()) begin
        errors.push_back(time_error_ns(env.edge_count - 2));
        taken++;
      end
    end
  endtask

  // fraction of |error| within the limit over measurements [first, first + count)
  function automatic int count_within(int first, int count, output real worst, output real p99);
    real window[$];
    int passing = 0;
    worst = 0.0;
    for (int i = first; i < first + count && i < errors.size(); i++) begin
      real magnitude = errors[i] < 0.0 ? -errors[i] : errors[i];
      window.push_back(magnitude);
      if (magnitude <= ERROR_LIMIT_NS) passing++;
      if (magnitude > worst) worst = magnitude;
    end
    window.sort();
    p99 = window.size() != 0 ? window[(window.size() * 99 + 99) / 100 - 1] : 0.0;
    return passing;
  endfunction

  // common start: configuration with the context disabled, servo log open, drain window over
  task automatic servo_start(string name);
    harness_setup(name);
    setup_master();
    setup_servo_config();
    servo_log_path = {outdir, "/", name, "_servo.log"};
    servo_log = $fopen(servo_log_path, "w");
    if (servo_log == 0) $fatal(1, "%s: cannot open %s", name, servo_log_path);
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    write_servo_config();
    run_until_idle(40_000);

    // Delay_Req would leave with a spoiled FCS until the post-reset drain window ends
    wait_reset_drain();

    // A master placed behind the time base waits until the time base has passed the offset, since the
    // master's time must not start below zero. The short drain window ends long before that.
    if (master_behind()) while (slave_ns(env.edge_count - 2) < OFFSET_NS + 1_000.0) run_edges(1_000);
    env.time_checker.domains_follow_free = 0;
    place_master(env.edge_count - 2);
    cfg.ctx[PORT][TB].role = ROLE_SLAVE;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_SLAVE);
  endtask

  // servo log closed and compared with the double-precision model
  function automatic void servo_compare(string options = "");
    int status;
    $fwrite(servo_log, "end %0d\n", probe_cycle);
    $fclose(servo_log);
    servo_log = 0;
    status = $system({"python3 dv/model/servo_model.py compare ", servo_log_path, options});
    env.checks.check(status == 0, {"servo commands agree with the double-precision model: ", servo_log_path});
  endfunction

  // the master's t1 assumes that every Sync started on its planned edge
  function automatic void check_sync_edges();
    bit started[longint unsigned];
    int misplaced = 0;
    foreach (env.rx_in_mon[PORT].frames[i]) started[env.rx_in_mon[PORT].frames[i].start_cycle] = 1;
    foreach (sync_edges[i]) if (!started.exists(sync_edges[i])) misplaced++;
    env.checks.check(misplaced == 0 && sync_edges.size() != 0,
                     $sformatf("%0d of %0d Syncs started on their planned edge", sync_edges.size() - misplaced,
                               sync_edges.size()));
  endfunction

  function automatic int count_steps(longint unsigned from_cycle, longint unsigned to_cycle);
    int steps = 0;
    foreach (commands_seen[i])
      if (commands_seen[i].tb == TB && commands_seen[i].step && command_edges[i] >= from_cycle &&
          command_edges[i] < to_cycle)
        steps++;
    return steps;
  endfunction
