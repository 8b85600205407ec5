// one pair of clocks around one held register, with its own resets, source values and checks
module tb_cdc_hold_case #(
    parameter int     CASE_INDEX  = 0,
    parameter longint SRC_PERIOD  = 64'd3_200_000,
    parameter longint DST_PERIOD  = 64'd2_560_000,
    parameter bit     ALIGNED     = 1'b0,
    parameter int     CYCLES      = 20_000
) (
    input  int i_seed,
    output int o_checks,
    output int o_errors,
    output bit o_done
);
  import fz_cdc_tb_pkg::*;

  timeunit 1fs; timeprecision 1fs;

  localparam int WIDTH = 32;
  localparam logic [WIDTH-1:0] RESET_VALUE = 32'hC35A_0FF0;
  localparam longint RUN_TIME = longint'(CYCLES) * CORE_PERIOD;
  localparam longint SLOT_TIME = 64'd2_400_000_000;
  localparam longint LATENCY = 6 * DST_PERIOD + 3 * SRC_PERIOD;
  localparam longint FALL_LATENCY = 6 * DST_PERIOD + 3 * SRC_PERIOD;
  localparam longint LIVE_LATENCY = 9 * DST_PERIOD + 6 * SRC_PERIOD;
  localparam int ERROR_LIMIT = 20;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_rst_n = 1'b0;
  logic dst_rst_n = 1'b0;
  logic [WIDTH-1:0] src_data = '0;
  logic [WIDTH-1:0] dst_data;
  logic dst_valid;
  logic dst_update;

  fz_cdc_hold #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .i_src_clk   (src_clk),
      .i_src_rst_n (src_rst_n),
      .i_src_data  (src_data),
      .i_dst_clk   (dst_clk),
      .i_dst_rst_n (dst_rst_n),
      .o_dst_data  (dst_data),
      .o_dst_valid (dst_valid),
      .o_dst_update(dst_update)
  );

  int unsigned src_state;
  int unsigned reset_state;
  longint src_phase;
  longint dst_phase;
  bit running = 1'b0;
  bit done_r = 1'b0;
  int checks = 0;
  int errors = 0;

  assign o_done = done_r;

  task automatic fail(input string what);
    errors++;
    $error("tb_cdc_hold: case %0d at %0t fs: %s", CASE_INDEX, $time, what);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_cdc_hold: too many mismatches");
  endtask

  // free-running clocks from seed-chosen phases
  initial begin
    int unsigned phase_state;
    src_state = seed_state(i_seed, 4 * CASE_INDEX + 100);
    reset_state = seed_state(i_seed, 4 * CASE_INDEX + 101);
    phase_state = seed_state(i_seed, 4 * CASE_INDEX + 102);
    src_phase = ALIGNED ? SRC_PERIOD : SRC_PERIOD + longint'(draw(phase_state)) % SRC_PERIOD;
    dst_phase = ALIGNED ? SRC_PERIOD : DST_PERIOD + longint'(draw(phase_state)) % DST_PERIOD;
    running = 1'b1;
  end

  initial begin
    wait (running);
    #(src_phase);
    forever begin
      src_clk = 1'b1;
      #(SRC_PERIOD / 2);
      src_clk = 1'b0;
      #(SRC_PERIOD - SRC_PERIOD / 2);
    end
  end

  initial begin
    wait (running);
    #(dst_phase);
    forever begin
      dst_clk = 1'b1;
      #(DST_PERIOD / 2);
      dst_clk = 1'b0;
      #(DST_PERIOD - DST_PERIOD / 2);
    end
  end

  // resets of either side alone or both, each side's taken at its own falling edge
  bit src_reset_request = 1'b0;
  bit dst_reset_request = 1'b0;
  int src_reset_length = 0;
  int dst_reset_length = 0;
  int resets_src = 0;
  int resets_dst = 0;
  int resets_both = 0;
  int one_edge_src = 0;
  int one_edge_dst = 0;

  initial begin
    longint slot_start;
    int kind;
    wait (running);
    #(20 * CORE_PERIOD);
    slot_start = $time;
    while ($time + SLOT_TIME < RUN_TIME) begin
      #(SLOT_TIME / 2 + longint'(draw(reset_state)) % (SLOT_TIME / 4));
      kind = draw_range(reset_state, 0, 2);
      if (kind != 1) begin
        src_reset_length = draw_range(reset_state, 1, 6);
        // a reset of one source edge alone while the source changes, in every case
        if (kind == 0 && one_edge_src == 0 && source_changing()) src_reset_length = 1;
        if (kind == 0 && src_reset_length == 1 && source_changing()) one_edge_src++;
        src_reset_request = 1'b1;
      end
      if (kind == 2) #(longint'(draw(reset_state)) % (4 * CORE_PERIOD));
      if (kind != 0) begin
        dst_reset_length = draw_range(reset_state, 1, 6);
        if (kind == 1 && one_edge_dst == 0 && source_changing()) dst_reset_length = 1;
        if (kind == 1 && dst_reset_length == 1 && source_changing()) one_edge_dst++;
        dst_reset_request = 1'b1;
      end
      if (kind == 0) resets_src++;
      else if (kind == 1) resets_dst++;
      else resets_both++;
      slot_start += SLOT_TIME;
      if (slot_start > $time) #(slot_start - $time);
    end
    #(200 * CORE_PERIOD);
    done_r = 1'b1;
  end

  // source values: each change is a new value, kept with the source edge that first samples it
  logic [WIDTH-1:0] history_value[$];
  longint history_time[$];
  int index_of[logic [WIDTH-1:0]];
  int serial = 0;
  int change_percent = 5;
  int src_cycles = 0;
  int src_low_edges = 20;
  bit src_low_prev = 1'b0;
  longint src_reset_start = 0;
  longint src_reset_end = 0;
  longint last_reset = 0;
  bit src_sampled_valid = 1'b0;
  logic [WIDTH-1:0] src_sampled = '0;

  function automatic bit source_changing();
    return change_percent != 0;
  endfunction

  always @(negedge src_clk) begin
    src_cycles++;
    if (src_reset_request) begin
      src_rst_n <= 1'b0;
      src_reset_request = 1'b0;
      src_low_edges = src_reset_length;
    end else if (src_low_edges == 0 && running) begin
      src_rst_n <= 1'b1;
    end
    if (src_cycles % 300 == 0) begin
      case (draw_range(src_state, 0, 3))
        0: change_percent = 100;
        1: change_percent = 0;
        2: change_percent = 40;
        default: change_percent = draw_range(src_state, 1, 5);
      endcase
    end
    if (draw_percent(src_state, change_percent)) begin
      serial++;
      src_data <= {16'(serial), 16'(draw(src_state))};
    end
  end

  always @(posedge src_clk) begin
    if (!src_sampled_valid || src_data !== src_sampled) begin
      history_value.push_back(src_data);
      history_time.push_back($time);
      index_of[src_data] = history_value.size() - 1;
      src_sampled = src_data;
      src_sampled_valid = 1'b1;
    end
    if (!src_rst_n) begin
      if (!src_low_prev) begin
        src_reset_start = $time;
        source_reset_seen();
      end
      if (src_low_edges > 0) src_low_edges--;
      src_reset_end = $time;
      last_reset = $time;
    end
    src_low_prev = !src_rst_n;
  end

  // destination
  int dst_low_edges = 20;
  bit dst_low_prev = 1'b0;
  int dst_cycle_started = 0;
  bit dst_cycle_started_reset = 1'b0;
  longint dst_edge_prev = 0;
  longint dst_cycle3_start = 0;
  logic [WIDTH-1:0] shown_prev = '0;
  bit valid_prev = 1'b0;
  int shown_index = -1;
  bit fall_pending = 1'b0;
  bit src_live_wait = 1'b1;
  int fall_pending_index = -1;
  bit started = 1'b0;
  int taken_values = 0;
  int updates = 0;
  int valid_falls = 0;
  longint worst_latency = 0;
  int latency_checks = 0;

  // a source reset must be seen as a fall of valid before anything newer is shown
  function automatic void source_reset_seen();
    src_live_wait = 1'b1;
    fall_pending = valid_prev;
    fall_pending_index = shown_index;
  endfunction

  always @(negedge dst_clk) begin
    if (dst_reset_request) begin
      dst_rst_n <= 1'b0;
      dst_reset_request = 1'b0;
      dst_low_edges = dst_reset_length;
    end else if (dst_low_edges == 0 && running) begin
      dst_rst_n <= 1'b1;
    end
  end

  always @(posedge dst_clk) begin
    longint now;
    int sampled_cycle;
    int index;
    longint deadline;
    now = $time;
    sampled_cycle = dst_cycle_started;
    if (!done_r && started) begin
      checks++;
      if (!dst_rst_n) begin
        if (dst_low_prev && (dst_data !== RESET_VALUE || dst_valid !== 1'b0 || dst_update !== 1'b0)) begin
          fail($sformatf("outputs %h/%b/%b in reset", dst_data, dst_valid, dst_update));
        end
      end else begin
        // a whole source value, or the reset value before the first one
        index = -2;
        if (index_of.exists(dst_data)) index = index_of[dst_data];
        else if (dst_data === RESET_VALUE && shown_index < 0) index = -1;
        if (index == -2) fail($sformatf("data %h was never a source value", dst_data));
        if (index >= 0 && index < shown_index) begin
          fail($sformatf("data %h older than the value shown before it", dst_data));
        end
        if (sampled_cycle <= 2 && dst_cycle_started_reset && (dst_valid !== 1'b0 || dst_data !== RESET_VALUE)) begin
          fail($sformatf("value taken in destination cycle %0d", sampled_cycle));
        end
        if (dst_valid === 1'b1 && index < 0) fail("valid with the reset value");
        // update exactly when the value changes or valid rises
        if (dst_update !== ((dst_data !== shown_prev) || (dst_valid && !valid_prev))) begin
          fail($sformatf("update %b with data %h after %h, valid %b after %b", dst_update, dst_data, shown_prev,
                         dst_valid, valid_prev));
        end
        if (dst_update === 1'b1) updates++;
        if (dst_data !== shown_prev) taken_values++;
        // a source reset: nothing newer until valid has fallen with the data unchanged
        if (fall_pending) begin
          if (!dst_valid) begin
            if (dst_data !== shown_prev) fail("data changed as valid fell after a source reset");
            fall_pending = 1'b0;
            valid_falls++;
          end else if (index > fall_pending_index && history_time[index] > src_reset_start) begin
            fail($sformatf("value %h sent after a source reset shown before valid fell", dst_data));
          end
        end
        // after a source reset valid falls by 6 T_dst + 3 T_src and the first live value shows by
        // 9 T_dst + 6 T_src, both from the source's cycle 0
        if (src_live_wait && dst_valid === 1'b1 && !valid_prev && !fall_pending) src_live_wait = 1'b0;
        if (fall_pending && src_rst_n && !src_low_prev && now > src_reset_end + FALL_LATENCY) begin
          fail("valid still high past its bound after a source reset");
          fall_pending = 1'b0;
        end
        if (src_live_wait && src_rst_n && !src_low_prev && now > src_reset_end + LIVE_LATENCY &&
            now > dst_cycle3_start + LATENCY) begin
          fail("no live value past its bound after a source reset");
          src_live_wait = 1'b0;
        end
        // latency: every source change shows by its deadline
        if (!fall_pending && src_rst_n && !src_low_prev) begin
          for (int past = history_value.size() - 1; past >= 0 && past > shown_index_safe(index); past--) begin
            deadline = history_time[past] + LATENCY;
            if (src_reset_end + LIVE_LATENCY > deadline) deadline = src_reset_end + LIVE_LATENCY;
            if (dst_cycle3_start + LATENCY > deadline) deadline = dst_cycle3_start + LATENCY;
            if (deadline < now) begin
              fail($sformatf("value %h of source edge %0t not shown by %0t", history_value[past],
                             history_time[past], deadline));
              break;
            end
          end
          if (!dst_valid) begin
            deadline = dst_cycle3_start + LATENCY;
            if (src_reset_end + LIVE_LATENCY > deadline) deadline = src_reset_end + LIVE_LATENCY;
            if (deadline < now) fail("valid still low past the latency bound");
          end
        end
        if (index >= 0 && index != shown_index) begin
          if (dst_edge_prev - history_time[index] > worst_latency && history_time[index] > last_reset + LATENCY &&
              !src_live_wait) begin
            worst_latency = dst_edge_prev - history_time[index];
          end
          latency_checks++;
        end
        if (index > shown_index) shown_index = index;
      end
    end

    if (!dst_rst_n) begin
      if (dst_low_edges > 0) dst_low_edges--;
      dst_cycle_started = 0;
      dst_cycle_started_reset = 1'b1;
      dst_cycle3_start = now + 3 * DST_PERIOD;
      last_reset = now;
      shown_index = -1;
      fall_pending = 1'b0;
      shown_prev = RESET_VALUE;
      valid_prev = 1'b0;
      started = 1'b1;
    end else begin
      dst_cycle_started++;
      if (dst_cycle_started == 3) dst_cycle3_start = now;
      if (dst_cycle_started > 3) dst_cycle_started_reset = 1'b0;
      shown_prev = dst_data;
      valid_prev = dst_valid;
    end
    dst_low_prev = !dst_rst_n;
    dst_edge_prev = now;
  end

  function automatic int shown_index_safe(input int index);
    return index > shown_index ? index : shown_index;
  endfunction

  initial begin
    o_checks = 0;
    o_errors = 0;
    wait (done_r);
    if (resets_src == 0 || resets_dst == 0 || resets_both == 0 || taken_values < 200 || valid_falls == 0 ||
        one_edge_src == 0 || one_edge_dst == 0) begin
      fail($sformatf("stimulus too thin: %0d/%0d/%0d resets, %0d values taken, %0d falls, %0d/%0d of one edge",
                     resets_src, resets_dst, resets_both, taken_values, valid_falls, one_edge_src, one_edge_dst));
    end
    $display("tb_cdc_hold: case %0d (periods %0d/%0d fs): %0d source values, %0d taken, %0d updates, resets %0d/%0d/%0d, worst latency away from resets %0d fs (bound %0d fs)",
             CASE_INDEX, SRC_PERIOD, DST_PERIOD, history_value.size(), taken_values, updates, resets_src,
             resets_dst, resets_both, worst_latency, LATENCY);
    $display("tb_cdc_hold: case %0d: %0d source and %0d destination resets alone of one edge while the source changes",
             CASE_INDEX, one_edge_src, one_edge_dst);
    o_checks = checks;
    o_errors = errors;
  end

endmodule

module tb_cdc_hold;
  import fz_cdc_tb_pkg::*;

  timeunit 1fs; timeprecision 1fs;

  localparam int NUM_CASES = 8;
  localparam int CYCLES = 24_000;

  localparam longint CASE_SRC_PERIOD[NUM_CASES] = '{
      CORE_PERIOD, CORE_PERIOD, CORE_PERIOD, CORE_PERIOD, WIDE_PERIOD, WIDE_PERIOD, WIDE_PERIOD_FAST,
      WIDE_PERIOD_SLOW
  };
  localparam longint CASE_DST_PERIOD[NUM_CASES] = '{
      WIDE_PERIOD, WIDE_PERIOD, WIDE_PERIOD_FAST, WIDE_PERIOD_SLOW, CORE_PERIOD, CORE_PERIOD, CORE_PERIOD,
      CORE_PERIOD
  };
  localparam bit CASE_ALIGNED[NUM_CASES] = '{1, 0, 0, 0, 1, 0, 0, 0};

  int seed;
  int checks[NUM_CASES];
  int errors[NUM_CASES];
  bit done[NUM_CASES];
  int total;
  bit all_done;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  for (genvar index = 0; index < NUM_CASES; index++) begin : g_case
    tb_cdc_hold_case #(
        .CASE_INDEX(index),
        .SRC_PERIOD(CASE_SRC_PERIOD[index]),
        .DST_PERIOD(CASE_DST_PERIOD[index]),
        .ALIGNED   (CASE_ALIGNED[index]),
        .CYCLES    (CYCLES)
    ) u_case (
        .i_seed  (seed),
        .o_checks(checks[index]),
        .o_errors(errors[index]),
        .o_done  (done[index])
    );
  end

  // cycle watchdog on a clock of its own
  logic watch_clk = 1'b0;
  int watch_cycles = 0;
  always #(CORE_PERIOD / 2) watch_clk = ~watch_clk;
  always @(posedge watch_clk) begin
    watch_cycles <= watch_cycles + 1;
    if (watch_cycles > CYCLES + 2_000) $fatal(1, "tb_cdc_hold: watchdog expired");
  end

  initial begin
    all_done = 1'b0;
    while (!all_done) begin
      #(CORE_PERIOD);
      all_done = 1'b1;
      for (int index = 0; index < NUM_CASES; index++) if (!done[index]) all_done = 1'b0;
    end
    #(CORE_PERIOD);
    total = 0;
    for (int index = 0; index < NUM_CASES; index++) total += checks[index];
    for (int index = 0; index < NUM_CASES; index++) begin
      if (errors[index] != 0) $fatal(1, "tb_cdc_hold: case %0d failed %0d checks", index, errors[index]);
    end
    $display("tb_cdc_hold: %0d checks passed", total);
    $finish;
  end

endmodule
