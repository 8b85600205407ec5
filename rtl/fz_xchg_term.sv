module fz_xchg_term
  import fz_pkg::*;
  import fz_xchg_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  fz_term_in_t              i_term,
    output logic                     o_valid,
    output logic signed [TERM_W-1:0] o_term,
    output logic                     o_saturated
);

  localparam int STAGES = 11;
  localparam logic [15:0] NS_PER_SEC_HIGH = 16'h3B9A;
  localparam logic [15:0] NS_PER_SEC_LOW = 16'hCA00;
  localparam logic signed [65:0] TERM_MAX = 66'sh0_1FFF_FFFF_FFFF_FFFF;

  logic [STAGES-1:0] valid_r;

  // stage 1: low seconds, nanoseconds, fractions, correction sum low
  logic [32:0] sec_low_1_r;
  logic [15:0] sec_a_high_1_r;
  logic [15:0] sec_b_high_1_r;
  logic signed [30:0] ns_diff_1_r;
  logic signed [16:0] frac_diff_1_r;
  logic [32:0] corr_low_1_r;
  logic [31:0] c1_high_1_r;
  logic [31:0] c2_high_1_r;
  logic signed [32:0] adjust_1_r;

  always_ff @(posedge i_clk) begin
    sec_low_1_r <= {1'b0, i_term.a.sec[31:0]} - {1'b0, i_term.b.sec[31:0]};
    sec_a_high_1_r <= i_term.a.sec[47:32];
    sec_b_high_1_r <= i_term.b.sec[47:32];
    ns_diff_1_r <= $signed({1'b0, i_term.a.ns}) - $signed({1'b0, i_term.b.ns});
    frac_diff_1_r <= $signed({1'b0, i_term.a.frac}) - $signed({1'b0, i_term.b.frac});
    corr_low_1_r <= {1'b0, i_term.c1[31:0]} + {1'b0, i_term.c2[31:0]};
    c1_high_1_r <= i_term.c1[63:32];
    c2_high_1_r <= i_term.c2[63:32];
    adjust_1_r <= i_term.adjust;
  end

  // stage 2: high seconds, correction sum high, fraction plus adjust
  logic signed [48:0] sec_diff_2_r;
  logic signed [30:0] ns_diff_2_r;
  logic signed [64:0] corr_sum_2_r;
  logic signed [33:0] frac_adjust_2_r;
  logic [16:0] sec_high_diff;
  logic [32:0] corr_high_sum;

  assign sec_high_diff = {1'b0, sec_a_high_1_r} - {1'b0, sec_b_high_1_r} - 17'(sec_low_1_r[32]);
  assign corr_high_sum = 33'($signed(
      c1_high_1_r
  )) + 33'($signed(
      c2_high_1_r
  )) + 33'(corr_low_1_r[32]);

  always_ff @(posedge i_clk) begin
    sec_diff_2_r <= $signed({sec_high_diff, sec_low_1_r[31:0]});
    ns_diff_2_r <= ns_diff_1_r;
    corr_sum_2_r <= $signed({corr_high_sum, corr_low_1_r[31:0]});
    frac_adjust_2_r <= 34'(frac_diff_1_r) + 34'(adjust_1_r);
  end

  // stage 3: range of the seconds, correction term low half
  logic seconds_big_3_r;
  logic seconds_negative_3_r;
  logic signed [15:0] sec_small_3_r;
  logic signed [30:0] ns_diff_3_r;
  logic [32:0] k_low_3_r;
  logic [1:0] frac_adjust_top_3_r;
  logic signed [32:0] corr_high_3_r;
  logic seconds_fit;

  // |seconds| must be at most 32767
  assign seconds_fit = (sec_diff_2_r[48:15] == '0)
      || ((sec_diff_2_r[48:15] == '1) && (sec_diff_2_r[14:0] != '0));

  always_ff @(posedge i_clk) begin
    seconds_big_3_r <= !seconds_fit;
    seconds_negative_3_r <= sec_diff_2_r[48];
    sec_small_3_r <= sec_diff_2_r[15:0];
    ns_diff_3_r <= ns_diff_2_r;
    k_low_3_r <= {1'b0, frac_adjust_2_r[31:0]} - {1'b0, corr_sum_2_r[31:0]};
    frac_adjust_top_3_r <= frac_adjust_2_r[33:32];
    corr_high_3_r <= corr_sum_2_r[64:32];
  end

  // stage 4: seconds times 10^9 in two 16x16 products, correction term high half
  logic seconds_big_4_r;
  logic seconds_negative_4_r;
  logic signed [32:0] product_low_4_r;
  logic signed [31:0] product_high_4_r;
  logic signed [30:0] ns_diff_4_r;
  logic signed [65:0] k_4_r;
  logic [33:0] k_high;

  assign k_high = 34'($signed(frac_adjust_top_3_r)) - 34'(corr_high_3_r) - 34'(k_low_3_r[32]);

  always_ff @(posedge i_clk) begin
    seconds_big_4_r <= seconds_big_3_r;
    seconds_negative_4_r <= seconds_negative_3_r;
    product_low_4_r <= 33'(sec_small_3_r) * $signed({1'b0, NS_PER_SEC_LOW});
    product_high_4_r <= 32'(sec_small_3_r) * $signed({1'b0, NS_PER_SEC_HIGH});
    ns_diff_4_r <= ns_diff_3_r;
    k_4_r <= $signed({k_high, k_low_3_r[31:0]});
  end

  // stage 5: combine the products
  logic seconds_big_5_r;
  logic seconds_negative_5_r;
  logic signed [47:0] sec_ns_5_r;
  logic signed [30:0] ns_diff_5_r;
  logic signed [65:0] k_5_r;
  logic signed [31:0] product_upper;

  assign product_upper = product_high_4_r + 32'(product_low_4_r >>> 16);

  always_ff @(posedge i_clk) begin
    seconds_big_5_r <= seconds_big_4_r;
    seconds_negative_5_r <= seconds_negative_4_r;
    sec_ns_5_r <= $signed({product_upper, product_low_4_r[15:0]});
    ns_diff_5_r <= ns_diff_4_r;
    k_5_r <= k_4_r;
  end

  // stage 6 and 7: nanoseconds in 48 bits
  logic seconds_big_6_r;
  logic seconds_negative_6_r;
  logic [32:0] ns_low_6_r;
  logic [15:0] sec_ns_high_6_r;
  logic [15:0] ns_diff_high_6_r;
  logic signed [65:0] k_6_r;
  logic [47:0] ns_diff_wide;

  assign ns_diff_wide = 48'(ns_diff_5_r);

  always_ff @(posedge i_clk) begin
    seconds_big_6_r <= seconds_big_5_r;
    seconds_negative_6_r <= seconds_negative_5_r;
    ns_low_6_r <= {1'b0, sec_ns_5_r[31:0]} + {1'b0, ns_diff_wide[31:0]};
    sec_ns_high_6_r <= sec_ns_5_r[47:32];
    ns_diff_high_6_r <= ns_diff_wide[47:32];
    k_6_r <= k_5_r;
  end

  logic seconds_big_7_r;
  logic seconds_negative_7_r;
  logic signed [47:0] ns_total_7_r;
  logic signed [65:0] k_7_r;
  logic [15:0] ns_high;

  assign ns_high = sec_ns_high_6_r + ns_diff_high_6_r + 16'(ns_low_6_r[32]);

  always_ff @(posedge i_clk) begin
    seconds_big_7_r <= seconds_big_6_r;
    seconds_negative_7_r <= seconds_negative_6_r;
    ns_total_7_r <= $signed({ns_high, ns_low_6_r[31:0]});
    k_7_r <= k_6_r;
  end

  // stage 8 to 10: nanoseconds times 2^16 plus the correction term, 66 bits
  logic seconds_big_8_r;
  logic seconds_negative_8_r;
  logic [32:0] value_low_8_r;
  logic [31:0] ns_high_8_r;
  logic [33:0] k_high_8_r;

  always_ff @(posedge i_clk) begin
    seconds_big_8_r <= seconds_big_7_r;
    seconds_negative_8_r <= seconds_negative_7_r;
    value_low_8_r <= {1'b0, ns_total_7_r[15:0], 16'd0} + {1'b0, k_7_r[31:0]};
    ns_high_8_r <= ns_total_7_r[47:16];
    k_high_8_r <= k_7_r[65:32];
  end

  logic seconds_big_9_r;
  logic seconds_negative_9_r;
  logic [31:0] value_low_9_r;
  logic [32:0] value_mid_9_r;
  logic [1:0] ns_top_9_r;
  logic [1:0] k_top_9_r;

  always_ff @(posedge i_clk) begin
    seconds_big_9_r <= seconds_big_8_r;
    seconds_negative_9_r <= seconds_negative_8_r;
    value_low_9_r <= value_low_8_r[31:0];
    value_mid_9_r <= {1'b0, ns_high_8_r} + {1'b0, k_high_8_r[31:0]} + 33'(value_low_8_r[32]);
    ns_top_9_r <= {2{ns_high_8_r[31]}};
    k_top_9_r <= k_high_8_r[33:32];
  end

  logic seconds_big_10_r;
  logic seconds_negative_10_r;
  logic signed [65:0] value_10_r;
  logic [1:0] value_top;

  assign value_top = ns_top_9_r + k_top_9_r + 2'(value_mid_9_r[32]);

  always_ff @(posedge i_clk) begin
    seconds_big_10_r <= seconds_big_9_r;
    seconds_negative_10_r <= seconds_negative_9_r;
    value_10_r <= $signed({value_top, value_mid_9_r[31:0], value_low_9_r});
  end

  // stage 11: saturation
  logic value_over;
  logic value_under;

  assign value_over  = !value_10_r[65] && (value_10_r[64:61] != '0);
  assign value_under = value_10_r[65] && ((value_10_r[64:61] != '1) || (value_10_r[60:0] == '0));

  always_ff @(posedge i_clk) begin
    if (seconds_big_10_r) begin
      o_term <= seconds_negative_10_r ? -TERM_W'(TERM_MAX) : TERM_W'(TERM_MAX);
    end else if (value_over) begin
      o_term <= TERM_W'(TERM_MAX);
    end else if (value_under) begin
      o_term <= -TERM_W'(TERM_MAX);
    end else begin
      o_term <= value_10_r[TERM_W-1:0];
    end
    o_saturated <= seconds_big_10_r || value_over || value_under;
  end

  // valid shift
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[STAGES-1];

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_output_known :
  assert property (@(posedge i_clk) disable iff (in_reset) o_valid |-> !$isunknown(
      {o_term, o_saturated}
  ))
  else $error("fz_xchg_term: unknown result");

  a_seconds_split :
  assert property (@(posedge i_clk) disable iff (in_reset)
    valid_r[4] && !seconds_big_5_r |-> (sec_ns_5_r[47:45] == {3{sec_ns_5_r[47]}}))
  else $error("fz_xchg_term: seconds product out of range");
`endif

endmodule
