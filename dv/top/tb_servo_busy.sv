module tb_servo_busy;

  `include "fz_tb_harness.svh"
  `include "tb_servo_bench.svh"

  localparam int ROUNDS = 4;
  localparam logic [7:0] DOMAIN_BASE = 8'd40;
  // time bases 0 and 2 step on every measurement, 1 and 3 end theirs in a rate command
  localparam logic [NUM_DOMAINS-1:0] STEP_MASK = 4'b0101;
  localparam int STEP_THRESHOLD_NS = 1000;
  localparam int INTERVAL_LOG2 = 8;
  localparam int RATE_GAIN = 65535;
  // |theta| from which kp x theta x 2^(31 - L) reaches 2^63
  localparam real SATURATED_NS = 2.0 ** (32 + INTERVAL_LOG2 - 17) / RATE_GAIN;
  localparam int SYNC_LEAD = 200;
  localparam int RESPONSE_LEAD = 600;
  localparam int RESPONSE_GAP = 1;
  localparam int SNAPSHOT_GAP = 512;

  // A step is presented in t + 12 and a rate command in t + 20, and the time unit answers in the
  // next cycle. Ready stays low for 12 more cycles, and a waiting measurement is taken in the 13th.
  localparam int STEP_COMMAND = 12;
  localparam int RATE_COMMAND = 20;
  localparam int ANSWER_WAIT = 12;

  // After a step the time base is -(delay_ms - delay_sm) / 2 from its master, the half of the link
  // asymmetry that theta contains. The block truncates t2 and t3 to 2^-16 ns, the master rounds t1
  // and t4 to the nearest 2^-16 ns, and the master's time is rounded once more here. The step,
  // theta and the snapshot are exact.
  localparam real UNIT_NS = 1.0 / 65536.0;
  localparam real TOLERANCE_NS = (2.0 * UNIT_NS + UNIT_NS) / 2.0 + UNIT_NS / 2.0 + 1.0e-6;

  fz_master masters[NUM_DOMAINS];
  real delay_ms[NUM_DOMAINS];
  real delay_sm[NUM_DOMAINS];
  real placed_ns[ROUNDS][NUM_DOMAINS];
  int requests_seen[NUM_DOMAINS] = '{default: 0};
  longint unsigned planned_syncs[NUM_DOMAINS][$];
  longint unsigned planned_responses[NUM_DOMAINS][$];
  int round_order[ROUNDS][NUM_DOMAINS];

  // servo boundary, cycle 0 being the first after reset
  longint edges = 0;
  longint reset_edge = -1;
  longint cycle = 0;
  longint trace_base = -1;
  bit ready_trace[$];
  bit valid_trace[$];
  longint handovers[$];
  int handed_tb[$];
  longint command_cycles[$];
  fz_servo_cmd_t command_values[$];
  longint answer_cycles[$];
  bit answer_dropped[$];
  int waited_behind_step = 0;
  int waited_behind_rate = 0;
  real worst_residual = 0.0;
  int full_step_windows = 0;
  int full_rate_windows = 0;
  int waiting_taken = 0;
  longint unsigned rates_cleared_edge = 0;

  always @(posedge clk) begin
    edges++;
    if (!rst_n) reset_edge = edges;
    cycle = edges - reset_edge - 1;
    if (env_running && rst_n && reset_edge >= 0) begin
      if (trace_base < 0) trace_base = cycle;
      ready_trace.push_back(dut.u_servo.o_meas_ready === 1'b1);
      valid_trace.push_back(dut.u_servo.i_meas_valid === 1'b1);
      if (dut.u_servo.i_meas_valid === 1'b1 && dut.u_servo.o_meas_ready === 1'b1) begin
        handovers.push_back(cycle);
        handed_tb.push_back(int'(dut.u_servo.i_meas.tb));
      end
      if (dut.u_phc.i_servo_cmd.valid === 1'b1) begin
        command_cycles.push_back(cycle);
        command_values.push_back(dut.u_phc.i_servo_cmd);
      end
      if (dut.u_phc.o_servo_cmd_done === 1'b1 || dut.u_phc.o_servo_cmd_dropped === 1'b1) begin
        answer_cycles.push_back(cycle);
        answer_dropped.push_back(dut.u_phc.o_servo_cmd_dropped === 1'b1);
      end
    end
  end

  function automatic bit traced(longint at);
    return trace_base >= 0 && at >= trace_base && at - trace_base < ready_trace.size();
  endfunction

  function automatic bit is_step(int tb);
    return STEP_MASK[tb];
  endfunction

  // rate word of a PI update with ki zero, so the integrator stays at zero
  function automatic logic signed [31:0] pi_rate(s128_t theta, int kp, int interval_log2);
    s128_t e = theta;
    s128_t p;
    s128_t y;
    s128_t word;
    s128_t limit64 = s128_t'(1) <<< 63;
    s128_t limit32 = s128_t'(1) <<< 31;
    if (e < -limit32) e = -limit32;
    if (e > limit32 - 1) e = limit32 - 1;
    p = s128_t'(kp) * e;
    p = p <<< (31 - interval_log2);
    if (p < -limit64) p = -limit64;
    if (p > limit64 - 1) p = limit64 - 1;
    y = p;
    // floor of -y / 2^32
    word = (-y) >>> 32;
    if (word < -limit32) word = -limit32;
    if (word > limit32 - 1) word = limit32 - 1;
    return 32'(word);
  endfunction

  // A window of 1 has sub-windows of one measurement, so the minima are those of the last three
  // measurements. A rate time base is never stepped or slewed and keeps them from round to round.
  // Theta is known here only to a few 2^-16 ns. The offsets keep it beyond SATURATED_NS, where the
  // word is the limit on the side opposite theta, so that error cannot reach the word.
  function automatic s128_t window_theta(int round, int tb);
    real ms_least = 0.0;
    real sm_least = 0.0;
    real theta_ns;
    for (int r = round; r >= 0 && r > round - 3; r--) begin
      real ms = delay_ms[tb] + placed_ns[r][tb];
      real sm = delay_sm[tb] - placed_ns[r][tb];
      if (r == round || ms < ms_least) ms_least = ms;
      if (r == round || sm < sm_least) sm_least = sm;
    end
    theta_ns = (ms_least - sm_least) / 2.0;
    if ((theta_ns < 0.0 ? -theta_ns : theta_ns) < SATURATED_NS + 1.0)
      $fatal(
          1, "tb_servo_busy: theta %0.1f ns of time base %0d leaves P below its limit", theta_ns, tb
      );
    return s128_t'(longint'(theta_ns * 131072.0));
  endfunction

  // master's time (ns) at the edge whose ports see bus cycle n
  function automatic real master_at(int tb, longint n);
    longint unsigned edge_number = 64'(n + env.last_reset_edge + 2);
    return real'(masters[tb].clock.amount_at(real'(edge_number) * 3.2)) / 65536.0;
  endfunction

  function automatic real bus_ns(int tb, longint unsigned edge_number);
    fz_time_bus_t bus = env.time_bus.at(edge_number - 1);
    return real'(time_total(bus.dom[tb])) / 4294967296.0;
  endfunction

  // master placed so that the time base leads it by the offset (ns) at this edge
  function automatic void place(int tb, real offset, longint unsigned edge_number);
    real slave = bus_ns(tb, edge_number);
    if (slave - offset < 1000.0)
      $fatal(
          1,
          "tb_servo_busy: time base %0d at %0.1f ns cannot be placed %0.1f ns ahead",
          tb,
          slave,
          offset
      );
    masters[tb].clock.offset_ns = 0.0;
    masters[tb].clock.offset_ns = slave - offset -
        real'(masters[tb].clock.amount_at(real'(edge_number) * 3.2)) / 65536.0;
  endfunction

  // Stepping time bases change side with the round and the seed. Rate time bases keep their side,
  // so the window estimate keeps its sign.
  function automatic real offset_of(int round, int tb);
    real size = 3000.0 + 400.0 * round + 100.0 * tb;
    if (!is_step(tb)) return tb == 1 ? size : -size;
    return ((round + tb / 2 + seed) % 2 == 0) ? size : -size;
  endfunction

  function automatic void setup();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      fz_tb_cfg_t tb_cfg = cfg.tb[t];
      masters[t] = new();
      masters[t].domain = DOMAIN_BASE + 8'(t);
      masters[t].clock_id = 64'h0050_C2FF_FE12_3400 | 64'(t + 1);
      masters[t].two_step = (seed + t) % 2;
      delay_ms[t] = 700.0 + 30.0 * t;
      delay_sm[t] = 660.0 + 50.0 * t;

      tb_cfg.map_valid = 1;
      tb_cfg.domain = DOMAIN_BASE + 8'(t);
      tb_cfg.source_port = fz_port_t'(t);
      tb_cfg.servo_enable = 1;
      tb_cfg.source_pps = 0;
      tb_cfg.servo.window = 7'd1;
      tb_cfg.servo.interval_log2 = 5'(INTERVAL_LOG2);
      tb_cfg.servo.gate = 0;
      tb_cfg.servo.slew_threshold = 0;
      tb_cfg.servo.holdover_timeout = 0;
      if (is_step(t)) begin
        tb_cfg.servo.step_threshold = STEP_THRESHOLD_NS;
      end else begin
        tb_cfg.servo.step_threshold = 0;
        tb_cfg.servo.kp = 16'(RATE_GAIN);
        tb_cfg.servo.ki = 16'd0;
      end
      cfg.tb[t] = tb_cfg;

      cfg.port[t].enable = 1;
      cfg.port[t].template_hdr.src_mac = 48'h0200_00AA_BB00 | 48'(t);
      cfg.ctx[t][t].role = ROLE_DISABLED;
      cfg.ctx[t][t].sync_interval = INTERVAL;
      cfg.ctx[t][t].sync_phase = FIRST_REQUEST;
      cfg.ctx[t][t].delay_req_interval = INTERVAL;
      cfg.ctx[t][t].parent = {masters[t].clock_id, masters[t].port_num};
    end
  endfunction

  function automatic void log_servo_config(int tb);
    fz_tb_cfg_t tb_cfg = cfg.tb[tb];
    $fwrite(servo_log, "config %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", tb,
            probe_cycle, tb_cfg.servo.window, tb_cfg.servo.interval_log2, tb_cfg.servo.kp,
            tb_cfg.servo.ki, tb_cfg.servo.gate, tb_cfg.servo.step_threshold,
            tb_cfg.servo.slew_threshold, tb_cfg.servo.lock_threshold, tb_cfg.servo.holdover_timeout,
            tb_cfg.servo_enable, tb_cfg.source_pps, tb_cfg.slew_bound);
  endfunction

  // register reads in order, each answered OKAY, after any write queued ahead of them
  task automatic read_registers(logic [15:0] addresses[$], output logic [31:0] values[$]);
    int first = env.host.done.size();
    foreach (addresses[i]) env.host.read(addresses[i]);
    run_until_idle(40 * addresses.size() + 1000);
    values.delete();
    for (int i = first; i < env.host.done.size(); i++) begin
      if (env.host.done[i].op.write) continue;
      values.push_back(env.host.done[i].rdata);
      env.checks.check(env.host.done[i].resp === 2'b00, $sformatf(
                       "read of %04h answered %0d", env.host.done[i].op.addr, env.host.done[i].resp
                       ));
    end
    env.checks.check(values.size() == addresses.size(), $sformatf(
                     "%0d of %0d register reads completed", values.size(), addresses.size()));
  endtask

  typedef struct {
    longint n;
    u128_t  free_time;
    u128_t  dom[NUM_DOMAINS];
  } snapshot_t;

  // snapshot command, then the free-running time and the four time bases read back
  task automatic take_snapshot(output snapshot_t snap);
    logic [15:0] addresses[$];
    logic [31:0] values[$];
    fz_time_t value;
    u128_t free;
    env.host.write(REG_TB_COMMAND, 32'h0001_0000);
    addresses = '{16'h0050, 16'h0054, 16'h0058, 16'h005C};
    for (int t = 0; t < NUM_DOMAINS; t++)
      for (int k = 0; k < 4; k++) addresses.push_back(tb_reg(t, 16'h70 + 4 * k));
    read_registers(addresses, values);
    if (values.size() != addresses.size()) return;
    value = '{sec: {values[0][15:0], values[1]}, ns: values[2][29:0], frac: values[3]};
    snap.free_time = time_total(value);
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      value = '{
          sec: {values[4+4*t][15:0], values[5+4*t]},
          ns: values[6+4*t][29:0],
          frac: values[7+4*t]
      };
      snap.dom[t] = time_total(value);
    end
    // F(n) = floor((n - 4) 2^36 / 5) gives the cycle of the snapshot
    free   = snap.free_time;
    snap.n = longint'((free * 5 + (u128_t'(1) << 36) - 1) >> 36) + 4;
    env.checks.check(free_total(snap.n) == free, $sformatf(
                     "snapshot free-running time %0d is F of cycle %0d", free, snap.n));
  endtask

  // one exchange per time base, the Delay_Resps on the four ports one cycle apart in the round's order
  task automatic run_round(int round);
    fz_xgmii_frame requests[NUM_DOMAINS];
    longint unsigned limit = env.edge_count + 2 * INTERVAL;
    longint unsigned sync_edge;
    longint unsigned response_edge;
    int first = round * NUM_DOMAINS;
    int pending = NUM_DOMAINS;
    foreach (requests[t]) requests[t] = null;

    // the block's Delay_Req of every context
    while (pending != 0) begin
      run_edges(1);
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        while (requests_seen[t] < env.pcs_tx_mon[t].frames.size()) begin
          fz_xgmii_frame left = env.pcs_tx_mon[t].frames[requests_seen[t]];
          fz_bytes_t body = left.data;
          fz_parsed parsed;
          bit request_ok;
          requests_seen[t]++;
          repeat (4) void'(body.pop_back());
          parsed = parse_frame(body);
          request_ok = parsed.is_ptp && parsed.ptp.msg_type == MSG_DELAY_REQ &&
              parsed.ptp.domain == DOMAIN_BASE + 8'(t) && requests[t] == null;
          env.checks.check(request_ok, $sformatf(
                           "round %0d: port %0d sends one Delay_Req of domain %0d (edge %0d: %s)",
                           round,
                           t,
                           DOMAIN_BASE + t,
                           left.start_cycle,
                           parsed.describe()
                           ));
          if (requests[t] == null) pending--;
          requests[t] = left;
        end
      end
      if (env.edge_count > limit) begin
        env.checks.check(0, $sformatf(
                         "round %0d: %0d Delay_Reqs missing at edge %0d", round, pending, limit));
        return;
      end
    end

    // the window estimate takes t3 of a rate time base at a rate word of zero
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      if (is_step(t)) continue;
      env.checks.check(requests[t].start_cycle > rates_cleared_edge, $sformatf(
                       "round %0d: Delay_Req of port %0d at edge %0d, after the rate word is zero again at edge %0d",
                       round,
                       t,
                       requests[t].start_cycle,
                       rates_cleared_edge
                       ));
    end

    // masters placed, Syncs, then the Delay_Resps in the round's order
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      placed_ns[round][t] = offset_of(round, t);
      place(t, placed_ns[round][t], env.edge_count - 2);
    end
    sync_edge = env.edge_count + SYNC_LEAD;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      masters[t].delay_ms_ns = delay_ms[t];
      masters[t].send_sync(env.rx_gen[t], sync_edge);
      planned_syncs[t].push_back(sync_edge);
    end
    response_edge = sync_edge + RESPONSE_LEAD;
    for (int k = 0; k < NUM_DOMAINS; k++) begin
      int t = (round + k) % NUM_DOMAINS;
      longint unsigned start = response_edge + RESPONSE_GAP * k;
      round_order[round][k] = t;
      masters[t].delay_sm_ns = delay_sm[t];
      masters[t].response_cycles = int'(start - requests[t].start_cycle);
      env.checks.check(masters[t].answer(env.rx_gen[t], requests[t].data, requests[t].start_cycle),
                       $sformatf("round %0d: master %0d answers its Delay_Req", round, t));
      planned_responses[t].push_back(start);
    end

    // until every measurement of the round has been handed over and its command answered
    limit = response_edge + 4_000;
    while (handovers.size() < first + NUM_DOMAINS || answer_cycles.size() < first + NUM_DOMAINS) begin
      run_edges(1);
      if (env.edge_count > limit) begin
        env.checks.check(0, $sformatf(
                         "round %0d: %0d hand-overs and %0d answers by edge %0d, %0d each expected",
                         round,
                         handovers.size() - first,
                         answer_cycles.size() - first,
                         limit,
                         NUM_DOMAINS
                         ));
        break;
      end
    end
    run_edges(64);
    check_boundary(round);
    check_ports(round);
  endtask

  // hand-over order, ready low while the datapath works, and a waiting measurement taken as soon
  // as it is idle
  function automatic void check_boundary(int round);
    int first = round * NUM_DOMAINS;
    int waited = 0;
    longint window_start[$];
    longint window_end[$];
    string offsets = "";
    window_start.delete();
    window_end.delete();
    if (handovers.size() < first + NUM_DOMAINS) return;
    for (int k = 0; k < NUM_DOMAINS; k++) begin
      int tb = handed_tb[first+k];
      longint t = handovers[first+k];
      bit step = is_step(tb);
      string kind = step ? "step" : "rate command";
      longint command_at = t + (step ? STEP_COMMAND : RATE_COMMAND);
      longint last_low = command_at + 1 + ANSWER_WAIT;
      longint rose = -1;
      int found = -1;
      int answered = -1;
      int high = 0;
      int offered = 0;
      bit command_ok;
      env.checks.check(tb == round_order[round][k], $sformatf(
                       "round %0d: hand-over %0d in cycle %0d is of time base %0d, %0d expected",
                       round,
                       k,
                       t,
                       tb,
                       round_order[round][k]
                       ));

      // command and answer
      foreach (command_cycles[i]) if (command_cycles[i] == command_at) found = i;
      foreach (answer_cycles[i]) if (answer_cycles[i] == command_at + 1) answered = i;
      command_ok = found >= 0;
      if (command_ok) begin
        fz_servo_cmd_t command = command_values[found];
        command_ok = command.tb == tb && command.step == step && command.rate == !step && !command.slew;
      end
      env.checks.check(command_ok, $sformatf(
                       "round %0d: %s of time base %0d presented in cycle t + %0d",
                       round,
                       kind,
                       tb,
                       command_at - t
                       ));
      env.checks.check(answered >= 0 && !answer_dropped[answered], $sformatf(
                       "round %0d: %s of time base %0d answered as done in cycle t + %0d",
                       round,
                       kind,
                       tb,
                       command_at + 1 - t
                       ));

      // ready through the work, and whether a measurement was offered in every cycle of it
      for (longint c = t + 1; c <= last_low; c++) begin
        if (!traced(c) || ready_trace[c-trace_base]) high++;
        if (traced(c) && valid_trace[c-trace_base]) offered++;
      end
      env.checks.check(high == 0, $sformatf(
                       "round %0d: o_meas_ready low in cycles t + 1 to t + %0d after the hand-over of time base %0d in cycle %0d, high in %0d",
                       round,
                       last_low - t,
                       tb,
                       t,
                       high
                       ));

      // a measurement waiting in the last working cycle is taken in the next
      if (traced(last_low) && valid_trace[last_low-trace_base]) begin
        bit taken = 0;
        foreach (handovers[i]) if (handovers[i] == last_low + 1) taken = 1;
        env.checks.check(taken, $sformatf(
                         "round %0d: measurement waiting behind the %s of time base %0d handed over in cycle t + %0d",
                         round,
                         kind,
                         tb,
                         last_low + 1 - t
                         ));
        waiting_taken++;
      end
      if (offered == last_low - t) begin
        if (step) full_step_windows++;
        else full_rate_windows++;
      end
      for (longint c = t + 1; traced(c) && rose < 0; c++) if (ready_trace[c-trace_base]) rose = c;
      offsets = {offsets, $sformatf(" %0d:t+%0d", tb, rose - t)};
      window_start.push_back(t + 1);
      window_end.push_back(last_low);
    end

    // cycles in which a measurement waited at a working servo
    for (longint c = window_start[0]; c <= window_end[NUM_DOMAINS-1]; c++) begin
      int working = -1;
      bit waiting = traced(c) && valid_trace[c-trace_base] && !ready_trace[c-trace_base];
      foreach (window_start[i]) begin
        if (c >= window_start[i] && c <= window_end[i]) working = handed_tb[first+i];
      end
      if (waiting && working >= 0) begin
        waited++;
        if (is_step(working)) waited_behind_step++;
        else waited_behind_rate++;
      end
    end
    env.checks.note($sformatf(
                    "round %0d: hand-overs in cycles %0d %0d %0d %0d, ready again at%s, %0d cycles waited",
                    round,
                    handovers[first],
                    handovers[first+1],
                    handovers[first+2],
                    handovers[first+3],
                    offsets,
                    waited
                    ));
    env.checks.check(
        waited > 0, $sformatf(
        "round %0d: %0d cycles in which a measurement waited at the working servo", round, waited));
  endfunction

  // step epochs, STEPPED bits, time after each step and rate of each time base
  task automatic check_ports(int round);
    snapshot_t first_snap;
    snapshot_t second_snap;
    logic [15:0] addresses[$];
    logic [31:0] values[$];
    logic [31:0] irq_status;
    logic [31:0] tb_status;
    logic [31:0] rate_command = 0;

    take_snapshot(first_snap);
    run_edges(SNAPSHOT_GAP);
    take_snapshot(second_snap);

    for (int t = 0; t < NUM_DOMAINS; t++) begin
      s128_t moved = (s128_t'(second_snap.dom[t]) - s128_t'(second_snap.free_time)) -
          (s128_t'(first_snap.dom[t]) - s128_t'(first_snap.free_time));
      s128_t theta = 0;
      logic signed [31:0] rate = 0;
      if (!is_step(t)) begin
        theta = window_theta(round, t);
        rate  = pi_rate(theta, RATE_GAIN, INTERVAL_LOG2);
      end
      env.checks.check(moved == s128_t'(rate) * s128_t'(second_snap.n - first_snap.n), $sformatf(
                       "round %0d: time base %0d moved %0d against the free-running time in %0d cycles, rate word %0d expected for theta %0.1f ns",
                       round,
                       t,
                       moved,
                       second_snap.n - first_snap.n,
                       rate,
                       real'(theta) / 131072.0
                       ));
      if (is_step(t)) begin
        real residual = real'(first_snap.dom[t]) / 4294967296.0 - master_at(t, first_snap.n);
        real expected = -(delay_ms[t] - delay_sm[t]) / 2.0;
        real miss = residual > expected ? residual - expected : expected - residual;
        if (miss > worst_residual) worst_residual = miss;
        env.checks.check(residual - expected <= TOLERANCE_NS && expected - residual <= TOLERANCE_NS,
                         $sformatf(
                         "round %0d: time base %0d placed %0.1f ns from its master is %0.6f ns from it after the step, %0.6f ns expected",
                         round,
                         t,
                         placed_ns[round][t],
                         residual,
                         expected
                         ));
      end else begin
        rate_command[8+t] = 1'b1;
      end
    end

    // step epochs, one per round of the stepping time bases
    addresses.delete();
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      addresses.push_back(tb_reg(t, TB_EPOCH_LO));
      addresses.push_back(tb_reg(t, TB_EPOCH_HI));
    end
    addresses.push_back(REG_IRQ_STATUS);
    addresses.push_back(REG_TB_STATUS);
    read_registers(addresses, values);
    if (values.size() != addresses.size()) return;
    irq_status = values[2*NUM_DOMAINS];
    tb_status  = values[2*NUM_DOMAINS+1];
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      logic [63:0] epoch = {values[2*t+1], values[2*t]};
      logic [63:0] expected = is_step(t) ? 64'(round + 1) : 64'd0;
      env.checks.check(
          epoch == expected, $sformatf(
          "round %0d: TB_EPOCH of time base %0d reads %0d, %0d expected", round, t, epoch, expected
          ));
      env.checks.check(tb_status[9+2*t-:2] == expected[1:0], $sformatf(
                       "round %0d: TB_STATUS epoch bits of time base %0d", round, t));
    end
    env.checks.check(
        irq_status[27:24] == STEP_MASK, $sformatf(
        "round %0d: IRQ_STATUS STEPPED bits %b, %b expected", round, irq_status[27:24], STEP_MASK));
    env.checks.check(irq_status[23:12] == 0 && irq_status[6] == 1'b0, $sformatf(
                     "round %0d: IRQ_STATUS %08h shows no lock, holdover or dropped servo command",
                     round,
                     irq_status
                     ));
    env.checks.check(tb_status[7:0] == 0, $sformatf(
                     "round %0d: TB_STATUS %08h shows no lock and no holdover", round, tb_status));

    // STEPPED cleared and the rate words written back to zero for the next round
    env.host.write(REG_IRQ_STATUS, 32'h0F00_0000);
    env.host.write(REG_TB_COMMAND, rate_command);
    run_until_idle(2_000);
    rates_cleared_edge = env.edge_count + 11;
  endtask

  task automatic run_test();
    logic [15:0] addresses[$];
    logic [31:0] values[$];
    int responses_traced = 0;
    string trapped = "";
    harness_setup("tb_servo_busy");
    if (NUM_PORTS < NUM_DOMAINS)
      $fatal(1, "tb_servo_busy: needs %0d ports, the block has %0d", NUM_DOMAINS, NUM_PORTS);
    watchdog_edges = RESET_DRAIN_CYCLES + 64'(ROUNDS + 4) * INTERVAL;
    setup();
    servo_log_path = {outdir, "/tb_servo_busy_servo.log"};
    servo_log = $fopen(servo_log_path, "w");
    if (servo_log == 0) $fatal(1, "tb_servo_busy: cannot open %s", servo_log_path);
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      writer.servo(t, cfg.tb[t]);
      log_servo_config(t);
    end
    run_until_idle(40_000);
    wait_reset_drain();
    env.time_checker.domains_follow_free = 0;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.ctx[t][t].role = ROLE_SLAVE;
      env.host.write(ctx_reg(t, t, 16'h00), ROLE_SLAVE);
    end

    for (int round = 0; round < ROUNDS; round++) run_round(round);
    run_until_idle(20_000);

    // every hand-over belongs to a round, and every command was taken
    env.checks.check(
        handovers.size() == ROUNDS * NUM_DOMAINS && command_cycles.size() == ROUNDS * NUM_DOMAINS,
        $sformatf(
        "%0d hand-overs and %0d servo commands, %0d each expected",
        handovers.size(),
        command_cycles.size(),
        ROUNDS * NUM_DOMAINS
        ));
    env.checks.note($sformatf(
                    "%0d cycles waited behind a step and %0d behind a rate command, %0d steps and %0d rate commands waited through, %0d waiting measurements taken, residuals within %0.3g ns of the asymmetry's",
                    waited_behind_step,
                    waited_behind_rate,
                    full_step_windows,
                    full_rate_windows,
                    waiting_taken,
                    worst_residual
                    ));
    env.checks.check(waited_behind_step > 0 && waited_behind_rate > 0, $sformatf(
                     "measurements waited behind a step (%0d cycles) and behind a rate command (%0d cycles)",
                     waited_behind_step,
                     waited_behind_rate
                     ));
    // a measurement was offered in every cycle of the work of some step and of some rate command
    env.checks.check(full_step_windows > 0 && full_rate_windows > 0, $sformatf(
                     "a measurement waited through the whole work of %0d steps and %0d rate commands",
                     full_step_windows,
                     full_rate_windows
                     ));
    addresses = '{global_counter(GCNT_SERVO_CMD_DROPPED), global_counter(GCNT_EPOCH_DISCARD)};
    read_registers(addresses, values);
    if (values.size() == 2)
      env.checks.check(
          values[0] == 0 && values[1] == 0, $sformatf(
          "SERVO_CMD_DROPPED reads %0d and EPOCH_DISCARD %0d, 0 expected", values[0], values[1]));

    // Syncs and Delay_Resps on their planned edges, Delay_Resps trapped in each round's order
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      bit started[longint unsigned];
      int misplaced = 0;
      started.delete();
      foreach (env.rx_in_mon[t].frames[i]) started[env.rx_in_mon[t].frames[i].start_cycle] = 1;
      foreach (planned_syncs[t][i]) if (!started.exists(planned_syncs[t][i])) misplaced++;
      foreach (planned_responses[t][i]) if (!started.exists(planned_responses[t][i])) misplaced++;
      env.checks.check(misplaced == 0, $sformatf(
                       "port %0d: %0d Syncs and Delay_Resps off their planned edge", t, misplaced));
    end
    foreach (env.cpu_in.sent[i]) begin
      fz_bytes_t data = env.cpu_in.sent[i].data;
      fz_parsed parsed = parse_frame(data);
      int round = responses_traced / NUM_DOMAINS;
      if (!parsed.is_ptp || parsed.ptp.msg_type != MSG_DELAY_RESP) continue;
      env.checks.check(
          round < ROUNDS && env.cpu_in.sent[i].port == round_order[round][responses_traced % NUM_DOMAINS],
          $sformatf(
          "Delay_Resp %0d trapped from port %0d at edge %0d",
          responses_traced,
          env.cpu_in.sent[i].port,
          env.cpu_in.sent[i].first_cycle
          ));
      trapped = {trapped, $sformatf(" %0d", env.cpu_in.sent[i].first_cycle)};
      responses_traced++;
      if (responses_traced % NUM_DOMAINS == 0) begin
        env.checks.note($sformatf("round %0d: Delay_Resps trapped at edges%s", round, trapped));
        trapped = "";
      end
    end
    env.checks.check(responses_traced == ROUNDS * NUM_DOMAINS, $sformatf(
                     "%0d Delay_Resps trapped", responses_traced));

    servo_compare();
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
