module tb_pps_reset;
  import fz_pkg::*;

  typedef logic [127:0] wide_t;

  localparam int UNITS = 96;
  localparam int GROUPS = 4;
  localparam int GROUP_SIZE = UNITS / GROUPS;
  localparam int MID_GROUP = 3;
  localparam int SEGMENTS = 2;
  localparam int CYCLES = 320;
  localparam int WATCHDOG = CYCLES + 100;
  localparam int ERROR_LIMIT = 20;

  // reset cycles of each group, and the cycle of the later one-cycle reset of the last group
  localparam int RESET_LENGTH[GROUPS] = '{1, 2, 3, 1};
  localparam int MID_RESET = 150;

  // schedule of each segment, in cycles after its reset ends
  localparam int OUTPUT_ON = 20;
  localparam int INPUT_ON = 40;
  localparam int EDGE_AT = 48;
  localparam int EDGE_JITTER = 8;
  localparam int PIN_HIGH = 30;
  localparam int REPORT_SLACK = 40;

  localparam wide_t SEC_UNIT = 128'd1_000_000_000 << 32;
  localparam wide_t MODULUS = SEC_UNIT << 48;
  localparam wide_t TICK = 128'h3_3333_3333;
  localparam wide_t STAMP_SEC = 128'd1_000_000_000 << 16;
  localparam wide_t STAMP_MODULUS = STAMP_SEC << 48;
  localparam wide_t SYNC_DELAY = 128'd314_573;
  localparam wide_t COUNT_MASK = (128'd1 << 80) - 1;

  // register reset values of the Registers chapter
  localparam logic [7:0] FILTER_DEFAULT = 8'd4;
  localparam logic [29:0] WINDOW_DEFAULT = 30'd100_000;
  localparam logic [31:0] WIDTH_DEFAULT = 32'd31_250_000;

  logic clk = 1'b0;
  logic [UNITS-1:0] rst_n = '0;
  fz_cfg_t cfg[UNITS];
  logic [NUM_DOMAINS-1:0] pps_enable_nxt[UNITS];
  fz_time_bus_t time_bus;
  logic [UNITS-1:0] pps_pin = '0;
  logic [NUM_DOMAINS-1:0] pps_out[UNITS];
  logic [UNITS-1:0] meas_valid;
  logic [UNITS-1:0] meas_ready = '0;
  fz_meas_t meas[UNITS];
  logic [UNITS-1:0] report_valid;
  logic [UNITS-1:0] report_ready = '0;
  fz_input_ts_t report[UNITS];
  logic [UNITS-1:0] pps_rejected;
  logic [UNITS-1:0] event_rejected;

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    fz_pps u_dut (
        .i_clk           (clk),
        .i_rst_n         (rst_n[unit]),
        .i_cfg           (cfg[unit]),
        .i_time_bus      (time_bus),
        .i_pps_enable_nxt(pps_enable_nxt[unit]),
        .i_pps           (pps_pin[unit]),
        .i_event         (2'b00),
        .o_pps           (pps_out[unit]),
        .o_pps_meas_valid(meas_valid[unit]),
        .i_pps_meas_ready(meas_ready[unit]),
        .o_pps_meas      (meas[unit]),
        .o_input_ts_valid(report_valid[unit]),
        .i_input_ts_ready(report_ready[unit]),
        .o_input_ts      (report[unit]),
        .o_pps_rejected  (pps_rejected[unit]),
        .o_event_rejected(event_rejected[unit])
    );
  end

  always #5 clk = ~clk;

  // xorshift64, so that both simulators draw the same stimulus from one seed
  longint unsigned draw_state;

  function automatic longint unsigned draw();
    draw_state ^= draw_state << 13;
    draw_state ^= draw_state >> 7;
    draw_state ^= draw_state << 17;
    return draw_state;
  endfunction

  function automatic int draw_range(input int low, input int high);
    return low + int'(draw() % longint'(high - low + 1));
  endfunction

  int checks = 0;
  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("tb_pps_reset: %s", what);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_pps_reset: too many mismatches");
  endtask

  task automatic check(input bit good, input string what);
    checks++;
    if (!good) fail(what);
  endtask

  // time bus model: whole totals in units of 2^-32 ns
  function automatic fz_time_t time_of(input wide_t total);
    fz_time_t value;
    value.sec = 48'(total / SEC_UNIT);
    value.ns = 30'((total % SEC_UNIT) >> 32);
    value.frac = total[31:0];
    return value;
  endfunction

  function automatic wide_t total_of(input fz_time_t value);
    return wide_t'(value.sec) * SEC_UNIT + (wide_t'(value.ns) << 32) + wide_t'(value.frac);
  endfunction

  fz_time_bus_t bus_history[CYCLES+8];

  // each time base reaches a second boundary, time base 3 the wrap of seconds, between the given
  // cycle and the one before
  task automatic build_bus(input int boundary[NUM_DOMAINS]);
    wide_t free_total;
    wide_t dom_total[NUM_DOMAINS];
    fz_epoch_t epoch[NUM_DOMAINS];
    free_total = ((wide_t'(draw()) & 48'hFFFF_FFFF_FFFF) * SEC_UNIT + wide_t'(draw()) % SEC_UNIT) % MODULUS;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      wide_t second = tb == 3 ? 128'd0 : wide_t'(draw() % 64'h1_0000_0000_0000);
      dom_total[tb] = second * SEC_UNIT + wide_t'(draw()) % TICK + MODULUS;
      for (int cycle = 0; cycle < boundary[tb]; cycle++) dom_total[tb] -= TICK + (cycle % 5 == 3 ? 128'd1 : 128'd0);
      dom_total[tb] = dom_total[tb] % MODULUS;
      epoch[tb] = fz_epoch_t'(draw() % 1_000_000);
    end
    for (int cycle = 0; cycle < CYCLES + 8; cycle++) begin
      wide_t step;
      bus_history[cycle].free_time = time_of(free_total);
      bus_history[cycle].count = fz_count_t'(free_total & COUNT_MASK);
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        bus_history[cycle].dom[tb] = time_of(dom_total[tb]);
        bus_history[cycle].epoch[tb] = epoch[tb];
      end
      step = TICK + (cycle % 5 == 3 ? 128'd1 : 128'd0);
      free_total = (free_total + step) % MODULUS;
      for (int tb = 0; tb < NUM_DOMAINS; tb++) dom_total[tb] = (dom_total[tb] + step) % MODULUS;
    end
  endtask

  // per unit and segment settings
  int reset_end[UNITS][SEGMENTS];
  int edge_cycle[UNITS][SEGMENTS];
  logic [7:0] filter[UNITS][SEGMENTS];
  logic [31:0] board_delay[UNITS][SEGMENTS];
  logic [NUM_DOMAINS-1:0] source_mask[UNITS][SEGMENTS];
  logic [31:0] width[UNITS][SEGMENTS][NUM_DOMAINS];
  logic [29:0] compensation[UNITS][SEGMENTS][NUM_DOMAINS];

  function automatic int group_of(input int unit);
    return unit / GROUP_SIZE;
  endfunction

  function automatic int segments_of(input int unit);
    return group_of(unit) == MID_GROUP ? 2 : 1;
  endfunction

  function automatic bit in_reset(input int unit, input int cycle);
    if (cycle < RESET_LENGTH[group_of(unit)]) return 1'b1;
    return group_of(unit) == MID_GROUP && cycle == MID_RESET;
  endfunction

  // the segment whose reset has ended by this cycle, -1 before the first
  function automatic int segment_at(input int unit, input int cycle);
    int segment = -1;
    for (int index = 0; index < segments_of(unit); index++) if (cycle >= reset_end[unit][index]) segment = index;
    return segment;
  endfunction

  // the register file's view: reset values, then the outputs and the input switched on in turn
  function automatic fz_cfg_t config_at(input int unit, input int cycle);
    fz_cfg_t value = '0;
    int segment;
    int since;
    value.global_cfg.pps_filter = FILTER_DEFAULT;
    value.global_cfg.pps_window = WINDOW_DEFAULT;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) value.tb[tb].pps_width = WIDTH_DEFAULT;
    segment = segment_at(unit, cycle);
    if (segment < 0) return value;
    since = cycle - reset_end[unit][segment];
    if (since >= OUTPUT_ON) begin
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        value.tb[tb].pps_enable = 1'b1;
        value.tb[tb].pps_width = width[unit][segment][tb];
        value.tb[tb].pps_compensation = compensation[unit][segment][tb];
      end
    end
    if (since >= INPUT_ON) begin
      value.global_cfg.pps_in_enable = 1'b1;
      value.global_cfg.pps_filter = filter[unit][segment];
      value.global_cfg.pps_in_delay = board_delay[unit][segment];
      for (int tb = 0; tb < NUM_DOMAINS; tb++) value.tb[tb].source_pps = source_mask[unit][segment][tb];
    end
    return value;
  endfunction

  // the register is reset at the reset edge, so its next value in a reset cycle is the reset value
  function automatic logic [NUM_DOMAINS-1:0] enable_next(input int unit, input int cycle);
    fz_cfg_t value = config_at(unit, cycle + 1);
    logic [NUM_DOMAINS-1:0] enables;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) enables[tb] = value.tb[tb].pps_enable;
    return enables;
  endfunction

  function automatic bit pin_at(input int unit, input int cycle);
    int segment = segment_at(unit, cycle);
    if (segment < 0) return 1'b0;
    return cycle >= edge_cycle[unit][segment] && cycle < edge_cycle[unit][segment] + PIN_HIGH;
  endfunction

  // the first report and measurement of the last group stay waiting until its second reset
  function automatic bit ready_at(input int unit, input int cycle);
    return !(group_of(unit) == MID_GROUP && segment_at(unit, cycle) == 0);
  endfunction

  task automatic draw_settings();
    for (int unit = 0; unit < UNITS; unit++) begin
      reset_end[unit][0] = RESET_LENGTH[group_of(unit)];
      reset_end[unit][1] = MID_RESET + 1;
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        edge_cycle[unit][segment] = reset_end[unit][segment] + EDGE_AT + draw_range(0, EDGE_JITTER - 1);
        filter[unit][segment] = 8'(draw_range(0, 6));
        board_delay[unit][segment] = 32'(draw_range(0, 1 << 20));
        source_mask[unit][segment] = 4'(draw_range(1, 15));
        for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
          width[unit][segment][tb] = 32'(draw_range(0, 40));
          compensation[unit][segment][tb] = draw_range(0, 3) == 0 ? 30'd0 : 30'(draw_range(1, 40));
        end
      end
      // a pulse of time base 0 still high at the second reset
      if (group_of(unit) == MID_GROUP) width[unit][0][0] = WIDTH_DEFAULT;
    end
  endtask

  // expected results of the Pulse per second chapter
  function automatic fz_ts_t stamp_of(input fz_time_t value, input logic [31:0] delay);
    wide_t units;
    wide_t rest;
    fz_ts_t stamp;
    units = (total_of(value) >> 16) + STAMP_MODULUS - SYNC_DELAY - wide_t'(delay);
    units = units % STAMP_MODULUS;
    rest = units % STAMP_SEC;
    stamp.sec = 48'(units / STAMP_SEC);
    stamp.ns = 30'(rest >> 16);
    stamp.frac = rest[15:0];
    return stamp;
  endfunction

  function automatic fz_input_ts_t report_of(input int unit, input int segment, input int cycle);
    fz_input_ts_t value;
    value.source = 2'd0;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      value.epoch[tb] = bus_history[cycle].epoch[tb];
      value.ts[tb] = stamp_of(bus_history[cycle].dom[tb], board_delay[unit][segment]);
    end
    return value;
  endfunction

  function automatic fz_meas_t meas_of(input int unit, input int segment, input int cycle, input int tb);
    fz_ts_t stamp;
    longint theta;
    fz_meas_t value = '0;
    stamp = stamp_of(bus_history[cycle].dom[tb], board_delay[unit][segment]);
    if (stamp.ns < 30'd500_000_000) theta = longint'(stamp.ns) * 65536 + longint'(stamp.frac);
    else theta = (longint'(stamp.ns) - 64'sd1_000_000_000) * 65536 + longint'(stamp.frac);
    value.tb = fz_tb_t'(tb);
    value.kind = MEAS_PPS;
    value.epoch = bus_history[cycle].epoch[tb];
    value.master_to_slave = 2 * theta;
    value.slave_to_master = -2 * theta;
    value.offset = 2 * theta;
    return value;
  endfunction

  // a threshold crossing of the bus between cycle - 1 and cycle
  function automatic bit crossing(input int cycle, input int tb, input logic [29:0] comp);
    fz_time_t now = bus_history[cycle].dom[tb];
    fz_time_t previous = bus_history[cycle-1].dom[tb];
    logic [29:0] threshold = comp == 0 ? 30'd0 : 30'(NS_PER_SEC - 64'(comp));
    if (now.sec == previous.sec) return previous.ns < threshold && now.ns >= threshold;
    if (now.sec == previous.sec + 48'd1) return previous.ns < threshold || now.ns >= threshold;
    return 1'b0;
  endfunction

  // scoreboard of each unit
  int pulse_left[UNITS][NUM_DOMAINS];
  bit report_expected[UNITS];
  bit report_taken[UNITS];
  bit report_shown[UNITS];
  fz_input_ts_t report_held[UNITS];
  int report_cycle[UNITS];
  int meas_next[UNITS];
  int meas_cycle[UNITS][NUM_DOMAINS];
  fz_meas_t meas_held[UNITS];
  bit meas_shown[UNITS];
  int edge_segment[UNITS];
  int reports_taken = 0;
  int meas_taken = 0;
  int held_through_reset = 0;
  int pulses_seen = 0;
  int pulses_cut = 0;
  int borrows = 0;
  int wraps = 0;
  int late_sync = 0;

  function automatic int next_source(input int unit, input int after);
    for (int tb = after; tb < NUM_DOMAINS; tb++) if (source_mask[unit][edge_segment[unit]][tb]) return tb;
    return NUM_DOMAINS;
  endfunction

  // F of the glitch filter for the waiting edge
  function automatic int stable_cycles(input int unit);
    int value = int'(filter[unit][edge_segment[unit]]);
    return value == 0 ? 1 : value;
  endfunction

  function automatic string report_text(input fz_input_ts_t value);
    string text = $sformatf("source %0d", value.source);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      text = {text, $sformatf(", tb %0d %0d.%09d+%0d/65536 epoch %0d", tb, value.ts[tb].sec, value.ts[tb].ns,
                              value.ts[tb].frac, value.epoch[tb])};
    end
    return text;
  endfunction

  function automatic string meas_text(input fz_meas_t value);
    return $sformatf("tb %0d kind %0d epoch %0d saturated %b offsets %0d/%0d/%0d/%0d", value.tb, value.kind,
                     value.epoch, value.saturated, value.master_to_slave, value.slave_to_master, value.delay,
                     value.offset);
  endfunction

  // the cycle k of the chapter's rule that gives this report, or -1
  function automatic int report_match(input int unit, input fz_input_ts_t seen);
    int pin_cycle = edge_cycle[unit][edge_segment[unit]];
    for (int sync = 2; sync <= 3; sync++) begin
      if (seen == report_of(unit, edge_segment[unit], pin_cycle + sync)) return pin_cycle + sync;
    end
    return -1;
  endfunction

  function automatic int meas_match(input int unit, input int tb, input fz_meas_t seen);
    int pin_cycle = edge_cycle[unit][edge_segment[unit]];
    for (int sync = 2; sync <= 3; sync++) begin
      if (seen == meas_of(unit, edge_segment[unit], pin_cycle + sync, tb)) return pin_cycle + sync;
    end
    return -1;
  endfunction

  task automatic finish_edge(input int unit);
    if (!report_expected[unit]) return;
    check(report_shown[unit], $sformatf("unit %0d: edge of cycle %0d never reported", unit,
                                         edge_cycle[unit][edge_segment[unit]]));
    if (ready_at(unit, edge_cycle[unit][edge_segment[unit]])) begin
      check(meas_next[unit] == NUM_DOMAINS, $sformatf("unit %0d: measurement of time base %0d missing", unit,
                                                      meas_next[unit]));
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        if (source_mask[unit][edge_segment[unit]][tb] && meas_cycle[unit][tb] >= 0) begin
          check(meas_cycle[unit][tb] == report_cycle[unit], $sformatf(
                "unit %0d: measurement of time base %0d from cycle %0d, report from cycle %0d", unit, tb,
                meas_cycle[unit][tb], report_cycle[unit]));
        end
      end
    end else begin
      check(meas_shown[unit], $sformatf("unit %0d: no measurement shown before the reset", unit));
      if (report_shown[unit] && meas_shown[unit]) held_through_reset++;
    end
    report_expected[unit] = 1'b0;
    report_shown[unit] = 1'b0;
    meas_shown[unit] = 1'b0;
  endtask

  task automatic start_edge(input int unit, input int segment);
    report_expected[unit] = 1'b1;
    report_taken[unit] = 1'b0;
    report_shown[unit] = 1'b0;
    report_cycle[unit] = -1;
    meas_shown[unit] = 1'b0;
    edge_segment[unit] = segment;
    meas_next[unit] = next_source(unit, 0);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) meas_cycle[unit][tb] = -1;
  endtask

  // outputs of one unit in one cycle, taken at the edge that ends it
  task automatic check_unit(input int unit, input int cycle);
    fz_cfg_t now = config_at(unit, cycle);
    int segment = segment_at(unit, cycle);
    int pin_cycle;
    int deadline;

    // in reset: enables clear since the first reset edge
    if (in_reset(unit, cycle)) begin
      if (cycle > 0 && segment < 0) begin
        check(pps_out[unit] == '0, $sformatf("unit %0d: o_pps %b in reset cycle %0d", unit, pps_out[unit], cycle));
      end
      return;
    end

    // 1pps outputs
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      bit expected = now.tb[tb].pps_enable && pulse_left[unit][tb] > 0;
      check(pps_out[unit][tb] === expected, $sformatf(
            "unit %0d: o_pps[%0d] %b in cycle %0d, %0d after reset, %b expected", unit, tb, pps_out[unit][tb], cycle,
            cycle - reset_end[unit][segment], expected));
      if (expected && pps_out[unit][tb] && pulse_left[unit][tb] == 1) pulses_seen++;
    end

    check(pps_rejected[unit] === 1'b0, $sformatf("unit %0d: o_pps_rejected in cycle %0d", unit, cycle));
    check(event_rejected[unit] === 1'b0, $sformatf("unit %0d: o_event_rejected in cycle %0d", unit, cycle));

    // report
    pin_cycle = report_expected[unit] ? edge_cycle[unit][edge_segment[unit]] : 0;
    deadline = pin_cycle + 3 + stable_cycles(unit) + REPORT_SLACK;
    if (report_valid[unit] !== 1'b0) begin
      if (!report_expected[unit] || report_taken[unit]) begin
        fail($sformatf("unit %0d: report valid in cycle %0d, %0d after reset, with no edge waiting", unit, cycle,
                       cycle - reset_end[unit][segment]));
      end else if (report_shown[unit]) begin
        check(report[unit] == report_held[unit], $sformatf("unit %0d: waiting report changed in cycle %0d", unit,
                                                            cycle));
      end else begin
        int k = report_match(unit, report[unit]);
        check(cycle >= pin_cycle + 2 + stable_cycles(unit), $sformatf(
              "unit %0d: report in cycle %0d, before the filter can accept the edge of cycle %0d", unit, cycle,
              pin_cycle));
        check(k >= 0, $sformatf("unit %0d: report %s, pin high from cycle %0d, expected %s (k = m + 2)", unit,
                                report_text(report[unit]), pin_cycle,
                                report_text(report_of(unit, edge_segment[unit], pin_cycle + 2))));
        report_shown[unit] = 1'b1;
        report_held[unit] = report[unit];
        report_cycle[unit] = k;
        if (k == pin_cycle + 3) late_sync++;
        if (k >= 0) begin
          for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
            if (report[unit].ts[tb].sec != bus_history[k].dom[tb].sec) borrows++;
            if (bus_history[k].dom[tb].sec == 48'd0 && report[unit].ts[tb].sec == '1) wraps++;
          end
        end
      end
      if (report_ready[unit] && report_expected[unit]) begin
        report_taken[unit] = 1'b1;
        reports_taken++;
      end
    end else if (report_shown[unit] && !report_taken[unit]) begin
      fail($sformatf("unit %0d: waiting report withdrawn in cycle %0d", unit, cycle));
    end
    if (report_expected[unit] && !report_shown[unit] && cycle > deadline) begin
      fail($sformatf("unit %0d: no report by cycle %0d for the edge of cycle %0d", unit, cycle, pin_cycle));
      report_shown[unit] = 1'b1;
      report_taken[unit] = 1'b1;
    end

    // measurements, in order of time base
    if (meas_valid[unit] !== 1'b0) begin
      if (!report_expected[unit] || meas_next[unit] >= NUM_DOMAINS) begin
        fail($sformatf("unit %0d: measurement valid in cycle %0d, %0d after reset, with none waiting", unit, cycle,
                       cycle - reset_end[unit][segment]));
      end else if (meas_shown[unit] && !meas_ready[unit]) begin
        check(meas[unit] == meas_held[unit], $sformatf("unit %0d: waiting measurement changed in cycle %0d", unit,
                                                        cycle));
      end else begin
        int k = meas_match(unit, meas_next[unit], meas[unit]);
        check(k >= 0, $sformatf("unit %0d: measurement %s, pin high from cycle %0d, expected %s (k = m + 2)", unit,
                                meas_text(meas[unit]), pin_cycle,
                                meas_text(meas_of(unit, edge_segment[unit], pin_cycle + 2, meas_next[unit]))));
        meas_cycle[unit][meas_next[unit]] = k;
        meas_shown[unit] = 1'b1;
        meas_held[unit] = meas[unit];
        if (meas_ready[unit]) begin
          meas_taken++;
          meas_shown[unit] = 1'b0;
          meas_next[unit] = next_source(unit, meas_next[unit] + 1);
        end
      end
    end else if (meas_shown[unit] && !meas_ready[unit]) begin
      fail($sformatf("unit %0d: waiting measurement withdrawn in cycle %0d", unit, cycle));
    end
    if (report_expected[unit] && meas_next[unit] < NUM_DOMAINS && !meas_shown[unit] && cycle > deadline) begin
      fail($sformatf("unit %0d: measurement of time base %0d missing by cycle %0d", unit, meas_next[unit], cycle));
      meas_next[unit] = NUM_DOMAINS;
    end
  endtask

  // the pulse model moves on to the next cycle; a reset empties it
  task automatic advance_unit(input int unit, input int cycle);
    fz_cfg_t now = config_at(unit, cycle);
    fz_cfg_t crossed = config_at(unit, cycle - 1);
    fz_cfg_t configured = config_at(unit, cycle - 2);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      if (in_reset(unit, cycle - 1)) begin
        if (pulse_left[unit][tb] > 0) pulses_cut++;
        pulse_left[unit][tb] = 0;
      end else if (!now.tb[tb].pps_enable) begin
        pulse_left[unit][tb] = 0;
      end else if (crossing(cycle - 1, tb, crossed.tb[tb].pps_compensation)) begin
        pulse_left[unit][tb] = configured.tb[tb].pps_width == 0 ? 1 : int'(configured.tb[tb].pps_width);
      end else if (pulse_left[unit][tb] > 0) begin
        pulse_left[unit][tb]--;
      end
    end
    if (in_reset(unit, cycle)) finish_edge(unit);
    for (int segment = 0; segment < segments_of(unit); segment++) begin
      if (cycle == edge_cycle[unit][segment]) start_edge(unit, segment);
    end
  endtask

  // inputs of one cycle
  task automatic drive(input int cycle);
    logic [UNITS-1:0] resets;
    logic [UNITS-1:0] pins;
    logic [UNITS-1:0] readys;
    for (int unit = 0; unit < UNITS; unit++) begin
      resets[unit] = !in_reset(unit, cycle);
      pins[unit] = pin_at(unit, cycle);
      readys[unit] = ready_at(unit, cycle);
      cfg[unit] <= config_at(unit, cycle);
      pps_enable_nxt[unit] <= enable_next(unit, cycle);
    end
    time_bus <= bus_history[cycle];
    rst_n <= resets;
    pps_pin <= pins;
    report_ready <= readys;
    meas_ready <= readys;
  endtask

  int cycle = 0;
  int seed = 1;
  bit started = 1'b0;
  int power_up_states = 0;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    draw_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hBF58_476D_1CE4_E5B9);
    repeat (4) void'(draw());
    draw_settings();
    // a pulse of time base 0 before the second reset, and borrows into seconds and across their wrap
    // at the first edge of units 0, GROUP_SIZE and UNITS - 1
    build_bus('{100, edge_cycle[0][0] + 2, edge_cycle[UNITS-1][1] + 2, edge_cycle[GROUP_SIZE][0] + 2});
    for (int unit = 0; unit < UNITS; unit++) begin
      report_expected[unit] = 1'b0;
      for (int tb = 0; tb < NUM_DOMAINS; tb++) pulse_left[unit][tb] = 0;
    end
    drive(0);
    started = 1'b1;
  end

  // outputs before the first clock edge, one value per unit if each starts from its own state
  initial begin
    logic [1023:0] shown[UNITS];
    #2;
    for (int unit = 0; unit < UNITS; unit++) begin
      shown[unit] = {report[unit], meas[unit], pps_out[unit], report_valid[unit], meas_valid[unit]};
      power_up_states++;
      for (int other = 0; other < unit; other++) begin
        if (shown[other] == shown[unit]) begin
          power_up_states--;
          break;
        end
      end
    end
    $display("tb_pps_reset: %0d units show %0d distinct output values before the first clock edge", UNITS,
             power_up_states);
  end

  // outputs are taken at the edge that ends a cycle, and inputs change at the falling edge inside it.
  // PPS_DRIVE_AT_RISE changes them just after the rising edge instead, as a flop on the same clock
  // would, so that a reset's release is already seen at the edge that samples it low.
  always @(posedge clk) begin
    if (started) begin
      for (int unit = 0; unit < UNITS; unit++) check_unit(unit, cycle);
      for (int unit = 0; unit < UNITS; unit++) advance_unit(unit, cycle + 1);
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "tb_pps_reset: watchdog expired");
      if (cycle >= CYCLES) wrap_up();
`ifdef PPS_DRIVE_AT_RISE
      else drive(cycle);
`endif
    end
  end

`ifndef PPS_DRIVE_AT_RISE
  always @(negedge clk) if (started) drive(cycle);
`endif

  task automatic wrap_up();
    for (int unit = 0; unit < UNITS; unit++) finish_edge(unit);
    check(power_up_states > UNITS / 2, $sformatf("only %0d distinct power-up outputs among %0d units",
                                                 power_up_states, UNITS));
    check(reports_taken == UNITS && held_through_reset == GROUP_SIZE && pulses_cut >= GROUP_SIZE &&
          pulses_seen > 0 && borrows > 0 && wraps > 0, $sformatf(
          "stimulus too thin: %0d reports, %0d held, %0d pulses ended, %0d cut, %0d borrows, %0d wraps", reports_taken,
          held_through_reset, pulses_seen, pulses_cut, borrows, wraps));
    $display("tb_pps_reset: %0d reports and %0d measurements taken, %0d held through a reset", reports_taken,
             meas_taken, held_through_reset);
    $display("tb_pps_reset: %0d pulses ended, %0d cut by a reset, %0d borrows, %0d across the wrap of seconds",
             pulses_seen, pulses_cut, borrows, wraps);
    $display("tb_pps_reset: %0d edges seen at k = m + 3", late_sync);
    if (errors != 0) $fatal(1, "tb_pps_reset: %0d checks failed", errors);
    $display("tb_pps_reset: %0d checks passed", checks);
    $finish;
  endtask

endmodule
