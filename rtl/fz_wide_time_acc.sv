module fz_wide_time_acc
  import fz_pkg::*;
#(
    parameter bit COUNT = 1'b0
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_extra,
    input  fz_wide_value_t i_x,
    output fz_wide_value_t o_pieces,
    output fz_wide_value_t o_value
);

  localparam logic [31:0] NS_WRAP = 32'd1_000_000_000;
  localparam logic [31:0] FRAC_STEP = 32'h8F5C_28F5;
  localparam logic [31:0] NS_STEP = 32'd2;
  localparam logic [31:0] NS_STEP_LESS_WRAP = NS_STEP - NS_WRAP;
  localparam logic [31:0] NS_STEP_LESS_TWO_WRAPS = NS_STEP - NS_WRAP - NS_WRAP;
  localparam logic [31:0] NS_MINUS_WRAP = 32'd0 - NS_WRAP;
  localparam logic [31:0] NS_WRAP_LESS_STEP = NS_WRAP - NS_STEP;

  // increment in pieces, each piece one cycle behind the one below
  logic [32:0] delta_frac_sum;
  logic [31:0] delta_frac_r;
  logic delta_carry1_r;
  logic [31:0] x_p1_d1_r;
  logic x_wraps_r;
  logic x_wraps_carry_r;
  logic [31:0] x_p2_d1_r;
  logic [31:0] x_p2_d2_r;
  logic [15:0] x_p3_d1_r;
  logic [15:0] x_p3_d2_r;
  logic [15:0] x_p3_d3_r;
  logic [31:0] delta_p1_r;
  logic [31:0] delta_p1_less_r;
  logic delta_carry2_r;
  logic [31:0] delta_p2_r;
  logic delta_carry3_r;
  logic [15:0] delta_p3_r;

  logic [31:0] delta_p1_plain;
  logic [31:0] delta_p1_wrap;
  logic [31:0] delta_p1_wrap2;
  logic [32:0] delta_p1_sum;
  logic [32:0] delta_p2_sum;

  assign delta_frac_sum = {1'b0, i_x.p0} + {1'b0, FRAC_STEP} + 33'(i_extra);
  assign delta_p1_plain = x_p1_d1_r + NS_STEP + 32'(delta_carry1_r);
  assign delta_p1_wrap  = x_p1_d1_r + NS_STEP_LESS_WRAP + 32'(delta_carry1_r);
  assign delta_p1_wrap2 = x_p1_d1_r + NS_STEP_LESS_TWO_WRAPS + 32'(delta_carry1_r);
  assign delta_p1_sum   = {1'b0, x_p1_d1_r} + {1'b0, NS_STEP} + 33'(delta_carry1_r);
  assign delta_p2_sum   = {1'b0, x_p2_d2_r} + 33'(delta_carry2_r);

  // the first increment is already in flight at reset, like the core counter's
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_frac_r    <= FRAC_STEP;
      delta_carry1_r  <= 1'b0;
      x_p1_d1_r       <= '0;
      x_wraps_r       <= 1'b0;
      x_wraps_carry_r <= 1'b0;
      x_p2_d1_r       <= '0;
      x_p2_d2_r       <= '0;
      x_p3_d1_r       <= '0;
      x_p3_d2_r       <= '0;
      x_p3_d3_r       <= '0;
      delta_p1_r      <= '0;
      delta_p1_less_r <= NS_MINUS_WRAP;
      delta_carry2_r  <= 1'b0;
      delta_p2_r      <= '0;
      delta_carry3_r  <= 1'b0;
      delta_p3_r      <= '0;
    end else begin
      delta_frac_r    <= delta_frac_sum[31:0];
      delta_carry1_r  <= delta_frac_sum[32];
      x_p1_d1_r       <= i_x.p1;
      // whether the nanoseconds wrap is known a cycle early, for either carry from the fraction
      x_wraps_r       <= i_x.p1 >= NS_WRAP_LESS_STEP;
      x_wraps_carry_r <= i_x.p1 >= NS_WRAP_LESS_STEP - 32'd1;
      x_p2_d1_r       <= i_x.p2;
      x_p2_d2_r       <= x_p2_d1_r;
      x_p3_d1_r       <= i_x.p3;
      x_p3_d2_r       <= x_p3_d1_r;
      x_p3_d3_r       <= x_p3_d2_r;

      if (COUNT) begin
        delta_p1_r     <= delta_p1_sum[31:0];
        delta_carry2_r <= delta_p1_sum[32];
        delta_p2_r     <= {16'd0, delta_p2_sum[15:0]};
      end else begin
        if (!(delta_carry1_r ? x_wraps_carry_r : x_wraps_r)) begin
          delta_p1_r      <= delta_p1_plain;
          delta_p1_less_r <= delta_p1_wrap;
          delta_carry2_r  <= 1'b0;
        end else begin
          delta_p1_r      <= delta_p1_wrap;
          delta_p1_less_r <= delta_p1_wrap2;
          delta_carry2_r  <= 1'b1;
        end
        delta_p2_r     <= delta_p2_sum[31:0];
        delta_carry3_r <= delta_p2_sum[32];
        delta_p3_r     <= x_p3_d3_r + 16'(delta_carry3_r);
      end
    end
  end

  // accumulator, each piece one cycle behind the one below
  logic [31:0] acc_p0_r;
  logic acc_carry1_r;
  logic [31:0] acc_p1_r;
  logic acc_carry2_r;
  logic [31:0] acc_p2_r;
  logic acc_carry3_r;
  logic [15:0] acc_p3_r;

  logic [32:0] acc_p0_sum;
  logic [31:0] acc_p1_plain;
  logic [31:0] acc_p1_wrap;
  logic [32:0] acc_p1_sum;
  logic [32:0] acc_p2_sum;

  assign acc_p0_sum   = {1'b0, acc_p0_r} + {1'b0, delta_frac_r};
  assign acc_p1_plain = acc_p1_r + delta_p1_r + 32'(acc_carry1_r);
  assign acc_p1_wrap  = acc_p1_r + delta_p1_less_r + 32'(acc_carry1_r);
  assign acc_p1_sum   = {1'b0, acc_p1_r} + {1'b0, delta_p1_r} + 33'(acc_carry1_r);
  assign acc_p2_sum   = {1'b0, acc_p2_r} + {1'b0, delta_p2_r} + 33'(acc_carry2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_p0_r     <= '0;
      acc_carry1_r <= 1'b0;
      acc_p1_r     <= '0;
      acc_carry2_r <= 1'b0;
      acc_p2_r     <= '0;
      acc_carry3_r <= 1'b0;
      acc_p3_r     <= '0;
    end else begin
      acc_p0_r     <= acc_p0_sum[31:0];
      acc_carry1_r <= acc_p0_sum[32];

      if (COUNT) begin
        acc_p1_r     <= acc_p1_sum[31:0];
        acc_carry2_r <= acc_p1_sum[32];
        acc_p2_r     <= {16'd0, acc_p2_sum[15:0]};
      end else begin
        if (acc_p1_wrap[31]) begin
          acc_p1_r     <= acc_p1_plain;
          acc_carry2_r <= 1'b0;
        end else begin
          acc_p1_r     <= acc_p1_wrap;
          acc_carry2_r <= 1'b1;
        end
        acc_p2_r     <= acc_p2_sum[31:0];
        acc_carry3_r <= acc_p2_sum[32];
        acc_p3_r     <= acc_p3_r + delta_p3_r + 16'(acc_carry3_r);
      end
    end
  end

  // skew registers
  logic [2:0][31:0] p0_skew_r;
  logic [1:0][31:0] p1_skew_r;
  logic [31:0] p2_skew_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p0_skew_r <= '0;
      p1_skew_r <= '0;
      p2_skew_r <= '0;
    end else begin
      p0_skew_r <= {p0_skew_r[1:0], acc_p0_r};
      p1_skew_r <= {p1_skew_r[0], acc_p1_r};
      p2_skew_r <= acc_p2_r;
    end
  end

  assign o_pieces = '{p3: acc_p3_r, p2: acc_p2_r, p1: acc_p1_r, p0: acc_p0_r};
  assign o_value  = '{p3: acc_p3_r, p2: p2_skew_r, p1: p1_skew_r[1], p0: p0_skew_r[2]};

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  if (COUNT) begin : g_count_check
    a_top_pieces :
    assert property (@(posedge i_clk) disable iff (in_reset)
                     acc_p2_r[31:16] == '0 && acc_p3_r == '0 && delta_p2_r[31:16] == '0)
    else $error("fz_wide_time_acc: count carries past 80 bits");
  end else begin : g_time_check
    a_ns_range :
    assert property (@(posedge i_clk) disable iff (in_reset) acc_p1_r < NS_WRAP && delta_p1_r < NS_WRAP)
    else $error("fz_wide_time_acc: nanoseconds reached 10^9");

    a_x_ns_range :
    assert property (@(posedge i_clk) disable iff (in_reset) i_x.p1 < NS_WRAP)
    else $error("fz_wide_time_acc: increment not normalized");
  end
`endif

endmodule
