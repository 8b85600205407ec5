module fz_xchg_credit_formal
  import fz_pkg::*;
  import fz_xchg_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input fz_cfg_t        i_cfg,
    input logic    [31:0] i_now,
    input logic           i_take,
    input logic           i_follow_up_sent
);

  localparam int COUNT_W = $clog2(FOLLOW_UP_CREDITS + 1);

  logic full;
  logic timeout;

  fz_xchg_credit dut (
      .i_clk,
      .i_rst_n,
      .i_cfg,
      .i_now,
      .i_take,
      .i_follow_up_sent,
      .o_full   (full),
      .o_timeout(timeout)
  );

  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  // a two-step Sync is launched only while a credit is free
  always_comb begin
    if (start_r) assume (!i_rst_n);
    if (i_take) assume (!full);
  end

  // credits owed, counted here from takes and returns
  logic [COUNT_W-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + COUNT_W'(i_take) - COUNT_W'(dut.pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      // the deadline queue never overruns, holds one deadline per owed credit, and is full only
      // when eight are owed
      assert (!dut.take_r || dut.fifo_ready);
      assert (owed_r <= COUNT_W'(FOLLOW_UP_CREDITS));
      assert (owed_r == COUNT_W'(dut.fifo_count) + COUNT_W'(dut.take_r));
      assert (full == (owed_r == COUNT_W'(FOLLOW_UP_CREDITS)));
      assert (dut.u_deadlines.count_r == dut.fifo_count && dut.fifo_count <= 4'(FOLLOW_UP_CREDITS));
    end
  end

endmodule
