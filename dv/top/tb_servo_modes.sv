`ifndef SERVO_MODES_TOP
`define SERVO_MODES_TOP tb_servo_modes
`endif

module `SERVO_MODES_TOP;

  `include "fz_tb_harness.svh"
  `include "tb_servo_bench.svh"

`ifndef SERVO_MODES_CASE
  `define SERVO_MODES_CASE 1
`endif

  localparam int CASE = `SERVO_MODES_CASE;
  localparam int CONVERGE = 64;
  localparam int SILENT_INTERVALS = 24;
  localparam real JUMP_NS = 20_000.0;
  localparam int PHASE_MEASUREMENTS = 48;
  localparam int IRQ_HOLDOVER_BIT = 20;
  localparam int STATUS_HOLDOVER_BIT = 4;
  localparam int TIME_CONSTANT_EXCHANGES = 57;

  // rate, slew and steps of the time base checked every cycle on the time bus: the offset O = D - F
  // grows by the rate word in force plus at most the slew bound, and the slew increments add up to
  // the commanded amount
  localparam u128_t HALF_MOD = TIME_MOD >> 1;
  bit rate_check_on;
  s128_t previous_offset;
  bit have_previous;
  logic signed [31:0] rate_now;
  logic signed [31:0] rate_next[longint unsigned];
  logic signed [63:0] slew_next[longint unsigned];
  longint unsigned step_cycles[longint unsigned];
  s128_t slew_commanded;
  s128_t slew_applied;
  bit slew_pending;
  longint unsigned slew_start;
  int slew_full_cycles;
  int rate_cycles_checked;
  int rate_faults;
  int slews_completed;
  longint unsigned watch_cycle;

  always @(posedge clk) begin
    if (env_running && rst_n && rate_check_on) begin
      automatic fz_servo_cmd_t command = dut.u_phc.i_servo_cmd;
      automatic
      u128_t
      offset_total = (time_total(
          time_bus_probe.dom[TB]
      ) + TIME_MOD - time_total(
          time_bus_probe.free_time
      )) % TIME_MOD;
      automatic
      s128_t
      offset = offset_total >= HALF_MOD ? s128_t'(offset_total) - s128_t'(TIME_MOD) : s128_t'(offset_total);
      watch_cycle++;

      // increment of the cycle before this one
      if (have_previous && !step_cycles.exists(watch_cycle - 1)) begin
        automatic s128_t increment = offset - previous_offset;
        automatic s128_t slew_part;
        if (rate_next.exists(watch_cycle - 1)) rate_now = rate_next[watch_cycle-1];

        // a new slew replaces the amount still pending
        if (slew_next.exists(watch_cycle - 1)) begin
          slew_pending = 1;
          slew_commanded = s128_t'(slew_next[watch_cycle-1]);
          slew_applied = 0;
          slew_start = watch_cycle - 1;
          slew_full_cycles = 0;
        end
        slew_part = increment - s128_t'(rate_now);
        rate_cycles_checked++;
        if (slew_part > s128_t'(cfg.tb[TB].slew_bound) || slew_part < -s128_t'(cfg.tb[TB].slew_bound)) begin
          rate_faults++;
          if (rate_faults <= 5)
            env.checks.check(0, $sformatf(
                             "cycle %0d: offset grew by %0d, rate word %0d, bound %0d",
                             watch_cycle - 1,
                             increment,
                             rate_now,
                             cfg.tb[TB].slew_bound
                             ));
        end
        if (slew_pending) begin
          slew_applied += slew_part;
          if (slew_part == s128_t'(cfg.tb[TB].slew_bound) || slew_part == -s128_t'(cfg.tb[TB].slew_bound))
            slew_full_cycles++;
          if (slew_applied == slew_commanded) begin
            slew_pending = 0;
            slews_completed++;
            env.checks.note($sformatf(
                            "slew of %0d (2^-32 ns) applied over %0d cycles, %0d at the bound",
                            slew_commanded,
                            watch_cycle - 1 - slew_start,
                            slew_full_cycles
                            ));
          end
        end else begin
          env.checks.check(
              slew_part == 0, $sformatf(
              "cycle %0d: offset moved %0d off the rate word %0d with no slew", watch_cycle - 1, slew_part, rate_now));
        end
      end else if (have_previous && rate_next.exists(watch_cycle - 1)) begin
        rate_now = rate_next[watch_cycle-1];
      end
      previous_offset = offset;
      have_previous   = 1;

      // commands take effect ten cycles after they are presented, software steps as well
      if (dut.u_phc.i_sw_cmd.step[TB] || dut.u_phc.i_sw_cmd.set_time[TB]) step_cycles[watch_cycle+10] = 1;
      if (command.valid && command.tb == TB) begin
        if (command.step) begin
          step_cycles[watch_cycle+10] = 1;
          if (command.rate) rate_next[watch_cycle+11] = command.rate_word;
        end else if (command.rate) begin
          rate_next[watch_cycle+10] = command.rate_word;
        end
        if (command.slew) slew_next[watch_cycle+10] = command.slew_value;
      end
    end
  end

  task automatic read_register(input logic [15:0] address, input int tag, output logic [31:0] value);
    value = '1;
    env.host.read(address, tag);
    run_until_idle(5_000);
    foreach (env.host.done[i])
      if (!env.host.done[i].op.write && env.host.done[i].op.tag == tag) value = env.host.done[i].rdata;
  endtask

  // the master neither sends Sync nor answers Delay_Req for a while
  task automatic silence(int intervals);
    longint unsigned silent_end = env.edge_count + 64'(intervals) * INTERVAL;
    while (env.edge_count < silent_end) begin
      run_edges(1);
      while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) tx_seen++;
    end
    next_sync_edge += 64'(intervals) * INTERVAL;
  endtask

  function automatic int commands_between(longint unsigned from_cycle, longint unsigned to_cycle, output int steps,
                                          output int slews, output int rates);
    steps = 0;
    slews = 0;
    rates = 0;
    foreach (commands_seen[i])
    if (commands_seen[i].tb == TB && command_edges[i] >= from_cycle && command_edges[i] < to_cycle) begin
      if (commands_seen[i].step) steps++;
      if (commands_seen[i].slew) slews++;
      if (commands_seen[i].rate) rates++;
    end
    return steps + slews + rates;
  endfunction

  // holdover: the master falls silent past the timeout, then returns, with its time jumped or not
  task automatic case_holdover(bit jump);
    longint unsigned silent_from;
    longint unsigned silent_to;
    int steps;
    int slews;
    int rates;
    logic [31:0] status;
    logic [31:0] irq;
    rate_check_on = 1;
    run_exchanges(CONVERGE, watchdog_edges - 1_000);
    read_register(REG_IRQ_STATUS, 10, irq);
    env.host.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    run_until_idle(5_000);

    // the command of the last measurement has left the servo 100 cycles later
    silent_from = probe_cycle;
    silence(SILENT_INTERVALS);
    silent_to = probe_cycle;
    read_register(REG_TB_STATUS, 11, status);
    read_register(REG_IRQ_STATUS, 12, irq);
    env.checks.check(status[STATUS_HOLDOVER_BIT+TB], $sformatf(
                     "TB_STATUS %08h shows holdover after %0d silent intervals", status, SILENT_INTERVALS));
    env.checks.check(irq[IRQ_HOLDOVER_BIT+TB], $sformatf("IRQ_STATUS %08h has the HOLDOVER bit", irq));
    void'(commands_between(silent_from + 100, silent_to, steps, slews, rates));
    env.checks.check(
        steps == 0 && slews == 0 && rates == 1, $sformatf(
        "silence: %0d steps, %0d slews, %0d rate commands, the holdover rate alone expected", steps, slews, rates));

    // back, the same time or jumped past the step threshold
    if (jump) master.clock.offset_ns += JUMP_NS;
    run_exchanges(CONVERGE + PHASE_MEASUREMENTS, watchdog_edges - 1_000);
    read_register(REG_TB_STATUS, 13, status);
    env.checks.check(!status[STATUS_HOLDOVER_BIT+TB], $sformatf("TB_STATUS %08h: holdover left", status));
    void'(commands_between(silent_to, probe_cycle, steps, slews, rates));
    // the window was cleared on entry, so the first decision on return steps or slews what is left
    if (jump) env.checks.check(steps == 1, $sformatf("return %0.0f ns off: %0d steps, 1 expected", JUMP_NS, steps));
    else
      env.checks.check(steps == 0 && slews >= 1, $sformatf(
                       "return: %0d steps and %0d slews, slews alone expected", steps, slews));
  endtask

  // software step through the shadow registers, placed between a Delay_Req and the Sync that follows
  task automatic software_step(bit neg, int ns);
    run_exchanges(meas_seen.size() + 1, watchdog_edges - 1_000, next_sync_edge - SYNC_AFTER_REQUEST + 1_000);
    env.host.write(tb_reg(TB, 16'h50), {neg, 31'd0});
    env.host.write(tb_reg(TB, 16'h54), 32'd0);
    env.host.write(tb_reg(TB, 16'h58), 32'(ns));
    env.host.write(tb_reg(TB, 16'h5C), 32'd0);
    env.host.write(REG_TB_COMMAND, 32'(1 << (4 + TB)));
  endtask

  // software step that leaves the time base a given distance from the master, whatever the loop left
  task automatic software_step_to(int target_ns);
    real error_ns;
    int  amount;
    run_exchanges(meas_seen.size() + 1, watchdog_edges - 1_000, next_sync_edge - SYNC_AFTER_REQUEST + 1_000);
    error_ns = time_error_ns(env.edge_count);
    amount   = int'(real'(target_ns) - error_ns);
    env.checks.note($sformatf(
                    "time error %0.1f ns, software step of %0d ns to reach %0d ns", error_ns, amount, target_ns));
    env.host.write(tb_reg(TB, 16'h50), {amount < 0, 31'd0});
    env.host.write(tb_reg(TB, 16'h54), 32'd0);
    env.host.write(tb_reg(TB, 16'h58), 32'(amount < 0 ? -amount : amount));
    env.host.write(tb_reg(TB, 16'h5C), 32'd0);
    env.host.write(REG_TB_COMMAND, 32'(1 << (4 + TB)));
  endtask

  // software steps clear the window, so the servo's next decision sees the step alone
  task automatic case_thresholds();
    // gate off, so the measurements of a long slew are not rejected into holdover; the PI filter's
    // case goes last, because its transient lasts several time constants
    int offsets[$] = '{-5_100, 4_900, 1_050, -950};
    string expect_kind[$] = '{"step", "slew", "slew", "slew"};
    cfg.tb[TB].servo.gate = 0;
    env.host.write(tb_reg(TB, 16'h10), 32'd0);
    $fwrite(servo_log, "config %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", TB, probe_cycle,
            cfg.tb[TB].servo.window, cfg.tb[TB].servo.interval_log2, cfg.tb[TB].servo.kp, cfg.tb[TB].servo.ki,
            cfg.tb[TB].servo.gate, cfg.tb[TB].servo.step_threshold, cfg.tb[TB].servo.slew_threshold,
            cfg.tb[TB].servo.lock_threshold, cfg.tb[TB].servo.holdover_timeout, cfg.tb[TB].servo_enable,
            cfg.tb[TB].source_pps, cfg.tb[TB].slew_bound);
    run_until_idle(5_000);
    link_ms.mean_variation_ns = 0.0;
    link_ms.outlier_prob = 0.0;
    link_sm.mean_variation_ns = 0.0;
    link_sm.outlier_prob = 0.0;
    rate_check_on = 1;
    run_exchanges(CONVERGE, watchdog_edges - 1_000);
    foreach (offsets[k]) begin
      longint unsigned from_cycle;
      int steps;
      int slews;
      int rates;
      software_step_to(offsets[k]);
      from_cycle = probe_cycle;
      run_exchanges(meas_seen.size() + PHASE_MEASUREMENTS, watchdog_edges - 1_000);
      void'(commands_between(from_cycle, probe_cycle, steps, slews, rates));
      case (expect_kind[k])
        "slew":
        env.checks.check(steps == 0 && slews >= 1, $sformatf(
                         "offset of %0d ns: %0d steps, %0d slews, slews alone expected", offsets[k], steps, slews));
        "step":
        env.checks.check(steps == 1, $sformatf(
                         "offset of %0d ns: %0d steps, %0d slews, one step expected, then slews of what is left",
                         offsets[k],
                         steps,
                         slews
                         ));
        default:
        env.checks.check(
            steps == 0 && slews == 0 && rates > 0, $sformatf(
            "offset of %0d ns: %0d steps, %0d slews, the PI filter alone expected", offsets[k], steps, slews));
      endcase
    end
    env.checks.check(slews_completed >= 1 && !slew_pending, $sformatf(
                     "%0d slews ended exactly on the time bus", slews_completed));
  endtask

  // software step below the slew threshold. The first decision after the clear slews it out, and the
  // chapter bounds the recovery at S + ceil(|theta| / (B x 2^L)) + 1 exchanges after the clear
  task automatic case_recovery();
    localparam int STEP_NS = 800;
    localparam int SUB_WINDOW = 8;
    localparam int SLEW_INTERVALS = (STEP_NS + 255) / 256;
    localparam int RECOVERED_AFTER = SUB_WINDOW + SLEW_INTERVALS + 2;
    localparam int HELD = TIME_CONSTANT_EXCHANGES;
    int first_after;
    int passing;
    real worst;
    real p99;
    int steps;
    int slews;
    int rates;
    longint unsigned step_cycle;
    run_exchanges(CONVERGE, watchdog_edges - 1_000);

    // The estimate of the first decision after the clear comes from S measurements, which under delay
    // variation can miss by a few tens of nanoseconds, and the PI filter then takes the rest with its time
    // constant. Quiet links from here keep that estimate exact, so the recovery bound is what is checked.
    quiet_links();
    software_step(0, STEP_NS);
    step_cycle  = probe_cycle;
    first_after = meas_seen.size();
    run_exchanges(first_after + RECOVERED_AFTER + HELD, watchdog_edges - 1_000);
    void'(commands_between(step_cycle, probe_cycle, steps, slews, rates));
    env.checks.check(steps == 0 && slews >= 1, $sformatf(
                     "%0d ns software step: %0d servo steps and %0d slews, slews alone expected", STEP_NS, steps, slews
                     ));
    passing = count_within(first_after + RECOVERED_AFTER, HELD, worst, p99);
    env.checks.check(passing * 100 >= HELD * 99, $sformatf(
                     "from exchange %0d after the step: %0d of %0d within %0.0f ns, worst %0.2f ns",
                     RECOVERED_AFTER,
                     passing,
                     HELD,
                     ERROR_LIMIT_NS,
                     worst
                     ));
  endtask

  // master time jumps. For each, the first decision after it that is neither a reject nor short of a
  // full sub-window is checked against what the jump was meant to reach
  localparam longint ONE_NS = 64'sd1 << 17;
  localparam longint ONE_WAY_LIMIT = (64'sd1 << 47) - 1;
  localparam longint STEP_LIMIT = 64'sd999_999_999 * ONE_NS;
  // the rate command of the measurement before a jump follows it
  localparam int RATE_LATENCY = 24;
  typedef enum int {
    DECIDE_STEP,
    DECIDE_SLEW,
    DECIDE_RATE
  } decide_e;
  longint unsigned jump_cycles[$];
  longint unsigned read_cycles[$];
  bit jump_locked[$];
  decide_e jump_kind[$];
  bit jump_fresh[$];
  bit jump_negative[$];
  longint jump_low[$];
  longint jump_high[$];
  int jump_rejects[$];
  string decisions_path;

  // Servo registers are written mid-run only once the measurement that ended the exchange loop has left
  // the datapath. The block decides that measurement with the old values, while the model applies a
  // logged configuration to every measurement from its cycle on.
  localparam int CONFIG_CLEARANCE = 100;

  task automatic clear_datapath();
    run_edges(CONFIG_CLEARANCE);
  endtask

  function automatic void check_config_clear();
    if (meas_edges.size() != 0)
      env.checks.check(probe_cycle >= meas_edges[$] + CONFIG_CLEARANCE, $sformatf(
                       "configuration at cycle %0d, %0d cycles after the measurement of cycle %0d",
                       probe_cycle,
                       probe_cycle - meas_edges[$],
                       meas_edges[$]
                       ));
  endfunction

  function automatic void log_config();
    check_config_clear();
    $fwrite(servo_log, "config %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", TB, probe_cycle,
            cfg.tb[TB].servo.window, cfg.tb[TB].servo.interval_log2, cfg.tb[TB].servo.kp, cfg.tb[TB].servo.ki,
            cfg.tb[TB].servo.gate, cfg.tb[TB].servo.step_threshold, cfg.tb[TB].servo.slew_threshold,
            cfg.tb[TB].servo.lock_threshold, cfg.tb[TB].servo.holdover_timeout, cfg.tb[TB].servo_enable,
            cfg.tb[TB].source_pps, cfg.tb[TB].slew_bound);
  endfunction

  // the decision expected after the next jump, |theta| in [low, high)
  function automatic void expect_jump(decide_e kind, bit fresh, bit negative, longint low, longint high, int rejects);
    jump_kind.push_back(kind);
    jump_fresh.push_back(fresh);
    jump_negative.push_back(negative);
    jump_low.push_back(low);
    jump_high.push_back(high);
    jump_rejects.push_back(rejects);
  endfunction

  // TB_STATUS read clear of any PI update, then the jump right after the next measurement
  task automatic jump_master(real jump_ns, bit read_lock);
    logic [31:0] status;
    if (read_lock) begin
      run_edges(100);
      read_cycles.push_back(probe_cycle);
      read_register(REG_TB_STATUS, 20 + jump_cycles.size(), status);
      jump_locked.push_back(status[TB]);
    end else begin
      read_cycles.push_back(0);
      jump_locked.push_back(0);
    end
    run_exchanges(meas_seen.size() + 1, watchdog_edges - 1_000);
    master.clock.offset_ns += jump_ns;
    jump_cycles.push_back(probe_cycle);
  endtask

  // a jump J moves one window minimum at once and leaves the other, so the first estimate after it is
  // the time error before it less J / 2
  task automatic jump_to(int target_ns);
    real error_ns = time_error_ns(env.edge_count);
    real jump_ns = 2.0 * (error_ns - real'(target_ns));
    env.checks.note($sformatf(
                    "time error %0.1f ns, master jumps %0.1f ns for an estimate of %0d ns", error_ns, jump_ns, target_ns
                    ));
    jump_master(jump_ns, 1);
  endtask

  task automatic quiet_links();
    link_ms.mean_variation_ns = 0.0;
    link_ms.outlier_prob = 0.0;
    link_sm.mean_variation_ns = 0.0;
    link_sm.outlier_prob = 0.0;
  endtask

  // jumps on a locked time base, each aimed at one side of a threshold on a decision that is not the
  // first after a window clear
  task automatic case_jumps();
    localparam int JUMPS = 5;
    localparam int TARGET_NS[JUMPS] = '{-1_500, 5_100, -4_900, 1_050, -950};
    localparam int SETTLE[JUMPS] = '{56, 48, 80, 48, 64};
    localparam decide_e KIND[JUMPS] = '{DECIDE_SLEW, DECIDE_STEP, DECIDE_SLEW, DECIDE_SLEW, DECIDE_RATE};
    longint step_at = longint'(cfg.tb[TB].servo.step_threshold) * ONE_NS;
    longint slew_at = longint'(cfg.tb[TB].servo.slew_threshold) * ONE_NS;
    cfg.tb[TB].servo.gate = 0;
    env.host.write(tb_reg(TB, 16'h10), 32'd0);
    log_config();
    run_until_idle(5_000);
    quiet_links();
    rate_check_on = 1;
    run_exchanges(CONVERGE, watchdog_edges - 1_000);
    for (int k = 0; k < JUMPS; k++) begin
      case (KIND[k])
        DECIDE_STEP: expect_jump(DECIDE_STEP, 0, TARGET_NS[k] < 0, step_at, ONE_WAY_LIMIT + 1, 0);
        DECIDE_SLEW: expect_jump(DECIDE_SLEW, 0, TARGET_NS[k] < 0, slew_at, step_at, 0);
        default: expect_jump(DECIDE_RATE, 0, TARGET_NS[k] < 0, 0, slew_at, 0);
      endcase
      jump_to(TARGET_NS[k]);
      run_exchanges(meas_seen.size() + SETTLE[k], watchdog_edges - 1_000);
    end
  endtask

  // offsets beyond the one-way limit, a window cleared by rejects, and each threshold turned off
  task automatic case_limits();
    localparam real FAR_NS = 1.3e9;
    longint step_at = longint'(cfg.tb[TB].servo.step_threshold) * ONE_NS;
    longint slew_at = longint'(cfg.tb[TB].servo.slew_threshold) * ONE_NS;
    rate_check_on = 1;

    // master 1.3 s ahead after the first measurement: W rejects clear the window, since no rate command
    // has armed holdover yet, then both one-way terms are limited and the step to 10^9 - 1 ns
    expect_jump(DECIDE_STEP, 1, 1, ONE_WAY_LIMIT, ONE_WAY_LIMIT + 1, int'(cfg.tb[TB].servo.window));
    jump_master(FAR_NS, 0);

    // The rejects, steps and slew after this jump ran to the 63rd measurement on seed 3, and a jump into
    // the empty window after that slew is not rejected, so the next jump waits CONVERGE measurements more.
    run_exchanges(meas_seen.size() + CONVERGE, watchdog_edges - 1_000);

    // holdover off, master 1.3 s behind: W rejects by the gate clear the window, then the same steps
    clear_datapath();
    cfg.tb[TB].servo.holdover_timeout = 0;
    env.host.write(tb_reg(TB, 16'h20), 32'd0);
    log_config();
    run_until_idle(5_000);
    expect_jump(DECIDE_STEP, 1, 0, ONE_WAY_LIMIT, ONE_WAY_LIMIT + 1, int'(cfg.tb[TB].servo.window));
    jump_master(-FAR_NS, 1);
    run_exchanges(meas_seen.size() + 96, watchdog_edges - 1_000);

    // gate off and quiet links, so that the next jumps are not rejected and aim exactly
    clear_datapath();
    cfg.tb[TB].servo.gate = 0;
    env.host.write(tb_reg(TB, 16'h10), 32'd0);
    log_config();
    run_until_idle(5_000);
    quiet_links();
    run_exchanges(meas_seen.size() + 16, watchdog_edges - 1_000);

    // step threshold off: an estimate above 5,000 ns slews
    clear_datapath();
    cfg.tb[TB].servo.step_threshold = 0;
    env.host.write(tb_reg(TB, 16'h14), 32'd0);
    log_config();
    run_until_idle(5_000);
    expect_jump(DECIDE_SLEW, 0, 0, step_at + 500 * ONE_NS, ONE_WAY_LIMIT + 1, 0);
    jump_to(6_000);
    run_exchanges(meas_seen.size() + 90, watchdog_edges - 1_000);

    // slew threshold off with the step threshold back: an estimate above 1,000 ns goes to the PI filter
    clear_datapath();
    cfg.tb[TB].servo.step_threshold = 5000;
    cfg.tb[TB].servo.slew_threshold = 0;
    env.host.write(tb_reg(TB, 16'h14), 32'd5000);
    env.host.write(tb_reg(TB, 16'h18), 32'd0);
    log_config();
    run_until_idle(5_000);
    expect_jump(DECIDE_RATE, 0, 1, slew_at + 200 * ONE_NS, step_at, 0);
    jump_to(-1_500);
    run_exchanges(meas_seen.size() + 40, watchdog_edges - 1_000);
  endtask

  // the PI filter at both ends of the interval range and with every term limited
  task automatic case_filter_limits();
    longint slew_at = longint'(cfg.tb[TB].servo.slew_threshold) * ONE_NS;
    int limited = 0;
    longint unsigned from_cycle;
    cfg.tb[TB].servo.gate = 0;
    env.host.write(tb_reg(TB, 16'h10), 32'd0);
    log_config();
    run_until_idle(5_000);
    quiet_links();
    rate_check_on = 1;
    run_exchanges(CONVERGE, watchdog_edges - 1_000);

    // L = 31, above 23, so the integral term is rounded down
    clear_datapath();
    check_config_clear();
    cfg.tb[TB].servo.interval_log2 = 5'd31;
    write_servo_config();
    run_until_idle(5_000);
    expect_jump(DECIDE_RATE, 0, 1, 100 * ONE_NS, slew_at, 0);
    jump_to(-400);
    run_exchanges(meas_seen.size() + 16, watchdog_edges - 1_000);

    // interval_log2 5 is taken as 8, and the largest gains with both thresholds off drive e, P, I, y and
    // the rate word to their limits
    clear_datapath();
    check_config_clear();
    cfg.tb[TB].servo.interval_log2 = 5'd5;
    cfg.tb[TB].servo.kp = 16'hFFFF;
    cfg.tb[TB].servo.ki = 16'hFFFF;
    cfg.tb[TB].servo.step_threshold = 0;
    cfg.tb[TB].servo.slew_threshold = 0;
    write_servo_config();
    run_until_idle(5_000);
    expect_jump(DECIDE_RATE, 0, 1, 64'sd1 << 31, ONE_WAY_LIMIT + 1, 0);
    jump_to(-20_000);
    from_cycle = probe_cycle;
    run_exchanges(meas_seen.size() + 24, watchdog_edges - 1_000);
    foreach (commands_seen[i])
      if (commands_seen[i].tb == TB && command_edges[i] > from_cycle && commands_seen[i].rate &&
        (commands_seen[i].rate_word == 32'sh7FFF_FFFF || commands_seen[i].rate_word == -32'sh8000_0000))
        limited++;
    env.checks.check(limited != 0, $sformatf("%0d rate commands at a limit of the rate word", limited));
  endtask

  // the model's decision and the servo's command after each jump
  task automatic check_jumps();
    int file;
    string line;
    longint unsigned decision_cycle[$];
    string decision_kind[$];
    longint decision_theta[$];
    int decision_fresh[$];
    int unparsed = 0;
    int slew_commands = 0;
    file = $fopen(decisions_path, "r");
    env.checks.check(file != 0, {"model decisions in ", decisions_path});
    if (file == 0) return;
    while ($fgets(
        line, file
    ) != 0) begin
      longint unsigned cycle;
      int tb;
      string kind;
      longint theta;
      int fresh;
      if ($sscanf(line, "decision %d %d %s %d %d", cycle, tb, kind, theta, fresh) != 5) unparsed++;
      else if (tb == TB) begin
        decision_cycle.push_back(cycle);
        decision_kind.push_back(kind);
        decision_theta.push_back(theta);
        decision_fresh.push_back(fresh);
      end
    end
    $fclose(file);
    env.checks.check(unparsed == 0 && decision_cycle.size() != 0, $sformatf(
                     "%0d model decisions read, %0d lines unparsed", decision_cycle.size(), unparsed));

    foreach (jump_cycles[k]) begin
      int first = -1;
      int command = -1;
      int locking = 0;
      int last_read = -1;
      int rejects = 0;
      int between = 0;
      longint magnitude;
      longint limited;
      string want;
      decide_e seen;
      longint lock_limit = longint'(cfg.tb[TB].servo.lock_threshold) * ONE_NS;
      for (int i = 0; i < decision_cycle.size() && first < 0; i++)
      if (decision_cycle[i] > jump_cycles[k]) begin
        if (decision_kind[i] == "reject") rejects++;
        else if (decision_kind[i] != "none") first = i;
      end
      for (int i = 0; i < commands_seen.size() && command < 0; i++)
      if (commands_seen[i].tb == TB && command_edges[i] > jump_cycles[k]) begin
        if (first >= 0 && command_edges[i] > decision_cycle[first]) command = i;
        else if (command_edges[i] > jump_cycles[k] + RATE_LATENCY) between++;
      end
      if (first < 0 || command < 0) begin
        env.checks.check(0, $sformatf("jump %0d: no decision or no command after cycle %0d", k, jump_cycles[k]));
        continue;
      end

      // locked at the read exactly when the eight decisions before it were PI updates within the threshold
      if (read_cycles[k] != 0) begin
        for (int i = 0; i < decision_cycle.size() && decision_cycle[i] < read_cycles[k]; i++) last_read = i;
        for (int i = last_read; i >= 0 && i > last_read - 8; i--)
        if (decision_kind[i] == "rate" && decision_theta[i] <= lock_limit && decision_theta[i] >= -lock_limit)
          locking++;
        env.checks.check(jump_locked[k] == (locking == 8), $sformatf(
                         "jump %0d: TB_STATUS locked %0d before it, %0d of the 8 decisions before the read PI %s",
                         k,
                         jump_locked[k],
                         locking,
                         "within the lock threshold"
                         ));
      end

      // the model's estimate where the jump aimed it, and the rejects and commands before it
      magnitude = decision_theta[first] < 0 ? -decision_theta[first] : decision_theta[first];
      want = jump_kind[k] == DECIDE_STEP ? "step" : jump_kind[k] == DECIDE_SLEW ? "slew" : "rate";
      env.checks.check(
          decision_kind[first] == want && decision_fresh[first] == int'(jump_fresh[k]) &&
          (decision_theta[first] < 0) == jump_negative[k] && magnitude >= jump_low[k] && magnitude < jump_high[k],
          $sformatf(
          "jump %0d: model decides %s at cycle %0d on %0d (2^-17 ns), fresh %0d, %s expected, fresh %0d, %s%0d to %0d",
          k,
          decision_kind[first],
          decision_cycle[first],
          decision_theta[first],
          decision_fresh[first],
          want,
          jump_fresh[k],
          jump_negative[k] ? "-" : "",
          jump_low[k],
          jump_high[k]
          ));
      env.checks.check(rejects == jump_rejects[k] && between == 0, $sformatf(
                       "jump %0d: %0d rejects and %0d commands before the decision, %0d and none expected",
                       k,
                       rejects,
                       between,
                       jump_rejects[k]
                       ));

      // the servo's command from that decision, its value from the chapter's formulas on the estimate
      seen = commands_seen[command].step ? DECIDE_STEP : commands_seen[command].slew ? DECIDE_SLEW : DECIDE_RATE;
      env.checks.check(
          seen == jump_kind[k] && 32'(commands_seen[command].step) +
                       32'(commands_seen[command].slew) + 32'(commands_seen[command].rate) == 1,
          $sformatf(
          "jump %0d: servo command step %0d slew %0d rate %0d at cycle %0d, %s alone expected",
          k,
          commands_seen[command].step,
          commands_seen[command].slew,
          commands_seen[command].rate,
          command_edges[command],
          want
          ));
      limited = magnitude < STEP_LIMIT ? magnitude : STEP_LIMIT;
      if (seen == DECIDE_STEP) begin
        fz_stime_t value = commands_seen[command].step_value;
        env.checks.check(
            value.neg == (decision_theta[first] > 0) && value.sec == 0 &&
                         64'(value.ns) == 64'(limited / ONE_NS) && 64'(value.frac) == 64'(limited % ONE_NS) << 15,
            $sformatf(
            "jump %0d: step neg %0d ns %0d frac %0d for theta %0d",
            k,
            value.neg,
            value.ns,
            value.frac,
            decision_theta[first]
            ));
      end
      if (seen == DECIDE_SLEW)
        env.checks.check(commands_seen[command].slew_value == -(decision_theta[first] <<< 15), $sformatf(
                         "jump %0d: slew %0d for theta %0d", k, commands_seen[command].slew_value, decision_theta[first]
                         ));
    end

    // every slew of the servo ended exactly within the bound
    foreach (commands_seen[i]) if (commands_seen[i].tb == TB && commands_seen[i].slew) slew_commands++;
    env.checks.check(slews_completed == slew_commands && !slew_pending, $sformatf(
                     "%0d of %0d servo slews ended exactly on the time bus", slews_completed, slew_commands));
  endtask

  task automatic run_test();
    servo_start(TB == 0 ? $sformatf("tb_servo_modes_%0d", CASE) : $sformatf("tb_cov_servo_tb%0d", TB));
    watchdog_edges = RESET_DRAIN_CYCLES + 64'(CONVERGE + 6 * TIME_CONSTANT_EXCHANGES + 80) * INTERVAL;
    rate_now = 0;
    case (CASE)
      1: case_holdover(0);
      2: case_holdover(1);
      3: case_thresholds();
      4: case_recovery();
      5: case_jumps();
      6: case_limits();
      7: case_filter_limits();
      default: $fatal(1, "tb_servo_modes: no case %0d", CASE);
    endcase
    run_edges(1_000);
    run_until_idle(20_000);
    check_sync_edges();
    env.checks.check(rate_check_on == 0 || rate_cycles_checked > 0, $sformatf(
                     "%0d cycles of the time base checked", rate_cycles_checked));
    if (CASE >= 5) begin
      decisions_path = {outdir, $sformatf("/tb_servo_modes_%0d_decisions.txt", CASE)};
      servo_compare({" --decisions ", decisions_path});
      check_jumps();
    end else if (CASE <= 2) begin
      // the silence leaves the datapath idle when holdover is requested
      servo_compare(" --holdover-exact");
    end else begin
      servo_compare();
    end
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
