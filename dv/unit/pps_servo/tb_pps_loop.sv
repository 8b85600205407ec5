module tb_pps_loop;
  import fz_pkg::*;

  typedef logic [127:0] u128_t;
  typedef logic signed [127:0] s128_t;

  localparam u128_t FRAC_PER_NS = 128'd1 << 32;
  localparam u128_t FRAC_PER_SEC = 128'd1_000_000_000 << 32;
  localparam real CYCLE_NS = 3.2;
  localparam real UNIT_NS = 4294967296.0;
  localparam longint unsigned PULSE_CYCLES = 100_000;
  localparam int RESET_CYCLES = 6;
  localparam int SET_CYCLE = 20;
  localparam int STEP_CYCLE_DELAY = 11;
  // the first edge comes this long after the set-time, in true time
  localparam longint unsigned LEAD_NS = 20_000;
  localparam longint unsigned FIRST_SECOND = 1000;
  // simulated seconds (+seconds=N), what each simulator runs in under an hour on a loaded host
`ifdef VERILATOR
  localparam int SECONDS = 3;
`else
  localparam int SECONDS = 4;
`endif
  // oscillator error, 10^-12, the time bases run fast for a positive value
  localparam int OSCILLATOR_PPT = 100;
  localparam int TAIL_CYCLES = 2_000;
  // bound of the Servo chapter (1PPS source), ns, at every edge once settled
  localparam real BOUND_LOW = -2.7;
  localparam real BOUND_HIGH = 2.7;
  // the synchronized level shows 3.2 to 6.4 ns after the edge, 4.8 ns on average
  localparam real SYNC_MEAN_NS = 4.8;
  // truncation of the timestamp to 2^-16 ns and the rounding of the compensation
  localparam real QUANT_TOLERANCE_NS = 3.1e-5;

  // settings of the Servo chapter's table for a 1PPS source
  localparam logic [6:0] WINDOW = 7'd4;
  localparam logic [4:0] INTERVAL_LOG2 = 5'd28;
  localparam logic [15:0] KP = 16'd32768;
  localparam logic [15:0] KI = 16'd65535;
  localparam logic [31:0] SLEW_THRESHOLD = 32'd1000;
  localparam logic [15:0] LOCK_THRESHOLD = 16'd50;
  localparam logic [31:0] HOLDOVER_TIMEOUT = 32'd1_000_000_000;
  localparam logic [30:0] SLEW_BOUND = 31'h1000_0000;
  localparam logic [29:0] PPS_WINDOW = 30'd100_000;
  localparam logic [7:0] PPS_FILTER = 8'd4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  fz_cfg_t cfg;
  fz_tb_cmd_t sw_cmd;
  fz_tb_shadow_t [NUM_DOMAINS-1:0] shadow;
  fz_servo_cmd_t servo_cmd;
  logic cmd_done;
  logic cmd_dropped;
  logic [NUM_DOMAINS-1:0] phase_change;
  fz_time_bus_t time_bus;
  fz_snapshot_t snapshot;
  logic pps_pin;
  logic [NUM_DOMAINS-1:0] pps_out;
  logic [NUM_DOMAINS-1:0] pps_enable;
  logic pps_meas_valid;
  logic pps_meas_ready;
  fz_meas_t pps_meas;
  logic input_ts_valid;
  fz_input_ts_t input_ts;
  logic pps_rejected;
  logic event_rejected;
  logic meas_ready;
  fz_servo_status_t status;
  logic epoch_discard;
  logic [NUM_DOMAINS-1:0] sw_slew_done;
  logic [NUM_DOMAINS-1:0][63:0] sw_slew_amount;

  // the configuration is held, so the enables' next values are their values
  always_comb for (int t = 0; t < NUM_DOMAINS; t++) pps_enable[t] = cfg.tb[t].pps_enable;

  fz_phc u_phc (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_sw_cmd           (sw_cmd),
      .i_shadow           (shadow),
      .i_servo_cmd        (servo_cmd),
      .o_servo_cmd_done   (cmd_done),
      .o_servo_cmd_dropped(cmd_dropped),
      .o_phase_change     (phase_change),
      .o_sw_slew_done     (sw_slew_done),
      .o_sw_slew_amount(sw_slew_amount),
      .o_time_bus         (time_bus),
      .o_snapshot         (snapshot)
  );

  fz_pps u_pps (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_pps_enable_nxt(pps_enable),
      .i_time_bus      (time_bus),
      .i_pps           (pps_pin),
      .i_event         (2'b00),
      .o_pps           (pps_out),
      .o_pps_meas_valid(pps_meas_valid),
      .i_pps_meas_ready(pps_meas_ready),
      .o_pps_meas      (pps_meas),
      .o_input_ts_valid(input_ts_valid),
      .i_input_ts_ready(1'b1),
      .o_input_ts      (input_ts),
      .o_pps_rejected  (pps_rejected),
      .o_event_rejected(event_rejected)
  );

  fz_servo u_servo (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_time_bus      (time_bus),
      .i_meas_valid    (1'b0),
      .o_meas_ready    (meas_ready),
      .i_meas          ('0),
      .i_pps_meas_valid(pps_meas_valid),
      .o_pps_meas_ready(pps_meas_ready),
      .i_pps_meas      (pps_meas),
      .i_phase_change  (phase_change),
      .i_sw_slew_done     (sw_slew_done),
      .i_sw_slew_amount(sw_slew_amount),
      .o_cmd           (servo_cmd),
      .i_cmd_done      (cmd_done),
      .i_cmd_dropped   (cmd_dropped),
      .o_status        (status),
      .o_epoch_discard (epoch_discard)
  );

  always #5 clk = ~clk;

  // run settings
  int seed = 1;
  int seconds = SECONDS;
  real oscillator;
  real phase_ns[NUM_DOMAINS];
  logic [31:0] step_threshold[NUM_DOMAINS];
  string outdir;
  string log_path;
  int servo_log;

  // true time: the set-time cycle holds the time LEAD_NS before second FIRST_SECOND, and a cycle
  // lasts 3.2 / (1 + oscillator) ns
  longint unsigned reference_cycle;
  int edge_index;
  longint unsigned rise_cycle;
  real rise_fraction;
  fz_time_bus_t at_rise;
  fz_time_bus_t after_rise;
  // up to one cycle more before the first edge, from the seed, so edges fall anywhere in a cycle
  real lead_extra_ns;
  // time error at the latest edge and the reading that the synchronizer should add to it
  real edge_error[NUM_DOMAINS];
  real quant_expected[NUM_DOMAINS];

  // results
  int checks;
  int failures;
  int rate_commands[NUM_DOMAINS];
  // the initial phase is gone once the servo's first slew of a time base has ended
  longint unsigned slew_end[NUM_DOMAINS];
  int judged[NUM_DOMAINS];
  real worst_low[NUM_DOMAINS];
  real worst_high[NUM_DOMAINS];
  real quant_low;
  real quant_high;
  int handovers[NUM_DOMAINS];
  int discards;
  int rejects;
  longint unsigned cycle;
  longint unsigned stop_cycle;
  fz_tb_t last_tb;
  longint last_slew;
  bit last_was_slew;
  real started;

  function automatic u128_t total(fz_time_t value);
    return (u128_t'(value.sec) * 128'd1_000_000_000 + u128_t'(value.ns)) * FRAC_PER_NS + u128_t'(value.frac);
  endfunction

  function automatic fz_time_t normalized(u128_t amount);
    fz_time_t value;
    value.sec  = 48'(amount / FRAC_PER_SEC);
    value.ns   = 30'((amount / FRAC_PER_NS) % 128'd1_000_000_000);
    value.frac = amount[31:0];
    return value;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("tb_pps_loop: cycle %0d: %s", cycle, what);
    end
  endfunction

  // cycle, as a real, within which edge j of the 1PPS source rises
  function automatic real edge_position(int j);
    real true_ns = real'(LEAD_NS) + lead_extra_ns + real'(j) * 1.0e9;
    return real'(reference_cycle) + true_ns * (1.0 + oscillator) / CYCLE_NS;
  endfunction

  function automatic void schedule_edge(int j);
    real position = edge_position(j);
    rise_cycle = longint'($floor(position));
    rise_fraction = position - real'(rise_cycle);
  endfunction

  // time error of each time base at the instant of the edge: the bus value of the cycle that holds
  // the edge, plus the part of that cycle's increment before it, less the true second. The reading
  // should exceed it by the time from the edge to the synchronized cycle less the mean delay.
  function automatic void judge_edge(fz_time_bus_t synchronized);
    u128_t second = u128_t'(FIRST_SECOND + 64'(edge_index)) * FRAC_PER_SEC;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      s128_t distance = s128_t'(total(at_rise.dom[t]) - second);
      s128_t increment = s128_t'(total(after_rise.dom[t]) - total(at_rise.dom[t]));
      s128_t two_cycles = s128_t'(total(synchronized.dom[t]) - total(at_rise.dom[t]));
      real error_ns = (real'(distance) + rise_fraction * real'(increment)) / UNIT_NS;
      bit settled = slew_end[t] != 0 && cycle > slew_end[t] + 1;
      edge_error[t] = error_ns;
      quant_expected[t] = (real'(two_cycles) - rise_fraction * real'(increment)) / UNIT_NS -
          SYNC_MEAN_NS;
      $fwrite(servo_log, "# edge %0d tb %0d error %.4f ns, synchronizer %.4f ns%s\n", edge_index,
              t, error_ns, quant_expected[t], settled ? ", judged" : "");
      if (settled) begin
        judged[t]++;
        if (error_ns < worst_low[t]) worst_low[t] = error_ns;
        if (error_ns > worst_high[t]) worst_high[t] = error_ns;
        check(error_ns >= BOUND_LOW && error_ns <= BOUND_HIGH, $sformatf(
              "edge %0d time base %0d: time error %.4f ns outside %.1f to %.1f ns",
              edge_index,
              t,
              error_ns,
              BOUND_LOW,
              BOUND_HIGH
              ));
      end
    end
  endfunction

  function automatic void configure();
    cfg = '0;
    cfg.global_cfg.pps_in_enable = 1'b1;
    cfg.global_cfg.pps_filter = PPS_FILTER;
    cfg.global_cfg.pps_window = PPS_WINDOW;
    cfg.global_cfg.pps_in_delay = 32'd0;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].servo_enable = 1'b1;
      cfg.tb[t].source_pps = 1'b1;
      cfg.tb[t].slew_bound = SLEW_BOUND;
      cfg.tb[t].pps_width = 32'd1000;
      cfg.tb[t].servo.window = WINDOW;
      cfg.tb[t].servo.interval_log2 = INTERVAL_LOG2;
      cfg.tb[t].servo.kp = KP;
      cfg.tb[t].servo.ki = KI;
      cfg.tb[t].servo.gate = 32'd0;
      cfg.tb[t].servo.step_threshold = step_threshold[t];
      cfg.tb[t].servo.slew_threshold = SLEW_THRESHOLD;
      cfg.tb[t].servo.lock_threshold = LOCK_THRESHOLD;
      cfg.tb[t].servo.holdover_timeout = HOLDOVER_TIMEOUT;
      $fwrite(servo_log, "config %0d 0 %0d %0d %0d %0d %0d %0d %0d %0d %0d 1 1 %0d\n", t, WINDOW,
              INTERVAL_LOG2, KP, KI, 0, step_threshold[t], SLEW_THRESHOLD, LOCK_THRESHOLD,
              HOLDOVER_TIMEOUT, SLEW_BOUND);
    end
  endfunction

  // set-time of every time base to the true time plus its own phase offset
  function automatic fz_tb_shadow_t [NUM_DOMAINS-1:0] set_values();
    fz_tb_shadow_t [NUM_DOMAINS-1:0] values = '0;
    u128_t base = u128_t'(FIRST_SECOND) * FRAC_PER_SEC - u128_t'(LEAD_NS) * FRAC_PER_NS;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      s128_t offset = s128_t'(longint'(phase_ns[t] * 65536.0)) <<< 16;
      values[t].set_value = normalized(u128_t'(s128_t'(base) + offset));
    end
    return values;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      sw_cmd <= '0;
      if (cycle + 1 == SET_CYCLE) begin
        sw_cmd <= '{set_time: '1, default: '0};
        shadow <= set_values();
        reference_cycle = SET_CYCLE + STEP_CYCLE_DELAY;
        schedule_edge(0);
      end

      // the level on the pin holds through the next cycle
      pps_pin <= reference_cycle != 0 && cycle + 1 >= rise_cycle && cycle + 1 < rise_cycle + PULSE_CYCLES;

      // the bus around the edge: the cycle holding it, the next one, and the synchronized cycle
      if (reference_cycle != 0 && cycle == rise_cycle) at_rise = time_bus;
      if (reference_cycle != 0 && cycle == rise_cycle + 1) after_rise = time_bus;
      if (reference_cycle != 0 && cycle == rise_cycle + 2) begin
        for (int t = 0; t < NUM_DOMAINS; t++)
        $fwrite(
            servo_log,
            "pps %0d %0d %0d %0d %0d %0d 0\n",
            cycle,
            t,
            time_bus.epoch[t],
            time_bus.dom[t].sec,
            time_bus.dom[t].ns,
            time_bus.dom[t].frac
        );
        judge_edge(time_bus);
        edge_index++;
        if (edge_index < seconds) schedule_edge(edge_index);
        else stop_cycle = cycle + TAIL_CYCLES;
      end

      // servo boundary log
      if (pps_meas_valid && pps_meas_ready) begin
        automatic real reading_ns = real'($signed(pps_meas.master_to_slave)) / 131072.0;
        automatic real quant_ns = reading_ns - edge_error[pps_meas.tb];
        $fwrite(servo_log, "meas %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, pps_meas.tb,
                pps_meas.kind, pps_meas.epoch, time_bus.epoch[pps_meas.tb], pps_meas.saturated,
                pps_meas.master_to_slave, pps_meas.slave_to_master);
        handovers[pps_meas.tb]++;
        if (quant_ns < quant_low) quant_low = quant_ns;
        if (quant_ns > quant_high) quant_high = quant_ns;
        check(quant_ns - quant_expected[pps_meas.tb] <= QUANT_TOLERANCE_NS &&
                  quant_expected[pps_meas.tb] - quant_ns <= QUANT_TOLERANCE_NS, $sformatf(
              "edge %0d time base %0d: reading %.6f ns, time error %.6f ns, synchronizer %.6f ns, %.6f expected",
              edge_index - 1,
              pps_meas.tb,
              reading_ns,
              edge_error[pps_meas.tb],
              quant_ns,
              quant_expected[pps_meas.tb]
              ));
      end
      if (servo_cmd.valid) begin
        $fwrite(servo_log, "command %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle,
                servo_cmd.tb, servo_cmd.step, servo_cmd.rate, servo_cmd.slew,
                servo_cmd.step_value.neg, servo_cmd.step_value.sec, servo_cmd.step_value.ns,
                servo_cmd.step_value.frac, servo_cmd.rate_word, servo_cmd.slew_value);
        if (servo_cmd.rate) rate_commands[servo_cmd.tb]++;
        last_slew = servo_cmd.slew_value < 0 ? -servo_cmd.slew_value : servo_cmd.slew_value;
        last_was_slew = servo_cmd.slew;
        last_tb = servo_cmd.tb;
      end
      if (cmd_done) begin
        $fwrite(servo_log, "answer %0d %0d 0\n", cycle, last_tb);
        // a slew of zero also ends the initial phase
        if (last_was_slew && slew_end[last_tb] == 0)
          slew_end[last_tb] = cycle + 11 + 64'(last_slew / longint'(SLEW_BOUND));
      end
      if (cmd_dropped) $fwrite(servo_log, "answer %0d %0d 1\n", cycle, last_tb);
      if (phase_change != '0)
        for (int t = 0; t < NUM_DOMAINS; t++)
        if (phase_change[t]) $fwrite(servo_log, "phase %0d %0d\n", cycle, t);
      if (epoch_discard) discards++;
      if (pps_rejected) rejects++;
      if (cycle[23:0] == '0 && cycle != 0) begin
        $display("tb_pps_loop: cycle %0d, edge %0d, %.0f s", cycle, edge_index,
                 fz_tb_util_pkg::wall_seconds(outdir) - started);
        $fflush();
      end
      cycle++;
    end
  end

  initial begin
    int  status;
    int  ppt;
    real finished;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("seconds=%d", seconds));
    if (!$value$plusargs("outdir=%s", outdir))
      outdir = $sformatf("build/unit/tb_pps_loop.seed%0d", seed);
    void'($system({"mkdir -p ", outdir}));
    void'($urandom(seed));

    // odd seeds run fast and even seeds slow; phase offsets on both sides, one far enough to step
    ppt = OSCILLATOR_PPT;
    void'($value$plusargs("ppt=%d", ppt));
    oscillator  = real'(seed % 2 ? ppt : -ppt) * 1.0e-12;
    phase_ns[0] = 700.0 + real'($urandom_range(0, 65535)) / 65536.0 * 3.2;
    phase_ns[1] = -1500.0 - real'($urandom_range(0, 65535)) / 65536.0 * 3.2;
    phase_ns[2] = real'($urandom_range(0, 65535)) / 65536.0 * 3.2;
    phase_ns[3] = -25_000.0 - real'($urandom_range(0, 65535)) / 65536.0 * 3.2;
    lead_extra_ns = real'($urandom_range(0, 65535)) / 65536.0 * CYCLE_NS;
    quant_low = 1.0e9;
    quant_high = -1.0e9;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      step_threshold[t] = t == 3 ? 32'd10_000 : 32'd0;
      worst_low[t] = 1.0e9;
      worst_high[t] = -1.0e9;
    end

    log_path  = {outdir, "/tb_pps_loop_servo.log"};
    servo_log = $fopen(log_path, "w");
    if (servo_log == 0) $fatal(1, "tb_pps_loop: cannot open %s", log_path);
    $fwrite(servo_log, "# oscillator %.3e, phase offsets %.4f %.4f %.4f %.4f ns, lead %.4f ns more\n",
            oscillator, phase_ns[0], phase_ns[1], phase_ns[2], phase_ns[3], lead_extra_ns);
    sw_cmd  = '0;
    shadow  = '0;
    pps_pin = 1'b0;
    configure();
    started = fz_tb_util_pkg::wall_seconds(outdir);

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // cycle watchdog: the last edge plus the tail, with room for the oscillator error
    while (stop_cycle == 0 || cycle < stop_cycle) begin
      @(posedge clk);
      if (reference_cycle != 0 && cycle > longint'(edge_position(seconds)) + 1_000_000)
        $fatal(
            1, "tb_pps_loop: watchdog at cycle %0d, edge %0d of %0d", cycle, edge_index, seconds
        );
    end
    finished = fz_tb_util_pkg::wall_seconds(outdir);

    $fwrite(servo_log, "end %0d\n", cycle);
    $fclose(servo_log);
    status = $system({"python3 dv/model/servo_model.py compare ", log_path});
    check(status == 0, {
          "pps measurements and servo commands agree with the double-precision model: ", log_path});
    check(discards == 0, $sformatf("%0d epoch discards, none expected", discards));
    check(rejects == 0, $sformatf("%0d 1PPS edges rejected, none expected", rejects));
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      check(judged[t] > 0, $sformatf("time base %0d: %0d edges judged after its slew", t, judged[t]
            ));
      check(handovers[t] == seconds, $sformatf(
            "time base %0d: %0d measurements for %0d edges", t, handovers[t], seconds));
      if (judged[t] > 0)
        $display(
            "tb_pps_loop: time base %0d: %0d settled edges, time error %.3f to %.3f ns",
            t,
            judged[t],
            worst_low[t],
            worst_high[t]
        );
      else $display("tb_pps_loop: time base %0d: no settled edge in %0d seconds", t, seconds);
    end
    $display("tb_pps_loop: reading less time error %.4f to %.4f ns over every edge", quant_low,
             quant_high);
    $display("tb_pps_loop: %0d simulated seconds, %0d cycles in %.1f s, %.0f cycles a second",
             seconds, cycle, finished - started, real'(cycle) / (finished - started));
    if (failures != 0) $fatal(1, "tb_pps_loop: %0d of %0d checks failed", failures, checks);
    $display("tb_pps_loop: %0d checks passed", checks);
    $finish;
  end

endmodule
