module tb_servo_pps_first;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

  localparam int PORT = 0;
  localparam int TB_EXCHANGE = 0;
  localparam int TB_PPS = 1;
  localparam logic [7:0] DOMAIN = 8'd0;
  localparam int INTERVAL = 2048;
  localparam int SYNC_AFTER_REQUEST = 1024;
  localparam int FIRST_REQUEST = 1000;
  localparam int CALIBRATION_TRIALS = 2;
  localparam int CALIBRATION_LEAD = 400;
  localparam int OFFSET_LOW = -30;
  localparam int OFFSET_HIGH = 30;
  localparam int TRIALS = CALIBRATION_TRIALS + OFFSET_HIGH - OFFSET_LOW + 1;
  localparam int PULSE_CYCLES = 500;
  localparam int COMMAND_WAIT = 700;
  localparam int SETTLE = 40;
  localparam real OFFSET_NS = 200_000.0;
  localparam real JUMP_NS = 20_000.0;
  localparam logic [31:0] EXCHANGE_STEP_NS = 32'd5000;
  localparam logic [31:0] PPS_STEP_NS = 32'd1000;
  // A step is presented in cycle t + 12 and answered in t + 13, and the datapath then waits 12
  // more cycles. Ready is low up to t + 25, and a waiting measurement is taken in t + 26.
  localparam int STEP_COMMAND = 12;
  localparam int BUSY_LAST = 25;
  localparam int IRQ_STEPPED = 24;
  // command slots by source
  localparam int FROM_PPS = 0;
  localparam int FROM_EXCHANGE = 1;
  localparam int STEERED[2] = '{TB_EXCHANGE, TB_PPS};

  fz_cfg_t cfg;
  fz_config_writer writer;
  fz_master master;
  int tx_seen;

  // observation points, cycles counted from reset
  longint edges;
  longint reset_edge = -1;
  longint cycle;
  int trial = -1;
  bit meas_valid_before;
  longint meas_rise[TRIALS];
  longint meas_taken[TRIALS];
  int meas_count[TRIALS];
  longint command_cycle[TRIALS][2];
  int command_count[TRIALS][2];
  int command_other[TRIALS][2];
  int dropped_count;
  longint handovers[$];
  longint waiting[$];

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    edges++;
    if (!rst_n) reset_edge = edges;
    cycle = edges - reset_edge - 1;
    if (env_running && rst_n && reset_edge >= 0 && trial >= 0) begin
      automatic bit meas_valid = dut.u_servo.i_meas_valid === 1'b1;
      automatic bit meas_ready = dut.u_servo.o_meas_ready === 1'b1;
      automatic fz_servo_cmd_t command = dut.u_phc.i_servo_cmd;
      if (meas_valid && !meas_valid_before && meas_rise[trial] < 0) meas_rise[trial] = cycle;
      if (meas_valid && meas_ready) begin
        handovers.push_back(cycle);
        meas_count[trial]++;
        if (meas_taken[trial] < 0) meas_taken[trial] = cycle;
      end
      if (meas_valid && !meas_ready) waiting.push_back(cycle);
      if (command.valid === 1'b1) begin
        automatic int source = int'(command.tb) == TB_PPS ? FROM_PPS : FROM_EXCHANGE;
        if (int'(command.tb) != TB_PPS && int'(command.tb) != TB_EXCHANGE) command_other[trial][FROM_EXCHANGE]++;
        else if (!command.step || command.rate || command.slew) command_other[trial][source]++;
        else begin
          if (command_count[trial][source] == 0) command_cycle[trial][source] = cycle;
          command_count[trial][source]++;
        end
      end
      if (dut.u_phc.o_servo_cmd_dropped === 1'b1) dropped_count++;
      meas_valid_before = meas_valid;
    end
  end
`endif

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.port[PORT].enable = 1;
    cfg.port[PORT].template_hdr.src_mac = 48'h0200_00AA_BB01;
    cfg.tb[TB_EXCHANGE].map_valid = 1;
    cfg.tb[TB_EXCHANGE].domain = DOMAIN;
    cfg.tb[TB_EXCHANGE].source_port = PORT;
    cfg.ctx[PORT][TB_EXCHANGE].role = ROLE_DISABLED;
    cfg.ctx[PORT][TB_EXCHANGE].sync_interval = INTERVAL;
    cfg.ctx[PORT][TB_EXCHANGE].sync_phase = FIRST_REQUEST;
    cfg.ctx[PORT][TB_EXCHANGE].delay_req_interval = INTERVAL;
    cfg.ctx[PORT][TB_EXCHANGE].parent = {master.clock_id, master.port_num};

    // A window of one is filled by every measurement, and the step that follows clears it, so each
    // measurement is decided alone. No gate, slew or holdover, so nothing but a step can follow.
    foreach (STEERED[i]) begin
      int t = STEERED[i];
      cfg.tb[t].servo_enable = 1;
      cfg.tb[t].servo.window = 7'd1;
      cfg.tb[t].servo.gate = 0;
      cfg.tb[t].servo.slew_threshold = 0;
      cfg.tb[t].servo.holdover_timeout = 0;
    end
    cfg.tb[TB_PPS].source_pps = 1;
    cfg.tb[TB_PPS].servo.step_threshold = PPS_STEP_NS;
    cfg.tb[TB_EXCHANGE].servo.step_threshold = EXCHANGE_STEP_NS;
  endfunction

  // domain time at an edge as the ports see it (the bus of the cycle before), ns
  function automatic real domain_ns(int tb, longint unsigned edge_number);
    fz_time_t value = env.time_bus.at(edge_number - 1).dom[tb];
    return real'(value.sec) * 1.0e9 + real'(value.ns) + real'(value.frac) / 4294967296.0;
  endfunction

  function automatic real master_ns(longint unsigned edge_number);
    return real'(master.clock.amount_at(real'(edge_number) * 3.2)) / 65536.0;
  endfunction

  // distance of the 1PPS time base from its nearest second at an edge, ns
  function automatic longint second_distance(longint unsigned edge_number);
    fz_time_t value = env.time_bus.at(edge_number).dom[TB_PPS];
    return value.ns < 30'd500_000_000 ? longint'(value.ns) : longint'(value.ns) - 1_000_000_000;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // the next Delay_Req that left the port, answered by the master
  task automatic next_request(output longint unsigned start);
    bit found = 0;
    while (!found) begin
      while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) begin
        fz_xgmii_frame request = env.pcs_tx_mon[PORT].frames[tx_seen];
        tx_seen++;
        if (!found && master.answer(env.rx_gen[PORT], request.data, request.start_cycle)) begin
          found = 1;
          start = request.start_cycle;
        end
      end
      if (!found) run_edges(1);
    end
  endtask

  // register reads in order, unknown unless answered OKAY
  task automatic read_words(ref logic [15:0] addresses[$], ref logic [31:0] values[$]);
    int first;
    run_until_idle(5_000);
    first = env.host.done.size();
    foreach (addresses[i]) env.host.read(addresses[i]);
    run_until_idle(5_000);
    values.delete();
    foreach (addresses[i])
    if (first + i < env.host.done.size() && env.host.done[first+i].resp === 2'b00)
      values.push_back(env.host.done[first+i].rdata);
    else values.push_back('x);
  endtask

  task automatic run_test();
    int offsets[$];
    longint unsigned sync_edges[TRIALS];
    longint pin_edges[TRIALS];
    // the same two inputs in cycles, the first cycle that holds the Sync's start or the high pin
    longint sync_cycles[TRIALS];
    longint pin_cycles[TRIALS];
    longint pps_theta[TRIALS];
    real exchange_error[TRIALS];
    logic [63:0] epochs[TRIALS+1][2];
    logic [31:0] irq_words[TRIALS];
    logic [31:0] input_words[TRIALS];
    logic [15:0] addresses[$];
    logic [31:0] values[$];
    longint exchange_latency[CALIBRATION_TRIALS];
    longint pps_latency[CALIBRATION_TRIALS];
    longint lead;
    longint distance[TRIALS];
    int same_seen = 0;
    int waited = 0;
    int pps_waited = 0;
    int waited_last = 0;
    int first_idle = 0;
    int waiting_in_busy = 0;
    int taken_in_busy = 0;
    int misplaced = 0;
    string same_trials = "";

    harness_setup("tb_servo_pps_first");
    watchdog_edges = RESET_DRAIN_CYCLES + 100_000 + 64'(TRIALS + 4) * INTERVAL;
    foreach (meas_rise[j]) begin
      meas_rise[j] = -1;
      meas_taken[j] = -1;
      command_cycle[j] = '{-1, -1};
    end
    for (int o = OFFSET_LOW; o <= OFFSET_HIGH; o++) offsets.push_back(o);

    master = new();
    master.domain = DOMAIN;
    master.two_step = 0;
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    writer.servo(TB_EXCHANGE, cfg.tb[TB_EXCHANGE]);
    writer.servo(TB_PPS, cfg.tb[TB_PPS]);

    // 1PPS input on with the reset filter and no expected-second window, so an edge every interval is accepted
    env.host.write(REG_PPS_WINDOW, 32'd0);
    env.host.write(REG_PPS_IN_CTRL, {16'd0, 8'd4, 7'd0, 1'b1});
    run_until_idle(40_000);
    wait_reset_drain();

    addresses = '{
        tb_reg(TB_PPS, TB_EPOCH_LO),
        tb_reg(TB_PPS, TB_EPOCH_HI),
        tb_reg(TB_EXCHANGE, TB_EPOCH_LO),
        tb_reg(TB_EXCHANGE, TB_EPOCH_HI)
    };
    read_words(addresses, values);
    epochs[0][FROM_PPS] = {values[1], values[0]};
    epochs[0][FROM_EXCHANGE] = {values[3], values[2]};
    env.checks.check(epochs[0][FROM_PPS] === 64'd0 && epochs[0][FROM_EXCHANGE] === 64'd0, $sformatf(
                     "step epochs %0d and %0d before the first measurement, 0 expected",
                     epochs[0][FROM_PPS],
                     epochs[0][FROM_EXCHANGE]
                     ));

    // master OFFSET_NS ahead of the exchange time base, then the slave context on
    env.time_checker.domains_follow_free = 0;
    env.pps_source.width_cycles = PULSE_CYCLES;
    master.clock.offset_ns = 0.0;
    master.clock.offset_ns = domain_ns(TB_EXCHANGE, env.edge_count - 2) + OFFSET_NS - master_ns(env.edge_count - 2);
    tx_seen = env.pcs_tx_mon[PORT].frames.size();
    cfg.ctx[PORT][TB_EXCHANGE].role = ROLE_SLAVE;
    env.host.write(ctx_reg(PORT, TB_EXCHANGE, 16'h00), ROLE_SLAVE);

    for (int j = 0; j < TRIALS; j++) begin
      longint unsigned request_start;
      next_request(request_start);
      sync_edges[j] = request_start + SYNC_AFTER_REQUEST;

      // The calibration edges lead the Sync far enough for the servo to be idle for both
      // measurements. Each later edge is placed so that its measurement becomes valid the offset's
      // number of cycles after the exchange's.
      if (j < CALIBRATION_TRIALS) pin_edges[j] = longint'(sync_edges[j]) - CALIBRATION_LEAD;
      else pin_edges[j] = longint'(sync_edges[j]) + lead + offsets[j-CALIBRATION_TRIALS];
      env.checks.check(pin_edges[j] > longint'(env.edge_count) + 4, $sformatf(
                       "trial %0d: 1PPS edge at edge %0d, ahead of edge %0d", j, pin_edges[j], env.edge_count));
      sync_cycles[j] = env.cycle_of(sync_edges[j]);
      pin_cycles[j] = env.cycle_of(64'(pin_edges[j]));
      trial = j;
      env.pps_source.schedule(64'(pin_edges[j]));
      master.send_sync(env.rx_gen[PORT], sync_edges[j]);
      while ((command_count[j][FROM_PPS] == 0 || command_count[j][FROM_EXCHANGE] == 0) &&
             env.edge_count < sync_edges[j] + COMMAND_WAIT)
        run_edges(1);
      run_edges(SETTLE);

      // offsets the two measurements carry
      pps_theta[j] = second_distance(64'(pin_edges[j]));
      exchange_error[j] = domain_ns(TB_EXCHANGE, sync_edges[j]) - master_ns(sync_edges[j]);
      master.clock.offset_ns += JUMP_NS;

      // effects at the ports, then STEPPED cleared for the next trial
      addresses = '{
          tb_reg(TB_PPS, TB_EPOCH_LO),
          tb_reg(TB_PPS, TB_EPOCH_HI),
          tb_reg(TB_EXCHANGE, TB_EPOCH_LO),
          tb_reg(TB_EXCHANGE, TB_EPOCH_HI),
          REG_IRQ_STATUS,
          input_ts_reg(0),
          input_ts_reg(INPUT_TS_LAST)
      };
      read_words(addresses, values);
      epochs[j+1][FROM_PPS] = {values[1], values[0]};
      epochs[j+1][FROM_EXCHANGE] = {values[3], values[2]};
      irq_words[j] = values[4];
      input_words[j] = values[5];
      env.host.write(REG_IRQ_STATUS, (32'd1 << (IRQ_STEPPED + TB_PPS)) | (32'd1 << (IRQ_STEPPED + TB_EXCHANGE)));
      run_until_idle(5_000);

      // latencies of the measurements' handover with the servo idle
      if (j < CALIBRATION_TRIALS) begin
        exchange_latency[j] = meas_rise[j] - sync_cycles[j];
        pps_latency[j] = command_cycle[j][FROM_PPS] - STEP_COMMAND - pin_cycles[j];
        env.checks.check(meas_rise[j] >= 0 && command_count[j][FROM_PPS] == 1 && command_count[j][FROM_EXCHANGE] == 1,
                         $sformatf("calibration trial %0d: both measurements and both steps seen", j));
        env.checks.note($sformatf(
                        "calibration trial %0d: exchange measurement valid %0d cycles after its Sync's start, 1PPS measurement taken %0d cycles after its pin rose",
                        j,
                        exchange_latency[j],
                        pps_latency[j]
                        ));
        if (j > 0)
          env.checks.check(exchange_latency[j] == exchange_latency[0] && pps_latency[j] == pps_latency[0], $sformatf(
                           "calibration trials 0 and %0d: exchange latencies %0d and %0d, 1PPS latencies %0d and %0d, equal expected",
                           j,
                           exchange_latency[0],
                           exchange_latency[j],
                           pps_latency[0],
                           pps_latency[j]
                           ));
        lead = exchange_latency[0] - pps_latency[0];
      end
    end
    run_edges(200);

    // nothing discarded, dropped or rejected
    addresses = '{
        global_counter(GCNT_EPOCH_DISCARD),
        global_counter(GCNT_SERVO_CMD_DROPPED),
        global_counter(GCNT_PPS_REJECTED)
    };
    read_words(addresses, values);
    env.checks.check(values[0] === 32'd0 && values[1] === 32'd0 && values[2] === 32'd0, $sformatf(
                     "EPOCH_DISCARD %0d, SERVO_CMD_DROPPED %0d, PPS_REJECTED %0d, all 0 expected",
                     values[0],
                     values[1],
                     values[2]
                     ));
    env.checks.check(dropped_count == 0, $sformatf("%0d servo commands dropped by the time unit", dropped_count));

    // the master's t1 assumes that every Sync started on its planned edge
    begin
      bit started[longint unsigned];
      foreach (env.rx_in_mon[PORT].frames[i]) started[env.rx_in_mon[PORT].frames[i].start_cycle] = 1;
      foreach (sync_edges[j]) if (!started.exists(sync_edges[j])) misplaced++;
      env.checks.check(misplaced == 0, $sformatf(
                       "%0d of %0d Syncs started on their planned edge", TRIALS - misplaced, TRIALS));
    end

    for (int j = 0; j < TRIALS; j++) begin
      // The 1PPS latency comes from a calibration trial other than the one judged.
      longint pps_valid = pin_cycles[j] + pps_latency[j == 0 ? CALIBRATION_TRIALS - 1 : 0];
      longint pps_taken = command_cycle[j][FROM_PPS] - STEP_COMMAND;
      longint pps_expected;
      longint exchange_expected;
      distance[j] = pps_valid - meas_rise[j];

      // handovers of an idle servo, the 1PPS measurement first when both are valid
      if (distance[j] <= 0) begin
        pps_expected = pps_valid;
        exchange_expected = meas_rise[j] <= pps_valid + BUSY_LAST ? pps_valid + BUSY_LAST + 1 : meas_rise[j];
      end else begin
        exchange_expected = meas_rise[j];
        pps_expected = pps_valid <= meas_rise[j] + BUSY_LAST ? meas_rise[j] + BUSY_LAST + 1 : pps_valid;
      end

      // each measurement leaves its time base at least twice the step threshold off, so the
      // decision on the empty window is a step
      env.checks.check(magnitude(pps_theta[j]) >= 2 * longint'(PPS_STEP_NS), $sformatf(
                       "trial %0d: 1PPS time base %0d ns from its second at the edge", j, pps_theta[j]));
      env.checks.check(exchange_error[j] >= 2.0 * real'(EXCHANGE_STEP_NS) ||
                       exchange_error[j] <= -2.0 * real'(EXCHANGE_STEP_NS), $sformatf(
                       "trial %0d: exchange time base %0.1f ns off the master at the Sync", j, exchange_error[j]));

      // one step of each time base at the ports, and the edge's report
      env.checks.check(
          epochs[j+1][FROM_PPS] === epochs[j][FROM_PPS] + 64'd1 &&
          epochs[j+1][FROM_EXCHANGE] === epochs[j][FROM_EXCHANGE] + 64'd1,
          $sformatf(
          "trial %0d (edge %0d cycles after the exchange): TB_EPOCH of the 1PPS time base %0d to %0d, of the exchange time base %0d to %0d, one step each expected",
          j,
          distance[j],
          epochs[j][FROM_PPS],
          epochs[j+1][FROM_PPS],
          epochs[j][FROM_EXCHANGE],
          epochs[j+1][FROM_EXCHANGE]
          ));
      env.checks.check(
          irq_words[j][IRQ_STEPPED+TB_PPS] === 1'b1 && irq_words[j][IRQ_STEPPED+TB_EXCHANGE] === 1'b1,
          $sformatf("trial %0d: IRQ_STATUS %08h has STEPPED of both time bases", j, irq_words[j]));
      env.checks.check(input_words[j][31] === 1'b1 && input_words[j][1:0] === 2'd0, $sformatf(
                       "trial %0d: INPUT_TS_0 %08h holds a 1PPS record", j, input_words[j]));

      env.checks.check(meas_count[j] == 1, $sformatf(
                       "trial %0d: %0d exchange measurements handed to the servo, 1 expected", j, meas_count[j]));

      // step commands at the time unit
      env.checks.check(
          command_count[j][FROM_PPS] == 1 && command_count[j][FROM_EXCHANGE] == 1 &&
          command_other[j][FROM_PPS] == 0 && command_other[j][FROM_EXCHANGE] == 0,
          $sformatf(
          "trial %0d: %0d and %0d step commands of the 1PPS and exchange time bases, %0d other commands, one step each expected",
          j,
          command_count[j][FROM_PPS],
          command_count[j][FROM_EXCHANGE],
          command_other[j][FROM_PPS] + command_other[j][FROM_EXCHANGE]
          ));
      env.checks.check(command_cycle[j][FROM_EXCHANGE] == meas_taken[j] + STEP_COMMAND, $sformatf(
                       "trial %0d: exchange step command in cycle %0d, handover in cycle %0d",
                       j,
                       command_cycle[j][FROM_EXCHANGE],
                       meas_taken[j]
                       ));

      // handover cycles, the 1PPS one from its step command
      env.checks.check(meas_taken[j] == exchange_expected, $sformatf(
                       "trial %0d: exchange measurement valid from cycle %0d and handed over in %0d, %0d expected with the 1PPS measurement valid from %0d",
                       j,
                       meas_rise[j],
                       meas_taken[j],
                       exchange_expected,
                       pps_valid
                       ));
      env.checks.check(pps_taken == pps_expected, $sformatf(
                       "trial %0d: 1PPS measurement valid from cycle %0d and handed over in %0d, %0d expected with the exchange measurement handed over in %0d",
                       j,
                       pps_valid,
                       pps_taken,
                       pps_expected,
                       meas_taken[j]
                       ));

      // no exchange measurement taken while the 1PPS one is taken or worked on
      foreach (handovers[i])
      if (handovers[i] >= pps_taken && handovers[i] <= pps_taken + BUSY_LAST) taken_in_busy++;
      foreach (waiting[i])
      if (waiting[i] >= pps_taken && waiting[i] <= pps_taken + BUSY_LAST) waiting_in_busy++;

      // the cases that arose, from the observed handovers
      if (command_count[j][FROM_PPS] == 1 && meas_rise[j] >= 0) begin
        if (meas_rise[j] == pps_taken) begin
          same_seen++;
          same_trials = {same_trials, $sformatf(" %0d", j)};
        end
        if (meas_rise[j] >= pps_taken && meas_rise[j] <= pps_taken + BUSY_LAST) waited++;
        if (meas_rise[j] == pps_taken + BUSY_LAST) waited_last++;
        if (meas_rise[j] == pps_taken + BUSY_LAST + 1) first_idle++;
        if (meas_taken[j] >= 0 && pps_taken == meas_taken[j] + BUSY_LAST + 1) pps_waited++;
      end
    end

    env.checks.note($sformatf(
                    "exchange measurement waiting at the servo in %0d trials and %0d cycles, 1PPS measurement waiting in %0d trials, both valid together at an idle servo in trials%s",
                    waited,
                    waiting_in_busy,
                    pps_waited,
                    same_trials == "" ? " none" : same_trials
                    ));
    env.checks.check(taken_in_busy == 0, $sformatf(
                     "%0d exchange measurements taken from the 1PPS handover to %0d cycles after it", taken_in_busy,
                     BUSY_LAST));
    env.checks.check(waiting_in_busy != 0 && waited != 0 && pps_waited != 0, $sformatf(
                     "exchange measurement valid while the 1PPS one was taken or worked on in %0d trials, 1PPS measurement waiting in %0d trials",
                     waited,
                     pps_waited
                     ));
    env.checks.check(waited_last != 0 && first_idle != 0, $sformatf(
                     "exchange measurement valid from the last busy cycle in %0d trials, from the first idle one in %0d",
                     waited_last,
                     first_idle
                     ));

    // both valid in one cycle at an idle servo
    env.checks.check(same_seen != 0, $sformatf(
                     "exchange measurement valid from the cycle of the 1PPS handover in %0d trials", same_seen));
    begin
      string spread = "";
      for (int j = CALIBRATION_TRIALS; j < TRIALS; j++)
      if (distance[j] != longint'(offsets[j-CALIBRATION_TRIALS]))
        spread = {spread, $sformatf(" %0d:%0d", offsets[j-CALIBRATION_TRIALS], distance[j])};
      env.checks.note({"offsets at which the measurements' distance differs from the planned one (planned:seen):",
                       spread == "" ? " none" : spread});
    end
    env.checks.check(
        epochs[TRIALS][FROM_PPS] === 64'(TRIALS) && epochs[TRIALS][FROM_EXCHANGE] === 64'(TRIALS), $sformatf(
                     "TB_EPOCH after %0d trials: %0d of the 1PPS time base and %0d of the exchange time base, %0d each expected",
                     TRIALS,
                     epochs[TRIALS][FROM_PPS],
                     epochs[TRIALS][FROM_EXCHANGE],
                     TRIALS
                     ));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
