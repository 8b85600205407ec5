// two free clocks, one tracked entry among untracked ones before and after it
module fz_cdc_fifo_formal #(
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH) + 2
) (
    input logic i_wr_clk,
    input logic i_wr_rst_n,
    input logic i_wr_valid,
    input logic i_payload,
    input logic i_track,
    input logic i_rd_clk,
    input logic i_rd_rst_n,
    input logic i_rd_ready
);

  localparam int WIDTH = 3;
  localparam logic [1:0] BEFORE = 2'd0;
  localparam logic [1:0] TRACKED = 2'd1;
  localparam logic [1:0] AFTER = 2'd2;

  logic             o_wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic             o_rd_valid;
  logic [WIDTH-1:0] o_rd_data;

  fz_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_wr_clk,
      .i_wr_rst_n,
      .i_wr_valid,
      .o_wr_ready,
      .i_wr_data(wr_data),
      .i_rd_clk,
      .i_rd_rst_n,
      .o_rd_valid,
      .i_rd_ready,
      .o_rd_data
  );

  // both sides in reset for their first three edges
  logic [1:0] wr_edges_r = '0;
  logic [1:0] rd_edges_r = '0;
  logic starting;

  always_ff @(posedge i_wr_clk) begin
    if (wr_edges_r != 2'd3) wr_edges_r <= wr_edges_r + 1'b1;
  end

  always_ff @(posedge i_rd_clk) begin
    if (rd_edges_r != 2'd3) rd_edges_r <= rd_edges_r + 1'b1;
  end

  assign starting = wr_edges_r != 2'd3 || rd_edges_r != 2'd3;

  always_comb begin
    if (starting) assume (!i_wr_rst_n && !i_rd_rst_n);
`ifdef CHECK_READY
    if (!starting) assume (i_wr_rst_n && i_rd_rst_n);
`endif
  end

  logic push;
  logic pop;
  logic take;
  logic pushed_r = 1'b0;
  logic popped_r = 1'b0;
  logic payload_r = 1'b0;
  logic wr_low_r = 1'b0;
  logic rd_low_r = 1'b0;

  assign push = i_wr_rst_n && i_wr_valid && o_wr_ready;
  assign pop = i_rd_rst_n && o_rd_valid && i_rd_ready;
  assign take = push && i_track && !pushed_r;
  assign wr_data = {take ? TRACKED : (pushed_r ? AFTER : BEFORE), i_payload};

  always_ff @(posedge i_wr_clk) begin
    wr_low_r <= !i_wr_rst_n;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_low_r <= !i_rd_rst_n;
  end

`ifdef CHECK_ORDER
  // read resets counted at the read side and seen through three write edges
  logic [2:0] rd_resets_r = '0;
  logic [2:0] rd_resets_w1_r = '0;
  logic [2:0] rd_resets_w2_r = '0;
  logic [2:0] rd_resets_w3_r = '0;
  logic       doomed_at_push_r = 1'b0;
  logic       doomed_wr_r = 1'b0;
  logic       doomed_rd_r = 1'b0;
  logic       doomed_wr_1_r = 1'b0;
  logic       doomed_wr_2_r = 1'b0;
  logic       doomed_wr_3_r = 1'b0;
  logic       gone;

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n && !rd_low_r) rd_resets_r <= rd_resets_r + 1'b1;
    // a read reset once the entry is in: it must never leave
    if (!i_rd_rst_n && (pushed_r || take)) doomed_rd_r <= 1'b1;
    doomed_wr_1_r <= doomed_wr_r;
    doomed_wr_2_r <= doomed_wr_1_r;
    doomed_wr_3_r <= doomed_wr_2_r;
  end

  always_ff @(posedge i_wr_clk) begin
    rd_resets_w1_r <= rd_resets_r;
    rd_resets_w2_r <= rd_resets_w1_r;
    rd_resets_w3_r <= rd_resets_w2_r;
    if (take) begin
      pushed_r  <= 1'b1;
      payload_r <= i_payload;
      // taken up to the third write edge after a read reset: discarded
      if (rd_resets_r != rd_resets_w3_r) doomed_at_push_r <= 1'b1;
    end
    if (!i_wr_rst_n && pushed_r) doomed_wr_r <= 1'b1;
  end

  // a write reset lets earlier entries out up to the third read edge after it
  assign gone = doomed_rd_r || doomed_at_push_r || doomed_wr_3_r;

  always_ff @(posedge i_rd_clk) begin
    if (pop) begin
      if (o_rd_data[2:1] == TRACKED) popped_r <= 1'b1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!starting && pop) begin
      assert (o_rd_data[2:1] != 2'd3);
      if (o_rd_data[2:1] == TRACKED) begin
        assert (pushed_r && !popped_r && o_rd_data[0] == payload_r);
        assert (!gone);
      end
      if (o_rd_data[2:1] == BEFORE) assert (!popped_r);
      if (o_rd_data[2:1] == AFTER) assert (popped_r || gone);
    end
  end
`endif

`ifdef CHECK_READY
  // each side's transfers, seen by the other side two of its edges later
  logic [COUNT_W-1:0] pushes_r = '0;
  logic [COUNT_W-1:0] pops_r = '0;
  logic [COUNT_W-1:0] pushes_1_r = '0;
  logic [COUNT_W-1:0] pushes_2_r = '0;
  logic [COUNT_W-1:0] pops_1_r = '0;
  logic [COUNT_W-1:0] pops_2_r = '0;
  logic               flushed_r = 1'b0;

  always_ff @(posedge i_wr_clk) begin
    if (push) pushes_r <= pushes_r + 1'b1;
    pops_1_r <= pops_r;
    pops_2_r <= pops_1_r;
    if (!starting && o_wr_ready) flushed_r <= 1'b1;
  end

  always_ff @(posedge i_rd_clk) begin
    if (pop) pops_r <= pops_r + 1'b1;
    pushes_1_r <= pushes_r;
    pushes_2_r <= pushes_1_r;
  end

  // ready low exactly when full, once the first flush has ended, and valid high exactly when an
  // entry is waiting
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n && wr_low_r) assert (!o_wr_ready);
    if (!starting) begin
      if (flushed_r) assert (o_wr_ready == (COUNT_W'(pushes_r - pops_2_r) != COUNT_W'(DEPTH)));
      if (o_wr_ready) assert (COUNT_W'(pushes_r - pops_2_r) != COUNT_W'(DEPTH));
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n && rd_low_r) assert (!o_rd_valid);
    if (!starting) assert (o_rd_valid == (pushes_2_r != pops_r));
  end
`endif

endmodule
