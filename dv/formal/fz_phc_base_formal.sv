module fz_phc_base_formal
  import fz_pkg::*;
#(
    parameter int CHECK = 0,
    parameter int SETTLE = 12
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic        [30:0] i_slew_bound,
    input logic               i_extra_next,
    input logic               i_set,
    input logic               i_step,
    input logic               i_rate,
    input logic               i_slew,
    input fz_time_t           i_set_value,
    input fz_stime_t          i_step_value,
    input logic signed [31:0] i_rate_word,
    input logic signed [63:0] i_slew_value
);

  localparam int CHECK_NS_RANGE = 0;
  localparam int CHECK_FORWARD = 1;
  localparam logic [29:0] NS_WRAP = 30'd1_000_000_000;

  fz_time_t  time_now;
  fz_epoch_t epoch;

  fz_phc_base u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slew_bound(i_slew_bound),
      .i_extra_next(i_extra_next),
      .i_set       (i_set),
      .i_step      (i_step),
      .i_rate      (i_rate),
      .i_slew      (i_slew),
      .i_set_value (i_set_value),
      .i_step_value(i_step_value),
      .i_rate_word (i_rate_word),
      .i_slew_value(i_slew_value),
      .o_time      (time_now),
      .o_epoch     (epoch)
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // commands as the time unit gives them
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (!(i_set && i_step));
    if (i_set) assume (i_set_value.ns < NS_WRAP);
    if (i_step) assume (i_step_value.ns < NS_WRAP);
  end

  // cycles since the last set-time or step, saturated
  // the seconds wrap modulo 2^48, which is not a move backward
  logic [4:0] quiet_r;
  logic past_rst_n_r = 1'b0;
  fz_time_t time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_set || i_step) begin
      quiet_r <= '0;
    end else if (quiet_r != '1) begin
      quiet_r <= quiet_r + 5'd1;
    end
    past_rst_n_r <= i_rst_n;
    time_r <= time_now;
  end

  if (CHECK == CHECK_NS_RANGE) begin : g_ns_range
    always_comb begin
      if (i_rst_n && !first_r) assert (time_now.ns < NS_WRAP);
    end
  end

  if (CHECK == CHECK_FORWARD) begin : g_forward
    always_comb begin
      if (i_rst_n && past_rst_n_r && quiet_r >= 5'(SETTLE)) assert (time_now > time_r || (time_r.sec == '1 && time_now.sec == '0));
    end
  end

endmodule
