// one tracked item: its data and the number of items ahead of it
module fz_fifo_formal #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_track
);

  logic               o_ready;
  logic               o_valid;
  logic [  WIDTH-1:0] o_data;
  logic [COUNT_W-1:0] o_count;

  fz_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk,
      .i_rst_n,
      .i_valid,
      .o_ready,
      .i_data,
      .o_valid,
      .i_ready,
      .o_data,
      .o_count
  );

  // reset first
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // shadow occupancy and the tracked item
  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_r;
  logic tracking_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [WIDTH-1:0] tracked_r;
  logic track_now;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign track_now = i_track && push && !tracking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
      if (track_now) begin
        tracking_r <= 1'b1;
        tracked_r  <= i_data;
        ahead_r    <= count_r - COUNT_W'(pop);
      end else if (tracking_r && pop) begin
        if (ahead_r == '0) begin
          tracking_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
`ifdef CHECK_ORDER
      // the tracked item leaves after exactly the items ahead of it, with its own data
      if (tracking_r && ahead_r == '0) assert (o_valid && o_data == tracked_r);
      assert (!tracking_r || ahead_r < count_r);
      assert (dut.count_r == count_r);
      if (tracking_r) assert (dut.g_flops.mem[(int'(dut.g_flops.rd_ptr_r) + int'(ahead_r)) % DEPTH] == tracked_r);
      assert ((int'(dut.g_flops.rd_ptr_r) + int'(count_r)) % DEPTH == int'(dut.g_flops.wr_ptr_r));
`endif
`ifdef CHECK_READY
      assert (o_ready == (count_r != COUNT_W'(DEPTH)));
      assert (o_count == count_r);
`endif
    end
  end

endmodule
