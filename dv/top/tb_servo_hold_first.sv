module tb_servo_hold_first;

  `include "fz_tb_harness.svh"
  `include "tb_servo_bench.svh"

  localparam int TB_A = TB;
  localparam int TB_B = 1;
  localparam logic [7:0] DOMAIN_B = 8'd1;
  localparam int HOLD_TIMEOUT = 4400;
  localparam int PHASE_A = 1000;
  localparam int PHASE_B = 3048;
  localparam int SYNC_DELAY = 800;
  localparam int QUEUE_AHEAD = 100;
  localparam int LAUNCH_MARGIN = 300;
  localparam int SETTLE = 300;
  localparam int HANDOVER_LIMIT = 2_000;
  localparam real LINK_NS = 5_000.0;
  localparam real A_AHEAD_NS = 40.0;
  localparam real B_AHEAD_NS = 100_000.0;
  localparam real JUMP_NS = 20_000.0;
  localparam int RESTART = 6;
  localparam int SERVE_TO_RATE = 3;
  localparam int SERVE_TO_IDLE = 17;
  localparam int STEP_COMMAND = 12;
  localparam int RATE_COMMAND = 20;

  // The time unit answers a command in the cycle after it (Time bases, Commands). The holdover
  // rate command in s + 3 and the idle datapath in s + 17 place the idle cycle 13 cycles after the
  // answer.
  localparam int ANSWER_TO_IDLE = SERVE_TO_IDLE - SERVE_TO_RATE - 1;
  localparam int STEP_TO_IDLE = STEP_COMMAND + 1 + ANSWER_TO_IDLE;
  localparam int IDLE_BEFORE = RATE_COMMAND + 1 + ANSWER_TO_IDLE;

  // Residual of B after a step, against the master's clock. The links are symmetric, t2 and t3
  // are truncated to 2^-16 ns by the block, t1 and t4 rounded to the nearest 2^-16 ns by the
  // master, and the master's time is rounded once more here. The step, theta and the snapshot are
  // exact.
  localparam real UNIT_NS = 1.0 / 65536.0;
  localparam real TOLERANCE_NS = (2.0 * UNIT_NS + UNIT_NS) / 2.0 + UNIT_NS / 2.0 + 1.0e-6;

  localparam int STATUS_HOLDOVER_BIT = 4;
  localparam int IRQ_HOLDOVER_BIT = 20;
  localparam int IRQ_STEPPED_BIT = 24;
  localparam int OTHER_TRIALS = 6;
  localparam int OTHER_OFFSETS[OTHER_TRIALS] = '{-2, -1, 0, 1, 2, 3};
  localparam int OWN_TRIALS = 6;
  localparam int OWN_OFFSETS[OWN_TRIALS] = '{-2, -1, 0, 1, 2, 3};

  fz_master master_b;
  fz_xgmii_gen scratch;
  longint unsigned requests_a[$];
  longint unsigned requests_b[$];
  longint unsigned planned_edges[$];
  bit planned_other[$];
  longint unsigned planned_sent[$];
  int placement_faults;
  longint latency_a;
  longint latency_b;
  logic [63:0] epoch_b;
  real worst_residual;

  // trials by class, index 1 for B and 0 for A
  int served_valid[2];
  int working_valid[2];
  int taken_before[2];
  int waits_seen[2];

  // servo boundary, in the edge numbering of the input generators
  longint probe_edge;
  int valid_tb_at[longint];
  bit valid_ready_at[longint];
  longint taken_edges[$];
  int taken_tbs[$];
  longint rate_edges[NUM_DOMAINS][$];
  longint step_edges[NUM_DOMAINS][$];
  longint done_edges[$];

  always @(posedge clk) begin
    if (env_running) begin
      automatic longint here = probe_edge;
      probe_edge++;
      if (rst_n === 1'b1 && env.first_release() != 0) begin
        if (dut.u_servo.i_meas_valid === 1'b1) begin
          valid_tb_at[here] = int'(dut.u_servo.i_meas.tb);
          valid_ready_at[here] = dut.u_servo.o_meas_ready === 1'b1;
          if (dut.u_servo.o_meas_ready === 1'b1) begin
            taken_edges.push_back(here);
            taken_tbs.push_back(int'(dut.u_servo.i_meas.tb));
          end
        end
        if (dut.u_phc.i_servo_cmd.valid === 1'b1 && dut.u_phc.i_servo_cmd.rate === 1'b1)
          rate_edges[dut.u_phc.i_servo_cmd.tb].push_back(here);
        if (dut.u_phc.i_servo_cmd.valid === 1'b1 && dut.u_phc.i_servo_cmd.step === 1'b1)
          step_edges[dut.u_phc.i_servo_cmd.tb].push_back(here);
        if (dut.u_phc.o_servo_cmd_done === 1'b1) done_edges.push_back(here);
      end
    end
  end

  // stimulus

  function automatic void move_scratch();
    while (scratch.queue.size() != 0) push_in_order(env.rx_gen[PORT], scratch.queue.pop_front());
  endfunction

  // the Sync completes the exchange, so its context must hold a complete Delay_Req half that the
  // next launch does not replace first
  function automatic void send_planned(longint unsigned edge_number, bit other);
    longint unsigned last = 0;
    bit placed;
    if (other && requests_b.size() != 0) last = requests_b[$];
    if (!other && requests_a.size() != 0) last = requests_a[$];
    placed = last != 0 && edge_number >= last + SYNC_DELAY && edge_number + LAUNCH_MARGIN <= last + INTERVAL;
    if (!placed) begin
      placement_faults++;
      env.checks.check(0, $sformatf(
                       "Sync of time base %0d at edge %0d lies %0d edges after its Delay_Req",
                       other ? TB_B : TB_A,
                       edge_number,
                       edge_number - last
                       ));
    end
    if (other) master_b.send_sync(scratch, edge_number);
    else master.send_sync(scratch, edge_number);
    move_scratch();
    planned_sent.push_back(edge_number);
  endfunction

  function automatic void plan_sync(longint unsigned edge_number, bit other);
    planned_edges.push_back(edge_number);
    planned_other.push_back(other);
  endfunction

  task automatic advance(longint unsigned count);
    repeat (count) begin
      run_edges(1);
      while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) begin
        fz_xgmii_frame request = env.pcs_tx_mon[PORT].frames[tx_seen];
        tx_seen++;
        if (master.answer(scratch, request.data, request.start_cycle))
          requests_a.push_back(request.start_cycle);
        else if (master_b.answer(scratch, request.data, request.start_cycle))
          requests_b.push_back(request.start_cycle);
        move_scratch();
      end
      while (planned_edges.size() != 0 && env.edge_count + QUEUE_AHEAD >= planned_edges[0]) begin
        send_planned(planned_edges.pop_front(), planned_other.pop_front());
      end
    end
  endtask

  task automatic wait_request(bit other, output longint unsigned departure);
    int known = other ? requests_b.size() : requests_a.size();
    while ((other ? requests_b.size() : requests_a.size()) == known) advance(1);
    departure = other ? requests_b[$] : requests_a[$];
  endtask

  task automatic wait_taken(int tb, longint after, output longint edge_number);
    longint start = probe_edge;
    edge_number = -1;
    while (edge_number < 0 && probe_edge < start + HANDOVER_LIMIT) begin
      advance(1);
      foreach (taken_edges[i])
      if (taken_tbs[i] == tb && taken_edges[i] > after) edge_number = taken_edges[i];
    end
    env.checks.check(edge_number >= 0, $sformatf(
                     "measurement of time base %0d handed over within %0d edges", tb, HANDOVER_LIMIT
                     ));
  endtask

  task automatic advance_to(longint edge_number);
    while (probe_edge < edge_number) advance(1);
  endtask

  // registers

  task automatic wait_host();
    while (!env.host.idle()) advance(1);
  endtask

  task automatic write_now(logic [15:0] address, logic [31:0] data);
    env.host.write(address, data);
    wait_host();
  endtask

  task automatic read_now(logic [15:0] address, output logic [31:0] value);
    int first;
    wait_host();
    first = env.host.done.size();
    env.host.read(address);
    wait_host();
    value = env.host.done[first].rdata;
    if (env.host.done[first].resp !== 2'b00)
      env.checks.check(0, $sformatf("read of %04h answered %0d", address, env.host.done[first].resp
                       ));
  endtask

  task automatic read_epoch(int tb, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    read_now(tb_reg(tb, TB_EPOCH_LO), low);
    read_now(tb_reg(tb, TB_EPOCH_HI), high);
    value = {high, low};
  endtask

  // The master's time that B must show in bus cycle n. A Sync whose start the block samples at
  // edge e is on the shim's input in cycle e - R - 1 and is timestamped with the bus of the cycle
  // before.
  function automatic real master_at(longint n);
    longint unsigned edge_number = 64'(n + env.last_reset_edge + 2);
    return real'(master_b.clock.amount_at(real'(edge_number) * 3.2)) / 65536.0;
  endfunction

  // snapshot of F and D_B, with the cycle of the snapshot from F(n) = floor((n - 4) 2^36 / 5)
  task automatic snapshot_residual(output real residual);
    logic [31:0] words[8];
    fz_time_t free_time;
    fz_time_t domain_time;
    u128_t free;
    longint n;
    write_now(REG_TB_COMMAND, 32'h0001_0000);
    for (int i = 0; i < 4; i++) read_now(16'h0050 + 16'(4 * i), words[i]);
    for (int i = 0; i < 4; i++) read_now(tb_reg(TB_B, 16'h70 + 4 * i), words[4+i]);
    free_time.sec = {words[0][15:0], words[1]};
    free_time.ns = words[2][29:0];
    free_time.frac = words[3];
    domain_time.sec = {words[4][15:0], words[5]};
    domain_time.ns = words[6][29:0];
    domain_time.frac = words[7];
    free = time_total(free_time);
    n = longint'((free * 5 + (u128_t'(1) << 36) - 1) >> 36) + 4;
    env.checks.check(free_total(n) == free, $sformatf(
                     "snapshot free-running time %0d is F of cycle %0d", free, n));
    residual = real'(time_total(domain_time)) / 4294967296.0 - master_at(n);
  endtask

  function automatic void check_residual(string label, real residual);
    if (residual > worst_residual) worst_residual = residual;
    if (-residual > worst_residual) worst_residual = -residual;
    env.checks.check(residual <= TOLERANCE_NS && residual >= -TOLERANCE_NS, $sformatf(
                     "%s: time base %0d %0.6f ns from its master after the step, within %0.6f ns",
                     label,
                     TB_B,
                     residual,
                     TOLERANCE_NS
                     ));
  endfunction

  // configuration

  function automatic void log_config(int tb);
    fz_tb_cfg_t tb_cfg = cfg.tb[tb];
    $fwrite(servo_log, "config %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", tb,
            probe_cycle, tb_cfg.servo.window, tb_cfg.servo.interval_log2, tb_cfg.servo.kp,
            tb_cfg.servo.ki, tb_cfg.servo.gate, tb_cfg.servo.step_threshold,
            tb_cfg.servo.slew_threshold, tb_cfg.servo.lock_threshold, tb_cfg.servo.holdover_timeout,
            tb_cfg.servo_enable, tb_cfg.source_pps, tb_cfg.slew_bound);
  endfunction

  // a decision on every measurement and no slews. A takes every decision to the PI filter, and B
  // steps every offset from 5,000 ns up and never requests holdover
  function automatic void servo_fields(int tb, logic [7:0] domain, int step_threshold,
                                       int holdover_timeout);
    cfg.tb[tb].map_valid = 1;
    cfg.tb[tb].domain = domain;
    cfg.tb[tb].source_port = PORT;
    cfg.tb[tb].servo_enable = 1;
    cfg.tb[tb].source_pps = 0;
    cfg.tb[tb].servo.window = 7'd1;
    cfg.tb[tb].servo.gate = 0;
    cfg.tb[tb].servo.step_threshold = step_threshold;
    cfg.tb[tb].servo.slew_threshold = 0;
    cfg.tb[tb].servo.holdover_timeout = holdover_timeout;
  endfunction

  function automatic void slave_context(int tb, int phase, fz_master parent);
    cfg.ctx[PORT][tb].role = ROLE_DISABLED;
    cfg.ctx[PORT][tb].sync_interval = INTERVAL;
    cfg.ctx[PORT][tb].sync_phase = phase;
    cfg.ctx[PORT][tb].delay_req_interval = INTERVAL;
    cfg.ctx[PORT][tb].parent = {parent.clock_id, parent.port_num};
  endfunction

  function automatic void setup();
    master = new();
    master.domain = DOMAIN;
    master.two_step = 0;
    master.delay_ms_ns = LINK_NS;
    master.delay_sm_ns = LINK_NS;
    master_b = new();
    master_b.domain = DOMAIN_B;
    master_b.two_step = 0;
    master_b.clock_id = 64'h0050_C2FF_FE12_3402;
    master_b.delay_ms_ns = LINK_NS;
    master_b.delay_sm_ns = LINK_NS;
    scratch = new();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.port[PORT].enable = 1;
    cfg.port[PORT].template_hdr.src_mac = 48'h0200_00AA_BB01;
    servo_fields(TB_A, DOMAIN, 0, HOLD_TIMEOUT);
    servo_fields(TB_B, DOMAIN_B, 5000, 0);
    slave_context(TB_A, PHASE_A, master);
    slave_context(TB_B, PHASE_B, master_b);
  endfunction

  // a handover that found the servo idle, the first cycle of its valid
  function automatic longint calibrated(longint taken, longint unsigned sync_edge, int tb);
    env.checks.check(!valid_tb_at.exists(taken - 1), $sformatf(
                     "time base %0d: calibration measurement taken in its first valid cycle", tb));
    return taken - longint'(sync_edge);
  endfunction

  task automatic calibrate();
    longint unsigned departure;
    longint taken;
    logic [31:0] irq;
    real residual;
    write_now(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // A's first PI update gives the first rate command, from which its holdover count can run
    wait_request(0, departure);
    plan_sync(departure + SYNC_DELAY, 0);
    wait_taken(TB_A, 0, taken);
    latency_a = calibrated(taken, departure + SYNC_DELAY, TB_A);
    wait_request(1, departure);
    plan_sync(departure + SYNC_DELAY, 1);
    wait_taken(TB_B, 0, taken);
    latency_b = calibrated(taken, departure + SYNC_DELAY, TB_B);
    advance(SETTLE);

    // B's first step, to the master placed B_AHEAD_NS ahead of it
    read_now(REG_IRQ_STATUS, irq);
    read_epoch(TB_B, epoch_b);
    snapshot_residual(residual);
    env.checks.note($sformatf(
                    "Sync to handover in %0d edges for time base %0d and %0d for %0d, %0d %0.6f ns from its master after the step",
                    latency_a,
                    TB_A,
                    latency_b,
                    TB_B,
                    TB_B,
                    residual
                    ));
    env.checks.check(
        irq[IRQ_STEPPED_BIT+:NUM_DOMAINS] == 4'(1 << TB_B), $sformatf(
        "first exchange of time base %0d: IRQ_STATUS %08h has its STEPPED bit alone", TB_B, irq));
    env.checks.check(epoch_b == 1, $sformatf(
                     "first exchange of time base %0d: TB_EPOCH %0d, 1 expected", TB_B, epoch_b));
    check_residual("first exchange", residual);
  endtask

  function automatic string cycles_after(longint edges[$], longint origin);
    string text = "";
    foreach (edges[i]) text = {text, $sformatf(" %0d", edges[i] - origin)};
    return edges.size() == 0 ? " none" : text;
  endfunction

  function automatic bit same_cycles(longint seen[$], longint expected[$]);
    if (seen.size() != expected.size()) return 0;
    foreach (seen[i]) if (seen[i] != expected[i]) return 0;
    return 1;
  endfunction

  // A's measurement restarts its holdover count, and a Sync of B (other) or of A itself is planned
  // so that its measurement becomes valid offset cycles after A's request cycle. The expectation
  // follows from the cycle in which the measurement was seen valid, not from the plan.
  task automatic trial(bit other, int offset, int index);
    longint unsigned departure;
    longint start;
    longint request;
    longint valid_from = -1;
    longint serve = -1;
    longint handover;
    int tb = other ? TB_B : TB_A;
    bit early;
    bit holdover;
    int busy_before = 0;
    int waits = 0;
    longint taken[$];
    longint rates[$];
    longint expected_rates[$];
    longint commands[$];
    longint steps[$];
    string outcome;
    string rates_text;
    string expected_text;
    string taken_text;
    logic [31:0] status;
    logic [31:0] irq;
    logic [63:0] epoch;
    real residual;
    string label = $sformatf("%s trial %0d (offset %0d)", other ? "other" : "own", index, offset);

    // jumps of growing size and alternating sign, so that B steps even if an earlier exchange was lost
    if (other)
      master_b.clock.offset_ns += real'(index + 1) * (((index + seed) % 2 == 0) ? JUMP_NS : -JUMP_NS);
    wait_request(0, departure);
    plan_sync(departure + SYNC_DELAY, 0);
    wait_taken(TB_A, longint'(departure), start);
    if (start < 0) return;
    request = start + RESTART + HOLD_TIMEOUT;
    plan_sync(request - (other ? latency_b : latency_a) + offset, other);

    // the measurement has ended any holdover of A
    advance(50);
    write_now(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    read_now(REG_TB_STATUS, status);
    env.checks.check(!status[STATUS_HOLDOVER_BIT+TB_A], $sformatf(
                     "%s: TB_STATUS %08h without holdover after the measurement of time base %0d",
                     label,
                     status,
                     TB_A
                     ));
    advance_to(request + SETTLE);
    read_now(REG_IRQ_STATUS, irq);
    read_now(REG_TB_STATUS, status);

    // class of the trial from the first valid cycle of its measurement
    for (longint c = start + 1; c < request + SETTLE && valid_from < 0; c++)
      if (valid_tb_at.exists(c) && valid_tb_at[c] == tb) valid_from = c;
    env.checks.check(valid_from >= 0, $sformatf(
                     "%s: measurement of time base %0d valid at the servo by %0d edges after the request",
                     label,
                     tb,
                     SETTLE
                     ));
    if (valid_from < 0) return;
    early = valid_from < request;
    holdover = other || !early;

    // expected serve and handover cycles (Servo, Holdover and Timeline)
    if (!early) serve = request;
    else if (other) serve = valid_from + STEP_TO_IDLE;
    handover = valid_from;
    if (!early && valid_from < serve + SERVE_TO_IDLE) handover = serve + SERVE_TO_IDLE;
    if (holdover) expected_rates.push_back(serve + SERVE_TO_RATE);
    if (!other) expected_rates.push_back(handover + RATE_COMMAND);

    // an idle datapath ahead of the request and of the measurement
    foreach (taken_edges[i])
      if (taken_edges[i] >= request - IDLE_BEFORE && taken_edges[i] < request &&
          taken_edges[i] < valid_from)
        busy_before++;
    env.checks.check(busy_before == 0, $sformatf(
                     "%s: no measurement handed over in the %0d cycles before the request, %0d seen",
                     label,
                     IDLE_BEFORE,
                     busy_before
                     ));

    // boundary of the servo and the time unit
    foreach (taken_edges[i])
      if (taken_tbs[i] == tb && taken_edges[i] > start) taken.push_back(taken_edges[i]);
    commands = rate_edges[TB_A];
    foreach (commands[i])
      if (commands[i] >= request - IDLE_BEFORE && commands[i] < request + SETTLE)
        rates.push_back(commands[i]);
    for (longint c = valid_from; c < valid_from + SETTLE; c++)
      if (valid_tb_at.exists(c) && valid_tb_at[c] == tb && !valid_ready_at[c]) waits++;
    rates_text = cycles_after(rates, request);
    expected_text = cycles_after(expected_rates, request);
    taken_text = cycles_after(taken, request);
    env.checks.check(same_cycles(rates, expected_rates), $sformatf(
                     "%s: rate commands of time base %0d in cycles%s after the request,%s expected",
                     label,
                     TB_A,
                     rates_text,
                     expected_text
                     ));
    if (holdover) begin
      foreach (taken_edges[i]) begin
        if (taken_edges[i] == serve)
          env.checks.check(
              0, $sformatf(
              "%s: measurement of time base %0d taken in the serve cycle", label, taken_tbs[i]));
      end
      if (valid_tb_at.exists(serve))
        env.checks.check(!valid_ready_at[serve], $sformatf(
                         "%s: o_meas_ready low in the serve cycle", label));
    end
    env.checks.check(taken.size() == 1 && taken[0] == handover, $sformatf(
                     "%s: measurement of time base %0d handed over in cycles%s after the request, once in %0d expected",
                     label,
                     tb,
                     taken_text,
                     handover - request
                     ));
    env.checks.check(waits == handover - valid_from, $sformatf(
                     "%s: measurement valid and not ready in %0d cycles, %0d expected",
                     label,
                     waits,
                     handover - valid_from
                     ));
    if (other) begin
      longint step_at = taken.size() != 0 ? taken[0] + STEP_COMMAND : handover + STEP_COMMAND;
      bit stepped = 0;
      bit answered = 0;
      steps = step_edges[TB_B];
      foreach (steps[i]) if (steps[i] == step_at) stepped = 1;
      foreach (done_edges[i]) if (done_edges[i] == step_at + 1) answered = 1;
      env.checks.check(stepped && answered, $sformatf(
                       "%s: step of time base %0d presented in t + %0d and answered as done in t + %0d",
                       label,
                       TB_B,
                       STEP_COMMAND,
                       STEP_COMMAND + 1
                       ));
    end

    // trial classes, and the waits of the specification
    if (early) taken_before[other]++;
    else if (valid_from == serve) served_valid[other]++;
    else if (valid_from < serve + SERVE_TO_IDLE) working_valid[other]++;
    waits_seen[other] += waits;
    outcome = holdover ? $sformatf("served %0d after it", serve - request) : "request withdrawn";
    env.checks.note($sformatf(
                    "%s: request in cycle %0d, measurement valid from %0d after it, %s, handed over %0d after it, %0d cycles waited",
                    label,
                    request - env.last_reset_edge - 1,
                    valid_from - request,
                    outcome,
                    taken.size() != 0 ? taken[0] - request : 0,
                    waits
                    ));

    // registers
    if (holdover)
      env.checks.check(
          irq[IRQ_HOLDOVER_BIT+:NUM_DOMAINS] == 4'(1 << TB_A), $sformatf(
          "%s: IRQ_STATUS %08h has the HOLDOVER bit of time base %0d alone", label, irq, TB_A));
    else
      env.checks.check(irq[IRQ_HOLDOVER_BIT+:NUM_DOMAINS] == 0, $sformatf(
                       "%s: IRQ_STATUS %08h has no HOLDOVER bit", label, irq));
    if (other) begin
      env.checks.check(status[STATUS_HOLDOVER_BIT+TB_A], $sformatf(
                       "%s: TB_STATUS %08h shows time base %0d in holdover", label, status, TB_A));
      env.checks.check(
          irq[IRQ_STEPPED_BIT+:NUM_DOMAINS] == 4'(1 << TB_B), $sformatf(
          "%s: IRQ_STATUS %08h has the STEPPED bit of time base %0d alone", label, irq, TB_B));
      read_epoch(TB_B, epoch);
      env.checks.check(
          epoch == epoch_b + 1, $sformatf(
          "%s: TB_EPOCH of time base %0d %0d, %0d expected", label, TB_B, epoch, epoch_b + 1));
      epoch_b = epoch;
      snapshot_residual(residual);
      check_residual(label, residual);
    end else begin
      env.checks.check(!status[STATUS_HOLDOVER_BIT+TB_A], $sformatf(
                       "%s: TB_STATUS %08h shows time base %0d out of holdover after its measurement",
                       label,
                       status,
                       TB_A
                       ));
      env.checks.check(irq[IRQ_STEPPED_BIT+:NUM_DOMAINS] == 0, $sformatf(
                       "%s: IRQ_STATUS %08h has no STEPPED bit", label, irq));
    end
  endtask

  task automatic run_test();
    logic [63:0] epoch_a;
    harness_setup("tb_servo_hold_first");
    setup();
    servo_log_path = {outdir, "/tb_servo_hold_first_servo.log"};
    servo_log = $fopen(servo_log_path, "w");
    if (servo_log == 0) $fatal(1, "tb_servo_hold_first: cannot open %s", servo_log_path);
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    writer.servo(TB_A, cfg.tb[TB_A]);
    writer.servo(TB_B, cfg.tb[TB_B]);
    log_config(TB_A);
    log_config(TB_B);
    run_until_idle(40_000);
    wait_reset_drain();
    watchdog_edges = env.edge_count + 64'(4 + 2 * (OTHER_TRIALS + OWN_TRIALS)) * INTERVAL;

    // masters placed their lead ahead of the free-running time, in the convention of master_at
    env.time_checker.domains_follow_free = 0;
    master.clock.offset_ns = A_AHEAD_NS - 3.2 * real'(env.last_reset_edge + 6);
    master_b.clock.offset_ns = B_AHEAD_NS - 3.2 * real'(env.last_reset_edge + 6);
    env.host.write(ctx_reg(PORT, TB_A, 16'h00), ROLE_SLAVE);
    env.host.write(ctx_reg(PORT, TB_B, 16'h00), ROLE_SLAVE);

    calibrate();
    for (int k = 0; k < OTHER_TRIALS; k++) trial(1, OTHER_OFFSETS[k], k);
    for (int k = 0; k < OWN_TRIALS; k++) trial(0, OWN_OFFSETS[k], k);

    read_epoch(TB_A, epoch_a);
    env.checks.check(epoch_a == 0, $sformatf(
                     "TB_EPOCH of time base %0d %0d, rate commands alone expected", TB_A, epoch_a));
    env.checks.note($sformatf(
                    "trials with B: %0d handed over before the request, %0d valid in the serve cycle, %0d while the servo worked, %0d cycles waited",
                    taken_before[1],
                    served_valid[1],
                    working_valid[1],
                    waits_seen[1]
                    ));
    env.checks.note($sformatf(
                    "trials with A: %0d handed over before the request, %0d valid in the serve cycle, %0d while the servo worked, %0d cycles waited",
                    taken_before[0],
                    served_valid[0],
                    working_valid[0],
                    waits_seen[0]
                    ));
    env.checks.note(
        $sformatf(
        "time base %0d within %0.6f ns of its master after every step", TB_B, worst_residual));
    for (int other = 0; other < 2; other++)
      env.checks.check(
          taken_before[other] != 0 && served_valid[other] != 0 && working_valid[other] != 0,
          $sformatf(
          "trials with %s: a measurement handed over before the request, one valid in the serve cycle and one while the servo worked",
          other ? "another time base" : "the time base in holdover"
          ));
    begin
      int misplaced = 0;
      bit started[longint unsigned];
      foreach (env.rx_in_mon[PORT].frames[i])
      started[env.rx_in_mon[PORT].frames[i].start_cycle] = 1;
      foreach (planned_sent[i]) if (!started.exists(planned_sent[i])) misplaced++;
      env.checks.check(
          misplaced == 0 && placement_faults == 0 && planned_sent.size() == 2 + 2 * (OTHER_TRIALS + OWN_TRIALS),
          $sformatf(
          "%0d of %0d Syncs started on their planned edge",
          planned_sent.size() - misplaced,
          planned_sent.size()
          ));
    end
    advance(1_000);
    run_until_idle(20_000);
    servo_compare();
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
