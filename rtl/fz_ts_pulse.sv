module fz_ts_pulse #(
    parameter  int NUM_IN  = 8,
    parameter  int COUNT_W = 8,
    localparam int SUM_W   = $clog2(NUM_IN + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [NUM_IN-1:0] i_event,
    output logic              o_pulse
);

  logic [ NUM_IN-1:0] event_r;
  logic [  SUM_W-1:0] sum;
  logic [  SUM_W-1:0] sum_r;
  logic [COUNT_W-1:0] pending_r;
  logic [COUNT_W-1:0] pending_nxt;

  // event capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
    end else begin
      event_r <= i_event;
    end
  end

  // population count
  always_comb begin
    sum = '0;
    for (int i = 0; i < NUM_IN; i++) begin
      sum = sum + SUM_W'(event_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else begin
      sum_r <= sum;
    end
  end

  // one pulse per cycle while events are pending
  always_comb begin
    pending_nxt = pending_r + COUNT_W'(sum_r);
    if (pending_r != '0) begin
      pending_nxt = pending_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  assign o_pulse = pending_r != '0;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (COUNT_W + 1)'(pending_r) + (COUNT_W + 1)'(sum_r) < (COUNT_W + 1)'(2 ** COUNT_W))
  else $error("fz_ts_pulse: pending count wrapped");
`endif

endmodule
