module tb_phc;
  import fz_pkg::*;

  localparam int CYCLES = 120_000;
  localparam int RESET_AT = 60_000;
  localparam int WATCHDOG = 200_000;
  localparam int STEP_DELAY = 10;
  localparam int BOUND_DELAY = 7;
  localparam int HISTORY = 16;
  localparam int BURST_AT = 30_000;
  localparam int BURST_CYCLES = 300;

  typedef logic [127:0] wide_t;

  localparam wide_t NS_UNIT = 128'd1 << 32;
  localparam wide_t SEC_UNIT = 128'd1_000_000_000 << 32;
  localparam wide_t MODULUS = SEC_UNIT << 48;
  localparam wide_t TICK = 128'h3_3333_3333;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  fz_cfg_t cfg;
  fz_tb_cmd_t sw_cmd;
  fz_tb_shadow_t [NUM_DOMAINS-1:0] shadow;
  fz_servo_cmd_t servo_cmd;
  logic servo_done;
  logic servo_dropped;
  logic [NUM_DOMAINS-1:0] phase_change;
  logic [NUM_DOMAINS-1:0] sw_slew_done;
  logic [NUM_DOMAINS-1:0][63:0] sw_slew_amount;
  fz_time_bus_t time_bus;
  fz_snapshot_t snapshot;

  fz_phc u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_sw_cmd           (sw_cmd),
      .i_shadow           (shadow),
      .i_servo_cmd        (servo_cmd),
      .o_servo_cmd_done   (servo_done),
      .o_servo_cmd_dropped(servo_dropped),
      .o_phase_change     (phase_change),
      .o_sw_slew_done     (sw_slew_done),
      .o_sw_slew_amount(sw_slew_amount),
      .o_time_bus         (time_bus),
      .o_snapshot         (snapshot)
  );

  always #5 clk = ~clk;

  // reference model, whole totals in units of 2^-32 ns
  typedef struct {
    bit    set;
    bit    step;
    bit    rate;
    bit    slew;
    wide_t set_total;
    bit    step_neg;
    wide_t step_mag;
    int    rate_word;
    longint slew_value;
  } cmd_t;

  wide_t free_total;
  wide_t dom_total[NUM_DOMAINS];
  int rate_word[NUM_DOMAINS];
  longint pending[NUM_DOMAINS];
  fz_epoch_t epoch[NUM_DOMAINS];
  fz_epoch_t epoch_preset[NUM_DOMAINS];
  fz_epoch_t epoch_seen[NUM_DOMAINS];
  int phase_changes[NUM_DOMAINS];
  cmd_t scheduled[HISTORY][NUM_DOMAINS];
  bit snapshot_due;
  fz_snapshot_t snapshot_expected;
  bit snapshot_seen;
  logic [30:0] bound_history[HISTORY][NUM_DOMAINS];
  bit expect_done;
  bit expect_dropped;
  logic [NUM_DOMAINS-1:0] expect_phase;
  logic [NUM_DOMAINS-1:0] expect_sw_slew;
  logic [NUM_DOMAINS-1:0][63:0] expect_amount;
  int sw_slews_seen;
  int cycle;
  bit jumped[NUM_DOMAINS];
  wide_t seen_total[NUM_DOMAINS];
  int checks;
  int seed;
  int steps_seen;
  int sets_seen;
  int drops_seen;
  int slews_done;

  function automatic wide_t to_total(input fz_time_t value);
    return wide_t'(value.sec) * SEC_UNIT + wide_t'(value.ns) * NS_UNIT + wide_t'(value.frac);
  endfunction

  function automatic fz_time_t to_time(input wide_t total);
    fz_time_t value;
    value.sec  = 48'(total / SEC_UNIT);
    value.ns   = 30'((total / NS_UNIT) % 128'd1_000_000_000);
    value.frac = total[31:0];
    return value;
  endfunction

  function automatic wide_t add_signed(input wide_t total, input bit neg, input wide_t mag);
    wide_t m;
    m = mag % MODULUS;
    if (neg) return (total + MODULUS - m) % MODULUS;
    return (total + m) % MODULUS;
  endfunction

  function automatic wide_t tick(input int n);
    if (n < 4) return '0;
    return TICK + ((n % 5 == 3) ? 128'd1 : 128'd0);
  endfunction

  function automatic longint abs64(input longint value);
    return value < 0 ? -value : value;
  endfunction

  task automatic fail(input string what);
    $error("tb_phc: cycle %0d: %s", cycle, what);
    $fatal(1, "tb_phc: mismatch");
  endtask

  // compare the bus with the model
  task automatic check_bus();
    fz_time_t expect_free;
    expect_free = to_time(free_total);
    if (time_bus.free_time !== expect_free) begin
      fail($sformatf("free time %h, expected %h", time_bus.free_time, expect_free));
    end
    if (time_bus.count !== {free_total[79:0]}) begin
      fail($sformatf("count %h, expected %h", time_bus.count, free_total[79:0]));
    end
    if (time_bus.free_time.ns >= 30'd1_000_000_000) fail("free nanoseconds out of range");
    checks += 2;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      fz_time_t expect_dom;
      expect_dom = to_time(dom_total[tb]);
      if (time_bus.dom[tb] !== expect_dom) begin
        fail($sformatf("time base %0d %h, expected %h", tb, time_bus.dom[tb], expect_dom));
      end
      if (time_bus.epoch[tb] !== epoch[tb]) begin
        fail($sformatf("time base %0d epoch %0d, expected %0d", tb, time_bus.epoch[tb], epoch[tb]));
      end
      if (cycle > 0 && time_bus.epoch[tb] - epoch_seen[tb] > fz_epoch_t'(1)) begin
        fail($sformatf(
             "time base %0d epoch moved from %h to %h", tb, epoch_seen[tb], time_bus.epoch[tb]));
      end
      epoch_seen[tb] = time_bus.epoch[tb];
      if (time_bus.dom[tb].ns >= 30'd1_000_000_000) fail("domain nanoseconds out of range");
      if (cycle > 5 && !jumped[tb] && to_total(
              time_bus.dom[tb]
          ) <= seen_total[tb] && seen_total[tb] < MODULUS - 10 * NS_UNIT) begin
        fail($sformatf("time base %0d ran backward without a step", tb));
      end
      seen_total[tb] = to_total(time_bus.dom[tb]);
      checks += 4;
    end
  endtask

  task automatic check_responses();
    if (servo_done !== expect_done || servo_dropped !== expect_dropped) begin
      fail($sformatf(
           "servo done %b dropped %b, expected %b %b",
           servo_done,
           servo_dropped,
           expect_done,
           expect_dropped
           ));
    end
    if (phase_change !== expect_phase) begin
      fail($sformatf("phase change %b, expected %b", phase_change, expect_phase));
    end
    if (sw_slew_done !== expect_sw_slew) begin
      fail($sformatf("software slew done %b, expected %b", sw_slew_done, expect_sw_slew));
    end
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      if (expect_sw_slew[tb] && sw_slew_amount[tb] !== expect_amount[tb]) begin
        fail($sformatf("software slew amount of time base %0d: %0h, expected %0h", tb,
                       sw_slew_amount[tb], expect_amount[tb]));
      end
    end
    if (snapshot_seen && snapshot !== snapshot_expected) begin
      fail("snapshot differs from the bus of its command cycle");
    end
    checks += 3;
  endtask

  // advance the model from bus cycle n to n + 1
  task automatic advance(input int n);
    cmd_t cmd;
    bit ordinary;
    logic [30:0] bound;
    longint inc;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      ordinary                 = 1'b1;
      cmd                      = scheduled[n%HISTORY][tb];
      scheduled[n%HISTORY][tb] = '{default: 0};
      if (n == 0) begin
        epoch[tb]      = epoch_preset[tb];
        epoch_seen[tb] = epoch_preset[tb];
      end
      if (cmd.set || cmd.step || cmd.slew) epoch[tb] = epoch[tb] + 1;
      if (cmd.set) begin
        dom_total[tb] = cmd.set_total;
        ordinary      = 1'b0;
        if (!cmd.slew) pending[tb] = 0;
        sets_seen++;
      end else if (cmd.step) begin
        dom_total[tb] = add_signed((dom_total[tb] + tick(n)) % MODULUS, cmd.step_neg, cmd.step_mag);
        ordinary = 1'b0;
        steps_seen++;
      end
      jumped[tb] = !ordinary;
      if (cmd.rate) rate_word[tb] = cmd.rate_word;
      if (cmd.slew) pending[tb] = cmd.slew_value;
      if (ordinary && n >= 4) begin
        bound = (n >= BOUND_DELAY) ? bound_history[(n-BOUND_DELAY)%HISTORY][tb] : 31'd0;
        if (pending[tb] == 0) begin
          inc = 0;
        end else if (abs64(pending[tb]) >= longint'(bound)) begin
          inc = pending[tb] < 0 ? -longint'(bound) : longint'(bound);
        end else begin
          inc = pending[tb];
        end
        pending[tb] -= inc;
        if (pending[tb] == 0 && inc != 0) slews_done++;
        dom_total[tb] = add_signed(
            (dom_total[tb] + tick(
                n
            )) % MODULUS,
            (longint'(rate_word[tb]) + inc) < 0,
            wide_t'(abs64(
                longint'(rate_word[tb]) + inc))
        );
      end
    end
    free_total = (free_total + tick(n)) % MODULUS;
  endtask

  // random stimulus
  function automatic fz_time_t random_time();
    fz_time_t value;
    int kind;
    kind       = $urandom_range(0, 5);
    value.frac = $urandom();
    value.ns   = 30'($urandom_range(0, 999_999_999));
    case (kind)
      0: value.sec = {$urandom(), $urandom()};
      1: value.sec = 48'hFFFF_FFFF_FFFF;
      2: value.sec = 48'h0000_FFFF_FFFF;
      default: value.sec = 48'($urandom_range(0, 100));
    endcase
    if ($urandom_range(0, 2) == 0) value.ns = 30'(999_999_999 - $urandom_range(0, 2000));
    return value;
  endfunction

  function automatic fz_stime_t random_step();
    fz_stime_t value;
    value.neg  = $urandom_range(0, 1);
    value.frac = $urandom_range(0, 3) == 0 ? 32'd0 : $urandom();
    case ($urandom_range(
        0, 5
    ))
      0: value.ns = 30'd0;
      1: value.ns = 30'($urandom_range(1_000_000_000, 30'h3FFF_FFFF));
      2: value.ns = 30'(999_999_999 - $urandom_range(0, 10));
      default: value.ns = 30'($urandom_range(0, 999_999_999));
    endcase
    case ($urandom_range(
        0, 4
    ))
      0: value.sec = {$urandom(), $urandom()};
      1: value.sec = 48'($urandom_range(1, 3));
      default: value.sec = '0;
    endcase
    return value;
  endfunction

  function automatic longint random_slew();
    case ($urandom_range(
        0, 4
    ))
      0: return longint'($urandom_range(0, 100_000)) - 50_000;
      1: return longint'({$urandom(), $urandom()});
      2: return (longint'($urandom_range(0, 8)) << 32) - (longint'($urandom_range(0, 16)) << 31);
      default: return (longint'($urandom()) - longint'(32'h8000_0000)) * 8;
    endcase
  endfunction

  function automatic int random_rate();
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom();
      1: return 0;
      default: return int'($urandom_range(0, 2_000_000)) - 1_000_000;
    endcase
  endfunction

  function automatic cmd_t decode(input bit set, input bit step, input bit rate, input bit slew,
                                  input fz_time_t set_value, input fz_stime_t step_value,
                                  input int rate_value, input longint slew_value);
    cmd_t cmd;
    cmd = '{default: 0};
    cmd.set = set && set_value.ns < 30'd1_000_000_000;
    cmd.step = step && !set && step_value.ns < 30'd1_000_000_000;
    cmd.rate = rate;
    cmd.slew = slew;
    cmd.set_total = to_total(set_value);
    cmd.step_neg = step_value.neg;
    cmd.step_mag = wide_t'(step_value.sec) * SEC_UNIT + wide_t'(step_value.ns) * NS_UNIT
                 + wide_t'(step_value.frac);
    cmd.rate_word = rate_value;
    cmd.slew_value = slew_value;
    return cmd;
  endfunction

  task automatic drive(input int n);
    int density;
    bit [NUM_DOMAINS-1:0] sw_any;
    cmd_t cmd;
    density      = (n % 20_000 < 10_000) ? 40 : 400;
    sw_cmd       = '0;
    servo_cmd    = '0;
    expect_phase = '0;
    expect_sw_slew = '0;

    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      if (n >= BURST_AT && n < BURST_AT + BURST_CYCLES) begin
        shadow[tb].step_value = random_step();
        shadow[tb].slew_value = random_slew();
        sw_cmd.step[tb]       = $urandom_range(0, 1);
        sw_cmd.slew[tb]       = !sw_cmd.step[tb] || $urandom_range(0, 1);
        continue;
      end
      if ($urandom_range(0, 499) == 0) begin
        cfg.tb[tb].slew_bound = $urandom_range(0, 3) == 0 ? 31'($urandom()) :
            31'($urandom_range(0, 4096));
      end
      if ($urandom_range(0, density - 1) == 0) begin
        shadow[tb].set_value  = random_time();
        shadow[tb].step_value = random_step();
        shadow[tb].rate_word  = random_rate();
        shadow[tb].slew_value = random_slew();
        sw_cmd.set_time[tb]   = $urandom_range(0, 5) == 0;
        sw_cmd.step[tb]       = $urandom_range(0, 2) == 0;
        sw_cmd.rate[tb]       = $urandom_range(0, 2) == 0;
        sw_cmd.slew[tb]       = $urandom_range(0, 2) == 0;
      end
    end
    sw_cmd.snapshot = $urandom_range(0, 99) == 0;

    if ($urandom_range(0, density / 2) == 0) begin
      servo_cmd.valid      = 1'b1;
      servo_cmd.tb         = TB_W'($urandom_range(0, NUM_DOMAINS - 1));
      servo_cmd.step       = $urandom_range(0, 2) == 0;
      servo_cmd.rate       = $urandom_range(0, 1);
      servo_cmd.slew       = $urandom_range(0, 2) == 0;
      servo_cmd.step_value = random_step();
      servo_cmd.rate_word  = random_rate();
      servo_cmd.slew_value = random_slew();
      if ($urandom_range(0, 3) == 0) begin
        sw_cmd.rate[servo_cmd.tb]      = 1'b1;
        shadow[servo_cmd.tb].rate_word = random_rate();
      end
    end

    // expected effects
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      sw_any[tb] = sw_cmd.set_time[tb] | sw_cmd.step[tb] | sw_cmd.rate[tb] | sw_cmd.slew[tb];
      cmd        = '{default: 0};
      if (sw_any[tb]) begin
        cmd = decode(
            sw_cmd.set_time[tb],
            sw_cmd.step[tb],
            sw_cmd.rate[tb],
            sw_cmd.slew[tb],
            shadow[tb].set_value,
            shadow[tb].step_value,
            shadow[tb].rate_word,
            shadow[tb].slew_value
        );
      end else if (servo_cmd.valid && servo_cmd.tb == TB_W'(tb)) begin
        cmd = decode(
            1'b0,
            servo_cmd.step,
            servo_cmd.rate,
            servo_cmd.slew,
            shadow[tb].set_value,
            servo_cmd.step_value,
            servo_cmd.rate_word,
            servo_cmd.slew_value
        );
      end
      expect_phase[tb] = cmd.set | cmd.step | cmd.slew;
      expect_sw_slew[tb] = sw_cmd.slew[tb];
      if (sw_cmd.slew[tb]) begin
        expect_amount[tb] = shadow[tb].slew_value;
        sw_slews_seen++;
      end
      if (expect_phase[tb]) phase_changes[tb]++;
      scheduled[(n+STEP_DELAY)%HISTORY][tb] = cmd;
      bound_history[n%HISTORY][tb]          = cfg.tb[tb].slew_bound;
    end
    expect_done    = servo_cmd.valid && !sw_any[servo_cmd.tb];
    expect_dropped = servo_cmd.valid && sw_any[servo_cmd.tb];
    if (expect_dropped) drops_seen++;
    if (sw_cmd.snapshot) begin
      snapshot_due                = 1'b1;
      snapshot_expected.free_time = to_time(free_total);
      snapshot_expected.count     = free_total[79:0];
      for (int tb = 0; tb < NUM_DOMAINS; tb++) snapshot_expected.dom[tb] = to_time(dom_total[tb]);
    end
  endtask

  task automatic model_reset();
    free_total = '0;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      dom_total[tb]  = '0;
      rate_word[tb]  = 0;
      pending[tb]    = 0;
      epoch[tb]      = '0;
      jumped[tb]     = 1'b0;
      seen_total[tb] = '0;
      for (int h = 0; h < HISTORY; h++) begin
        scheduled[h][tb]     = '{default: 0};
        bound_history[h][tb] = cfg.tb[tb].slew_bound;
      end
    end
    snapshot_expected = '0;
    snapshot_seen     = 1'b1;
    snapshot_due      = 1'b0;
    expect_done       = 1'b0;
    expect_dropped    = 1'b0;
    expect_phase      = '0;
    expect_sw_slew    = '0;
  endtask

  // the epoch cannot reach its carries in a run, so the second run starts it just below them
  task automatic preset_epochs(input bit on);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      epoch_preset[tb] = '0;
      if (on)
        epoch_preset[tb] = {
          tb == 0 ? 32'hFFFF_FFFF : $urandom(), 32'hFFFF_FFFF - $urandom_range(0, 7)
        };
    end
    force u_dut.g_base[0].u_base.epoch_lo_r = epoch_preset[0][31:0];
    force u_dut.g_base[0].u_base.epoch_lo_skew_r = {3{epoch_preset[0][31:0]}};
    force u_dut.g_base[0].u_base.epoch_hi_r = epoch_preset[0][63:32];
    force u_dut.g_base[0].u_base.epoch_hi_skew_r = {2{epoch_preset[0][63:32]}};
    force u_dut.g_base[1].u_base.epoch_lo_r = epoch_preset[1][31:0];
    force u_dut.g_base[1].u_base.epoch_lo_skew_r = {3{epoch_preset[1][31:0]}};
    force u_dut.g_base[1].u_base.epoch_hi_r = epoch_preset[1][63:32];
    force u_dut.g_base[1].u_base.epoch_hi_skew_r = {2{epoch_preset[1][63:32]}};
    force u_dut.g_base[2].u_base.epoch_lo_r = epoch_preset[2][31:0];
    force u_dut.g_base[2].u_base.epoch_lo_skew_r = {3{epoch_preset[2][31:0]}};
    force u_dut.g_base[2].u_base.epoch_hi_r = epoch_preset[2][63:32];
    force u_dut.g_base[2].u_base.epoch_hi_skew_r = {2{epoch_preset[2][63:32]}};
    force u_dut.g_base[3].u_base.epoch_lo_r = epoch_preset[3][31:0];
    force u_dut.g_base[3].u_base.epoch_lo_skew_r = {3{epoch_preset[3][31:0]}};
    force u_dut.g_base[3].u_base.epoch_hi_r = epoch_preset[3][63:32];
    force u_dut.g_base[3].u_base.epoch_hi_skew_r = {2{epoch_preset[3][63:32]}};
  endtask

  task automatic release_epochs();
    release u_dut.g_base[0].u_base.epoch_lo_r;
    release u_dut.g_base[0].u_base.epoch_lo_skew_r;
    release u_dut.g_base[0].u_base.epoch_hi_r;
    release u_dut.g_base[0].u_base.epoch_hi_skew_r;
    release u_dut.g_base[1].u_base.epoch_lo_r;
    release u_dut.g_base[1].u_base.epoch_lo_skew_r;
    release u_dut.g_base[1].u_base.epoch_hi_r;
    release u_dut.g_base[1].u_base.epoch_hi_skew_r;
    release u_dut.g_base[2].u_base.epoch_lo_r;
    release u_dut.g_base[2].u_base.epoch_lo_skew_r;
    release u_dut.g_base[2].u_base.epoch_hi_r;
    release u_dut.g_base[2].u_base.epoch_hi_skew_r;
    release u_dut.g_base[3].u_base.epoch_lo_r;
    release u_dut.g_base[3].u_base.epoch_lo_skew_r;
    release u_dut.g_base[3].u_base.epoch_hi_r;
    release u_dut.g_base[3].u_base.epoch_hi_skew_r;
  endtask

  task automatic run_from_reset(input int length, input bit preset);
    sw_cmd    = '0;
    servo_cmd = '0;
    rst_n     = 1'b0;
    preset_epochs(preset);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    release_epochs();
    model_reset();
    for (int n = 0; n < length; n++) begin
      cycle = n;
      check_bus();
      check_responses();
      if (snapshot_due) snapshot_due = 1'b0;
      drive(n);
      advance(n);
      @(negedge clk);
    end
  endtask

  // cycle watchdog
  int watchdog_count = 0;
  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count > WATCHDOG) $fatal(1, "tb_phc: watchdog expired");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg           = '0;
    sw_cmd        = '0;
    shadow        = '0;
    servo_cmd     = '0;
    checks        = 0;
    steps_seen    = 0;
    sets_seen     = 0;
    drops_seen    = 0;
    slews_done    = 0;
    sw_slews_seen = 0;
    phase_changes = '{default: 0};
    for (int tb = 0; tb < NUM_DOMAINS; tb++) cfg.tb[tb].slew_bound = 31'd1000;
    @(negedge clk);
    run_from_reset(RESET_AT, 1'b0);
    run_from_reset(CYCLES - RESET_AT, 1'b1);
    if (steps_seen < 100 || sets_seen < 20 || drops_seen < 10 || slews_done < 20 || sw_slews_seen < 20) begin
      $fatal(1, "tb_phc: stimulus too thin (steps %0d, sets %0d, drops %0d, slews %0d, software slews %0d)",
             steps_seen, sets_seen, drops_seen, slews_done, sw_slews_seen);
    end
    // the second run must take every time base across the carry out of the low epoch word
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      if (epoch[tb][63:32] == epoch_preset[tb][63:32]) begin
        $fatal(1, "tb_phc: time base %0d epoch never carried (%h to %h)", tb, epoch_preset[tb],
               epoch[tb]);
      end
    end
    $display("tb_phc: %0d checks passed", checks);
    $finish;
  end

endmodule
