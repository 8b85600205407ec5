module fz_servo
  import fz_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // only the servo settings and the step epochs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t                                  i_cfg,
    input  fz_time_bus_t                             i_time_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    // a measurement is used through its time base, epoch and two one-way terms
    input  logic                                     i_meas_valid,
    output logic                                     o_meas_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_meas_t                                 i_meas,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     i_pps_meas_valid,
    output logic                                     o_pps_meas_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_meas_t                                 i_pps_meas,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [NUM_DOMAINS-1:0]       i_phase_change,
    input  logic             [NUM_DOMAINS-1:0]       i_sw_slew_done,
    input  logic             [NUM_DOMAINS-1:0][63:0] i_sw_slew_amount,
    output fz_servo_cmd_t                            o_cmd,
    input  logic                                     i_cmd_done,
    input  logic                                     i_cmd_dropped,
    output fz_servo_status_t                         o_status,
    output logic                                     o_epoch_discard
);

  localparam int SUBS = 3;
  localparam int LOCK_COUNT = 8;
  localparam int SETTLE_CYCLES = 12;
  localparam int BLACKOUT_CYCLES = 12;
  localparam int MIN_LOG2 = 8;
  localparam int MAX_LOG2 = 31;
  localparam int EXACT_LOG2 = 23;
  localparam logic signed [47:0] MEAS_MAX = 48'sh7FFF_FFFF_FFFF;
  localparam logic signed [47:0] MEAS_MIN = -48'sh7FFF_FFFF_FFFF;
  localparam logic [47:0] STEP_LIMIT = 48'd999_999_999 << 17;
  localparam logic [63:0] SAT_MAX = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam logic [63:0] SAT_MIN = 64'h8000_0000_0000_0000;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_CHECK,
    ST_REF,
    ST_GATE_DIFF,
    ST_GATE_CMP,
    ST_UPDATE,
    ST_EST_PAIR,
    ST_EST_MIN,
    ST_EST_DIFF,
    ST_EST_ABS,
    ST_DECIDE,
    ST_PI_MUL,
    ST_PI_SUM,
    ST_PI_SHIFT,
    ST_PI_INT,
    ST_PI_INT_LIMIT,
    ST_PI_OUT,
    ST_PI_OUT_LIMIT,
    ST_PI_RATE,
    ST_HOLD,
    ST_ISSUE,
    ST_WAIT,
    ST_SETTLE
  } stage_e;

  typedef struct packed {
    logic               valid;
    logic signed [47:0] a;
    logic signed [47:0] b;
  } pair_min_t;

  // products of the error halves with the gain bytes, the high half's signed
  typedef struct packed {
    logic [23:0] low_by_low;
    logic [23:0] low_by_high;
    logic [24:0] high_by_low;
    logic [24:0] high_by_high;
  } gain_parts_t;

  // arithmetic in 32-bit pieces, upper piece by carry select
  function automatic logic [63:0] add64(input logic [63:0] x, input logic [63:0] y,
                                        input logic cin);
    logic [32:0] low;
    logic [31:0] high0;
    logic [31:0] high1;
    low   = {1'b0, x[31:0]} + {1'b0, y[31:0]} + 33'(cin);
    high0 = x[63:32] + y[63:32];
    high1 = x[63:32] + y[63:32] + 32'd1;
    return {low[32] ? high1 : high0, low[31:0]};
  endfunction

  // saturating add over two stages: the pieces first, then carry select and limit
  typedef struct packed {
    logic        x_sign;
    logic        y_sign;
    logic        carry;
    logic [31:0] low;
    logic [31:0] high0;
    logic [31:0] high1;
  } sum_parts_t;

  function automatic sum_parts_t add_parts(input logic [63:0] x, input logic [63:0] y);
    sum_parts_t parts;
    logic [32:0] low;
    low          = {1'b0, x[31:0]} + {1'b0, y[31:0]};
    parts.x_sign = x[63];
    parts.y_sign = y[63];
    parts.carry  = low[32];
    parts.low    = low[31:0];
    parts.high0  = x[63:32] + y[63:32];
    parts.high1  = x[63:32] + y[63:32] + 32'd1;
    return parts;
  endfunction

  function automatic logic [63:0] sat_finish(input sum_parts_t parts);
    logic [63:0] sum;
    sum = {parts.carry ? parts.high1 : parts.high0, parts.low};
    if (parts.x_sign == parts.y_sign && sum[63] != parts.x_sign)
      return parts.x_sign ? SAT_MIN : SAT_MAX;
    return sum;
  endfunction

  function automatic logic [63:0] ext48(input logic [47:0] x);
    return {{16{x[47]}}, x};
  endfunction

  function automatic logic less48(input logic [47:0] x, input logic [47:0] y);
    logic high_less;
    logic high_equal;
    high_less  = $signed(x[47:32]) < $signed(y[47:32]);
    high_equal = x[47:32] == y[47:32];
    return high_less || (high_equal && x[31:0] < y[31:0]);
  endfunction

  function automatic pair_min_t min_pair(input pair_min_t x, input pair_min_t y);
    pair_min_t result;
    result.valid = x.valid || y.valid;
    if (!x.valid) begin
      result.a = y.a;
      result.b = y.b;
    end else if (!y.valid) begin
      result.a = x.a;
      result.b = x.b;
    end else begin
      result.a = less48(y.a, x.a) ? y.a : x.a;
      result.b = less48(y.b, x.b) ? y.b : x.b;
    end
    return result;
  endfunction

  function automatic logic at_least64(input logic [63:0] x, input logic [63:0] y);
    return (x[63:32] > y[63:32]) || (x[63:32] == y[63:32] && x[31:0] >= y[31:0]);
  endfunction

  function automatic logic [47:0] limit48(input logic [63:0] x);
    if (!x[63] && x[62:47] != '0) return MEAS_MAX;
    if (x[63] && (x[62:47] != '1 || x[46:0] == '0)) return MEAS_MIN;
    return x[47:0];
  endfunction

  function automatic gain_parts_t gain_parts(input logic [31:0] error, input logic [15:0] gain);
    gain_parts_t parts;
    parts.low_by_low   = error[15:0] * gain[7:0];
    parts.low_by_high  = error[15:0] * gain[15:8];
    parts.high_by_low  = $signed(error[31:16]) * $signed({1'b0, gain[7:0]});
    parts.high_by_high = $signed(error[31:16]) * $signed({1'b0, gain[15:8]});
    return parts;
  endfunction

  function automatic logic [4:0] limited_log2(input logic [4:0] value);
    return (value < 5'(MIN_LOG2)) ? 5'(MIN_LOG2) : value;
  endfunction

  function automatic logic [31:0] rate_from(input logic [63:0] y);
    logic [31:0] high;
    high = y[63:32];
    if (y[31:0] != '0) return ~high;
    if (high == 32'h8000_0000) return 32'h7FFF_FFFF;
    return 32'd0 - high;
  endfunction

  // per time base state
  pair_min_t [NUM_DOMAINS-1:0] current_r;
  logic [NUM_DOMAINS-1:0][4:0] current_count_r;
  pair_min_t [NUM_DOMAINS-1:0][SUBS-1:0] sub_r;
  logic [NUM_DOMAINS-1:0][6:0] accepted_r;
  logic [NUM_DOMAINS-1:0][6:0] rejects_r;
  logic [NUM_DOMAINS-1:0][63:0] integrator_r;
  logic [NUM_DOMAINS-1:0][3:0] lock_count_r;
  logic [NUM_DOMAINS-1:0] locked_r;
  logic [NUM_DOMAINS-1:0] holdover_r;
  logic [NUM_DOMAINS-1:0] tracking_r;
  logic [NUM_DOMAINS-1:0][31:0] idle_cycles_r;
  logic [NUM_DOMAINS-1:0][3:0] blackout_r;
  logic [NUM_DOMAINS-1:0] fresh_r;
  // The borrow out of the low word of the guard reaches the high word a cycle later, because
  // the two chains in series missed the clock. The guard's value is the high word less that
  // borrow, with the low word.
  logic [NUM_DOMAINS-1:0][63:0] guard_r;
  logic [NUM_DOMAINS-1:0] guard_borrow_r;
  logic [NUM_DOMAINS-1:0] guard_high_zero;
  logic [NUM_DOMAINS-1:0] guard_busy;
  logic [NUM_DOMAINS-1:0][30:0] guard_bound_r;
  logic [NUM_DOMAINS-1:0][63:0] guard_span_r;

  // guard of a software slew, |A| + span in two 32-bit pieces, the low one with the negation
  logic [NUM_DOMAINS-1:0] sw_load_r;
  logic [NUM_DOMAINS-1:0][31:0] sw_low_r;
  logic [NUM_DOMAINS-1:0] sw_carry_r;
  logic [NUM_DOMAINS-1:0][31:0] sw_high_r;
  logic [NUM_DOMAINS-1:0][31:0] sw_span_high_r;

  // measurement in flight
  stage_e stage_r;
  fz_tb_t tb_r;
  logic from_pps_r;
  fz_epoch_t epoch_r;
  logic signed [47:0] meas_a_r;
  logic signed [47:0] meas_b_r;
  pair_min_t pair_low_r;
  pair_min_t pair_high_r;
  pair_min_t window_r;
  logic [63:0] diff_a_r;
  logic [63:0] diff_b_r;
  logic [47:0] theta_r;
  logic [47:0] magnitude_r;
  logic [31:0] error_r;
  gain_parts_t kp_parts_r;
  gain_parts_t ki_parts_r;
  logic [31:0] kp_low_r;
  logic signed [32:0] kp_high_r;
  logic [31:0] ki_low_r;
  logic signed [32:0] ki_high_r;
  logic [63:0] p_term_r;
  logic [63:0] q_term_r;
  logic [63:0] integrator_nxt_r;
  logic [63:0] integrator_old_r;
  sum_parts_t parts_integrator_r;
  sum_parts_t parts_output_r;
  logic [63:0] output_r;
  logic within_lock_r;
  logic [3:0] settle_r;
  logic step_sent_r;
  logic slew_sent_r;
  logic [63:0] guard_load_r;
  fz_servo_cmd_t cmd_r;
  logic commit_pi_r;

  logic [6:0] cfg_window_r;
  logic [4:0] cfg_interval_log2_r;
  logic [31:0] cfg_gate_r;
  logic [31:0] cfg_step_threshold_r;
  logic [31:0] cfg_slew_threshold_r;
  logic [15:0] cfg_lock_threshold_r;
  logic [30:0] cfg_slew_bound_r;
  logic [4:0] sub_size;
  logic [4:0] log2;
  logic [NUM_DOMAINS-1:0] hold_request;
  logic hold_any;
  fz_tb_t hold_tb;
  logic busy_tb_phase;
  logic take_pps;
  logic take_meas;

  assign sub_size = (cfg_window_r[6:2] == '0) ? 5'd1 : cfg_window_r[6:2];
  assign log2     = limited_log2(cfg_interval_log2_r);

  // configuration of the time base in flight, registered off the datapath
  always_ff @(posedge i_clk) begin
    cfg_window_r <= i_cfg.tb[tb_r].servo.window;
    cfg_interval_log2_r <= i_cfg.tb[tb_r].servo.interval_log2;
    cfg_gate_r <= i_cfg.tb[tb_r].servo.gate;
    cfg_step_threshold_r <= i_cfg.tb[tb_r].servo.step_threshold;
    cfg_slew_threshold_r <= i_cfg.tb[tb_r].servo.slew_threshold;
    cfg_lock_threshold_r <= i_cfg.tb[tb_r].servo.lock_threshold;
    cfg_slew_bound_r <= i_cfg.tb[tb_r].slew_bound;
  end

  // holdover requests, lowest time base first
  always_comb begin
    hold_any = 1'b0;
    hold_tb  = '0;
    for (int tb = NUM_DOMAINS - 1; tb >= 0; tb--) begin
      hold_request[tb] = i_cfg.tb[tb].servo_enable && tracking_r[tb] && !holdover_r[tb]
                         && i_cfg.tb[tb].servo.holdover_timeout != '0
                         && idle_cycles_r[tb] >= i_cfg.tb[tb].servo.holdover_timeout;
      if (hold_request[tb]) begin
        hold_any = 1'b1;
        hold_tb  = TB_W'(tb);
      end
    end
  end

  assign o_pps_meas_ready = (stage_r == ST_IDLE) && !hold_any;
  assign o_meas_ready = (stage_r == ST_IDLE) && !hold_any && !i_pps_meas_valid;
  assign take_pps = o_pps_meas_ready && i_pps_meas_valid;
  assign take_meas = o_meas_ready && i_meas_valid;

  // a phase change of the time base in flight cancels the measurement
  assign busy_tb_phase = i_phase_change[tb_r] && stage_r inside {
      ST_REF, ST_GATE_DIFF, ST_GATE_CMP, ST_UPDATE, ST_EST_PAIR, ST_EST_MIN,
      ST_EST_DIFF, ST_EST_ABS, ST_DECIDE, ST_PI_MUL, ST_PI_SUM, ST_PI_SHIFT, ST_PI_INT,
      ST_PI_INT_LIMIT, ST_PI_OUT, ST_PI_OUT_LIMIT, ST_PI_RATE};

  // datapath
  logic [63:0] gate_bound;
  logic [47:0] step_magnitude;
  logic [63:0] theta_negated;
  logic [71:0] p_shifted;
  logic [63:0] q_shifted;
  logic [63:0] p_wide;
  logic [63:0] q_wide;
  logic window_clear;
  logic window_full;
  logic do_step;
  logic do_slew;
  logic gate_reject;
  logic window_update;
  pair_min_t current_new;
  logic rotate;

  assign gate_bound = {15'd0, cfg_gate_r, 17'd0};
  assign step_magnitude = at_least64(
      ext48(magnitude_r), ext48(STEP_LIMIT)
  ) ? STEP_LIMIT : magnitude_r;
  assign theta_negated = add64(~ext48(theta_r), 64'd0, 1'b1);
  assign p_wide = add64({{15{kp_high_r[32]}}, kp_high_r, 16'd0}, {32'd0, kp_low_r}, 1'b0);
  assign q_wide = add64({{15{ki_high_r[32]}}, ki_high_r, 16'd0}, {32'd0, ki_low_r}, 1'b0);
  assign p_shifted = {{8{p_term_r[63]}}, p_term_r} << (5'(MAX_LOG2) - log2);

  always_comb begin
    if (log2 <= 5'(EXACT_LOG2)) begin
      q_shifted = q_term_r << (5'(EXACT_LOG2) - log2);
    end else begin
      q_shifted = $signed(q_term_r) >>> (log2 - 5'(EXACT_LOG2));
    end
  end

  assign current_new = min_pair(current_r[tb_r], '{valid: 1'b1, a: meas_a_r, b: meas_b_r});
  assign rotate = current_count_r[tb_r] + 5'd1 >= sub_size;
  assign window_update = stage_r == ST_UPDATE && !busy_tb_phase;
  assign window_full = accepted_r[tb_r] >= 7'(sub_size);
  assign do_step = window_full && cfg_step_threshold_r != '0 && at_least64(
      ext48(magnitude_r), {15'd0, cfg_step_threshold_r, 17'd0}
  );
  // the first decision after a clear slews whatever offset is left, which keeps a phase error out of the integrator
  assign do_slew = window_full && !do_step && cfg_slew_threshold_r != '0 && cfg_slew_bound_r != '0
                   && (fresh_r[tb_r] || at_least64(
      ext48(magnitude_r), {15'd0, cfg_slew_threshold_r, 17'd0}
  ));
  assign window_clear = (stage_r == ST_GATE_CMP && !busy_tb_phase && gate_reject
                         && rejects_r[tb_r] + 7'd1 >= cfg_window_r)
                        || (stage_r == ST_DECIDE && !busy_tb_phase && (do_step || do_slew))
                        || stage_r == ST_HOLD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r         <= ST_IDLE;
      tb_r            <= '0;
      from_pps_r      <= 1'b0;
      settle_r        <= '0;
      step_sent_r     <= 1'b0;
      slew_sent_r     <= 1'b0;
      cmd_r           <= '0;
      commit_pi_r     <= 1'b0;
      o_epoch_discard <= 1'b0;
    end else begin
      o_epoch_discard <= 1'b0;
      cmd_r.valid     <= 1'b0;

      if (busy_tb_phase) begin
        o_epoch_discard <= 1'b1;
        stage_r         <= ST_IDLE;
      end else begin
        case (stage_r)
          ST_IDLE: begin
            commit_pi_r <= 1'b0;
            if (hold_any) begin
              tb_r    <= hold_tb;
              stage_r <= ST_HOLD;
            end else if (take_pps || take_meas) begin
              tb_r       <= take_pps ? i_pps_meas.tb : i_meas.tb;
              from_pps_r <= take_pps;
              stage_r    <= ST_CHECK;
            end
          end

          ST_CHECK: begin
            if (!i_cfg.tb[tb_r].servo_enable || i_cfg.tb[tb_r].source_pps != from_pps_r || guard_busy[tb_r]) begin
              stage_r <= ST_IDLE;
            end else if (epoch_r != i_time_bus.epoch[tb_r] || blackout_r[tb_r] != '0 || i_phase_change[tb_r]) begin
              o_epoch_discard <= 1'b1;
              stage_r         <= ST_IDLE;
            end else begin
              stage_r <= ST_REF;
            end
          end

          ST_REF:       stage_r <= ST_GATE_DIFF;
          ST_GATE_DIFF: stage_r <= ST_GATE_CMP;

          ST_GATE_CMP: begin
            if (gate_reject) begin
              stage_r <= ST_IDLE;
            end else begin
              stage_r <= ST_UPDATE;
            end
          end

          ST_UPDATE:   stage_r <= ST_EST_PAIR;
          ST_EST_PAIR: stage_r <= ST_EST_MIN;
          ST_EST_MIN:  stage_r <= ST_EST_DIFF;
          ST_EST_DIFF: stage_r <= ST_EST_ABS;
          ST_EST_ABS:  stage_r <= ST_DECIDE;

          ST_DECIDE: begin
            cmd_r.tb <= tb_r;
            cmd_r.step <= 1'b0;
            cmd_r.rate <= 1'b0;
            cmd_r.slew <= 1'b0;
            cmd_r.step_value <= '{
                neg: !theta_r[47] && theta_r != '0,
                sec: '0,
                ns: 30'(step_magnitude >> 17),
                frac: {step_magnitude[16:0], 15'd0}
            };
            cmd_r.slew_value <= theta_negated << 15;
            if (!window_full) begin
              stage_r <= ST_IDLE;
            end else if (do_step) begin
              cmd_r.step <= 1'b1;
              stage_r    <= ST_ISSUE;
            end else if (do_slew) begin
              cmd_r.slew <= 1'b1;
              stage_r    <= ST_ISSUE;
            end else begin
              stage_r <= ST_PI_MUL;
            end
          end

          ST_PI_MUL:       stage_r <= ST_PI_SUM;
          ST_PI_SUM:       stage_r <= ST_PI_SHIFT;
          ST_PI_SHIFT:     stage_r <= ST_PI_INT;
          ST_PI_INT:       stage_r <= ST_PI_INT_LIMIT;
          ST_PI_INT_LIMIT: stage_r <= ST_PI_OUT;
          ST_PI_OUT:       stage_r <= ST_PI_OUT_LIMIT;
          ST_PI_OUT_LIMIT: stage_r <= ST_PI_RATE;

          ST_PI_RATE: begin
            cmd_r.rate      <= 1'b1;
            cmd_r.rate_word <= rate_from(output_r);
            commit_pi_r     <= 1'b1;
            stage_r         <= ST_ISSUE;
          end

          ST_HOLD: begin
            cmd_r.tb        <= tb_r;
            cmd_r.step      <= 1'b0;
            cmd_r.slew      <= 1'b0;
            cmd_r.rate      <= 1'b1;
            cmd_r.rate_word <= rate_from(integrator_r[tb_r]);
            stage_r         <= ST_ISSUE;
          end

          ST_ISSUE: begin
            cmd_r.valid <= 1'b1;
            step_sent_r <= cmd_r.step;
            slew_sent_r <= cmd_r.slew;
            stage_r     <= ST_WAIT;
          end

          ST_WAIT: begin
            if (i_cmd_done || i_cmd_dropped) begin
              settle_r <= 4'(SETTLE_CYCLES - 1);
              stage_r  <= ST_SETTLE;
            end
          end

          ST_SETTLE: begin
            if (settle_r == '0) begin
              stage_r <= ST_IDLE;
            end else begin
              settle_r <= settle_r - 4'd1;
            end
          end

          default: stage_r <= ST_IDLE;
        endcase
      end
    end
  end

  // measurement registers
  always_ff @(posedge i_clk) begin
    if (stage_r == ST_IDLE) begin
      epoch_r  <= take_pps ? i_pps_meas.epoch : i_meas.epoch;
      meas_a_r <= limit48(take_pps ? i_pps_meas.master_to_slave : i_meas.master_to_slave);
      meas_b_r <= limit48(take_pps ? i_pps_meas.slave_to_master : i_meas.slave_to_master);
    end

    if (stage_r == ST_CHECK || stage_r == ST_EST_PAIR) begin
      pair_low_r  <= min_pair(current_r[tb_r], sub_r[tb_r][0]);
      pair_high_r <= min_pair(sub_r[tb_r][1], sub_r[tb_r][2]);
    end

    if (stage_r == ST_REF || stage_r == ST_EST_MIN) begin
      window_r <= min_pair(pair_low_r, pair_high_r);
    end

    // the gate differences load in every cycle and are read only in ST_GATE_CMP, so synthesis cannot
    // share their adders with the estimate's behind the stage decode
    diff_a_r <= add64(ext48(meas_a_r), ~ext48(window_r.a), 1'b1);
    diff_b_r <= add64(ext48(meas_b_r), ~ext48(window_r.b), 1'b1);

    if (stage_r == ST_EST_DIFF) begin
      theta_r <= 48'(add64(ext48(window_r.a), ~ext48(window_r.b), 1'b1) >> 1);
    end

    if (stage_r == ST_EST_ABS) begin
      magnitude_r <= theta_r[47] ? theta_negated[47:0] : theta_r;
      if (!theta_r[47] && theta_r[46:31] != '0) begin
        error_r <= 32'h7FFF_FFFF;
      end else if (theta_r[47] && theta_r[46:31] != '1) begin
        error_r <= 32'h8000_0000;
      end else begin
        error_r <= theta_r[31:0];
      end
    end

    // The gain products start a cycle early, from the gains as they stand in ST_DECIDE, which
    // are the values a register copy would hold in ST_PI_MUL. One 16 x 17 product missed the clock.
    if (stage_r == ST_DECIDE) begin
      kp_parts_r <= gain_parts(error_r, i_cfg.tb[tb_r].servo.kp);
      ki_parts_r <= gain_parts(error_r, i_cfg.tb[tb_r].servo.ki);
    end

    if (stage_r == ST_PI_MUL) begin
      kp_low_r <= 32'(kp_parts_r.low_by_low) + {kp_parts_r.low_by_high, 8'd0};
      kp_high_r <= 33'($signed(kp_parts_r.high_by_low)) + $signed({kp_parts_r.high_by_high, 8'd0});
      ki_low_r <= 32'(ki_parts_r.low_by_low) + {ki_parts_r.low_by_high, 8'd0};
      ki_high_r <= 33'($signed(ki_parts_r.high_by_low)) + $signed({ki_parts_r.high_by_high, 8'd0});
      within_lock_r <= at_least64({31'd0, cfg_lock_threshold_r, 17'd0}, ext48(magnitude_r));
    end

    if (stage_r == ST_PI_SUM) begin
      p_term_r <= p_wide;
      q_term_r <= q_wide;
    end

    if (stage_r == ST_PI_SHIFT) begin
      integrator_old_r <= integrator_r[tb_r];
      if (p_shifted[71:63] != '0 && p_shifted[71:63] != '1) begin
        p_term_r <= p_shifted[71] ? SAT_MIN : SAT_MAX;
      end else begin
        p_term_r <= p_shifted[63:0];
      end
      q_term_r <= q_shifted;
    end

    // each sum has a register of its own, so one adder is not shared behind the stage decode
    if (stage_r == ST_PI_INT) begin
      parts_integrator_r <= add_parts(integrator_old_r, q_term_r);
    end

    if (stage_r == ST_PI_INT_LIMIT) begin
      integrator_nxt_r <= sat_finish(parts_integrator_r);
    end

    if (stage_r == ST_PI_OUT) begin
      parts_output_r <= add_parts(p_term_r, integrator_nxt_r);
    end

    if (stage_r == ST_PI_OUT_LIMIT) begin
      output_r <= sat_finish(parts_output_r);
    end

    // slew guard: the slew at the bound plus two intervals
    if (stage_r == ST_DECIDE) begin
      guard_load_r <= 64'(cfg_slew_bound_r) << (6'(log2) + 6'd1);
    end

    if (stage_r == ST_ISSUE) begin
      guard_load_r <= add64(guard_load_r, {1'b0, magnitude_r, 15'd0}, 1'b0);
    end
  end

  // first piece of a software slew's guard, |A| taken as (A xor s) + s with s the sign
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_load_r <= '0;
    end else begin
      sw_load_r <= i_sw_slew_done;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      logic sign;
      logic [63:0] flipped;
      logic [32:0] low;
      sign = i_sw_slew_amount[tb][63];
      flipped = i_sw_slew_amount[tb] ^ {64{sign}};
      low = {1'b0, flipped[31:0]} + {1'b0, guard_span_r[tb][31:0]} + 33'(sign);
      if (i_sw_slew_done[tb]) begin
        sw_low_r[tb]       <= low[31:0];
        sw_carry_r[tb]     <= low[32];
        sw_high_r[tb]      <= flipped[63:32];
        sw_span_high_r[tb] <= guard_span_r[tb][63:32];
      end
    end
  end

  // guard state
  always_comb begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      guard_high_zero[tb] = guard_r[tb][63:32] == (guard_borrow_r[tb] ? 32'd1 : 32'd0);
      guard_busy[tb] = !guard_high_zero[tb] || guard_r[tb][31:0] != '0;
    end
  end

  // gate
  assign gate_reject = window_r.valid && cfg_gate_r != '0 && (!diff_a_r[63] && at_least64(
      diff_a_r, gate_bound
  ) && diff_a_r != gate_bound || !diff_b_r[63] && at_least64(
      diff_b_r, gate_bound
  ) && diff_b_r != gate_bound);

  // per time base updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r       <= '0;
      current_count_r <= '0;
      sub_r           <= '0;
      accepted_r      <= '0;
      rejects_r       <= '0;
      integrator_r    <= '0;
      lock_count_r    <= '0;
      locked_r        <= '0;
      holdover_r      <= '0;
      tracking_r      <= '0;
      idle_cycles_r   <= '0;
      blackout_r      <= '0;
      fresh_r         <= '1;
      guard_r         <= '0;
      guard_borrow_r  <= '0;
      guard_bound_r   <= '0;
      guard_span_r    <= '0;
    end else begin
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        logic here;
        here = tb_r == TB_W'(tb);
        guard_bound_r[tb] <= i_cfg.tb[tb].slew_bound;
        guard_span_r[tb] <= 64'(i_cfg.tb[tb].slew_bound) << (6'(limited_log2(
            i_cfg.tb[tb].servo.interval_log2
        )) + 6'd1);

        if (!i_cfg.tb[tb].servo_enable || holdover_r[tb] || !tracking_r[tb] || guard_busy[tb]) begin
          idle_cycles_r[tb] <= '0;
        end else if (here && window_update) begin
          idle_cycles_r[tb] <= '0;
        end else if (idle_cycles_r[tb] != '1) begin
          idle_cycles_r[tb] <= idle_cycles_r[tb] + 32'd1;
        end

        // the servo's own slew is answered together with its phase change, which must not make the time base fresh again
        if (here && stage_r == ST_WAIT && i_cmd_done && slew_sent_r) begin
          fresh_r[tb] <= 1'b0;
          guard_r[tb] <= guard_load_r;
          guard_borrow_r[tb] <= 1'b0;
        end else begin
          if (i_phase_change[tb] || (here && window_clear)) begin
            fresh_r[tb] <= 1'b1;
          end else if (here && stage_r == ST_ISSUE && commit_pi_r) begin
            fresh_r[tb] <= 1'b0;
          end
          // a software slew loads the guard like the servo's own, a cycle after its answer
          if (sw_load_r[tb]) begin
            guard_r[tb] <= {sw_high_r[tb] + sw_span_high_r[tb] + 32'(sw_carry_r[tb]), sw_low_r[tb]};
            guard_borrow_r[tb] <= 1'b0;
          end else if (guard_busy[tb]) begin
            logic [32:0] low;
            low = {1'b0, guard_r[tb][31:0]} - {2'b0, guard_bound_r[tb]};
            // zero once the bound covers what is left
            if (guard_high_zero[tb] && low[32]) begin
              guard_r[tb] <= '0;
              guard_borrow_r[tb] <= 1'b0;
            end else begin
              guard_r[tb] <= {guard_r[tb][63:32] - 32'(guard_borrow_r[tb]), low[31:0]};
              guard_borrow_r[tb] <= low[32];
            end
          end
        end

        if (i_phase_change[tb]) begin
          blackout_r[tb] <= 4'(BLACKOUT_CYCLES);
        end else if (blackout_r[tb] != '0) begin
          blackout_r[tb] <= blackout_r[tb] - 4'd1;
        end

        if (i_phase_change[tb] || (here && window_clear)) begin
          current_r[tb]       <= '0;
          current_count_r[tb] <= '0;
          sub_r[tb]           <= '0;
          accepted_r[tb]      <= '0;
          rejects_r[tb]       <= '0;
        end else if (here && stage_r == ST_GATE_CMP && gate_reject) begin
          rejects_r[tb] <= rejects_r[tb] + 7'd1;
        end else if (here && window_update) begin
          rejects_r[tb] <= '0;
          if (accepted_r[tb] != 7'h7F) accepted_r[tb] <= accepted_r[tb] + 7'd1;
          if (rotate) begin
            current_r[tb]       <= '0;
            current_count_r[tb] <= '0;
            sub_r[tb]           <= {sub_r[tb][SUBS-2:0], current_new};
          end else begin
            current_r[tb]       <= current_new;
            current_count_r[tb] <= current_count_r[tb] + 5'd1;
          end
        end

        if (here && window_update) begin
          holdover_r[tb] <= 1'b0;
        end else if (here && stage_r == ST_HOLD) begin
          holdover_r[tb] <= 1'b1;
        end

        if (i_phase_change[tb] || (here && window_clear)) begin
          lock_count_r[tb] <= '0;
          locked_r[tb]     <= 1'b0;
        end else if (here && stage_r == ST_ISSUE && commit_pi_r) begin
          if (within_lock_r) begin
            if (lock_count_r[tb] != 4'(LOCK_COUNT)) lock_count_r[tb] <= lock_count_r[tb] + 4'd1;
            if (lock_count_r[tb] + 4'd1 >= 4'(LOCK_COUNT)) locked_r[tb] <= 1'b1;
          end else begin
            lock_count_r[tb] <= '0;
            locked_r[tb]     <= 1'b0;
          end
        end

        if (here && stage_r == ST_ISSUE && commit_pi_r) begin
          integrator_r[tb] <= integrator_nxt_r;
          tracking_r[tb]   <= 1'b1;
        end
      end
    end
  end

  assign o_cmd = cmd_r;

  always_comb begin
    o_status          = '0;
    o_status.locked   = locked_r;
    o_status.holdover = holdover_r;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      o_status.stepped[tb] = stage_r == ST_WAIT && i_cmd_done && step_sent_r && tb_r == TB_W'(tb);
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_one_command :
  assert property (@(posedge i_clk) disable iff (in_reset) o_cmd.valid |=> !o_cmd.valid)
  else $error("fz_servo: command valid for more than one cycle");

  a_one_kind :
  assert property (@(posedge i_clk) disable iff (in_reset) o_cmd.valid |-> $onehot(
      {o_cmd.step, o_cmd.rate, o_cmd.slew}
  ))
  else $error("fz_servo: command carries more than one kind");

  a_step_range :
  assert property (@(posedge i_clk) disable iff (in_reset)
                   o_cmd.valid && o_cmd.step |-> o_cmd.step_value.ns < 30'd1_000_000_000
                                               && o_cmd.step_value.sec == '0)
  else $error("fz_servo: step beyond one second");

  a_answer_awaited :
  assert property (@(posedge i_clk) disable iff (in_reset) (i_cmd_done || i_cmd_dropped) |-> stage_r == ST_WAIT)
  else $error("fz_servo: command answer while not waiting");

  a_guard_holds_window :
  assert property (@(posedge i_clk) disable iff (in_reset) window_update |-> !guard_busy[tb_r])
  else $error("fz_servo: measurement entered the window during the servo's own slew");

  a_gate_after_diff :
  assert property (@(posedge i_clk) disable iff (in_reset) stage_r == ST_GATE_CMP |-> $past(
      stage_r
  ) == ST_GATE_DIFF)
  else $error("fz_servo: gate decision without its differences");

  a_take_one :
  assert property (@(posedge i_clk) disable iff (in_reset) !(take_pps && take_meas))
  else $error("fz_servo: two measurements taken at once");
`endif

`ifndef SYNTHESIS
  // slew guard of software slews
  logic [NUM_DOMAINS-1:0][64:0] sw_expected_r;
  logic [NUM_DOMAINS-1:0] own_load;

  always_ff @(posedge i_clk) begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      logic [63:0] magnitude;
      magnitude = i_sw_slew_amount[tb][63] ? 64'd0 - i_sw_slew_amount[tb] : i_sw_slew_amount[tb];
      if (i_sw_slew_done[tb]) begin
        sw_expected_r[tb] <= {1'b0, magnitude} + {1'b0, guard_span_r[tb]};
      end
    end
  end

  for (genvar tb = 0; tb < NUM_DOMAINS; tb++) begin : g_guard_check
    assign own_load[tb] = (tb_r == TB_W'(tb)) && stage_r == ST_WAIT && i_cmd_done && slew_sent_r;

    a_sw_guard_load :
    assert property (@(posedge i_clk) disable iff (in_reset)
      sw_load_r[tb] && !own_load[tb] |=> guard_r[tb] == $past(
        sw_expected_r[tb][63:0]
    ) && !$past(
        sw_expected_r[tb][64]
    ))
    else $error("fz_servo: guard of a software slew on time base %0d", tb);

    a_guard_borrow :
    assert property (@(posedge i_clk) disable iff (in_reset)
      guard_borrow_r[tb] |-> guard_r[tb][63:32] != '0)
    else $error("fz_servo: borrow into an empty high guard word on time base %0d", tb);
  end
`endif

endmodule
