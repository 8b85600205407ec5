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

  localparam int WIDTH = 4;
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

  // each side's inputs change only as its own clock rises, as a register of that domain drives them
  logic [4:0] wr_inputs;
  logic [4:0] wr_inputs_past;
  logic [2:0] rd_inputs;
  logic [2:0] rd_inputs_past;
  logic       armed;

  assign wr_inputs = {i_wr_clk, i_wr_rst_n, i_wr_valid, i_payload, i_track};
  assign rd_inputs = {i_rd_clk, i_rd_rst_n, i_rd_ready};

  for (genvar i = 0; i < 5; i++) begin : g_wr_past
    fz_formal_past u_past (
        .i_value(wr_inputs[i]),
        .o_past (wr_inputs_past[i])
    );
  end

  for (genvar i = 0; i < 3; i++) begin : g_rd_past
    fz_formal_past u_past (
        .i_value(rd_inputs[i]),
        .o_past (rd_inputs_past[i])
    );
  end

  fz_formal_past u_armed (
      .i_value(1'b1),
      .o_past (armed)
  );

  always_comb begin
    if (armed && !(i_wr_clk && !wr_inputs_past[4])) assume (wr_inputs[3:0] == wr_inputs_past[3:0]);
    if (armed && !(i_rd_clk && !rd_inputs_past[2])) assume (rd_inputs[1:0] == rd_inputs_past[1:0]);
  end

  // neither clock rises more than twice between two rises of the other, which covers the two pairs
  // of clocks in use (a ratio of 5 to 4) with room to spare
  logic [1:0] wr_rises_r = '0;
  logic [1:0] rd_rises_r = '0;
  logic [1:0] wr_rises_at_rd_r = '0;
  logic [1:0] rd_rises_at_wr_r = '0;

  always_ff @(posedge i_wr_clk) begin
    wr_rises_r <= wr_rises_r + 1'b1;
    rd_rises_at_wr_r <= rd_rises_r;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_rises_r <= rd_rises_r + 1'b1;
    wr_rises_at_rd_r <= wr_rises_r;
  end

  always_comb begin
    assume (2'(wr_rises_r - wr_rises_at_rd_r) <= 2'd2);
    assume (2'(rd_rises_r - rd_rises_at_wr_r) <= 2'd2);
  end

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
  // each entry carries its tag, a mark set on entries taken after a write reset that followed the
  // tracked entry, and a free payload bit
  logic marked;

  assign wr_data = {take ? TRACKED : (pushed_r ? AFTER : BEFORE), marked, i_payload};

  always_ff @(posedge i_wr_clk) begin
    wr_low_r <= !i_wr_rst_n;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_low_r <= !i_rd_rst_n;
  end

`ifdef CHECK_ORDER
  // A synchronizer whose first flop resolves late adds a receiving cycle to a crossing, so the
  // windows of the Resets section each take one edge more here: entries from before a write reset
  // may leave up to the fourth read edge after it, and an entry taken in the first four write edges
  // after a read reset's first low edge, or while the read side is in reset, may be discarded or kept.
  logic [2:0] rd_resets_r = '0;
  logic [2:0] rd_resets_w1_r = '0;
  logic [2:0] rd_resets_w2_r = '0;
  logic [2:0] rd_resets_w3_r = '0;
  logic [2:0] rd_resets_w4_r = '0;
  logic       either_r = 1'b0;
  logic       doomed_wr_r = 1'b0;
  logic       doomed_rd_r = 1'b0;
  logic [3:0] doomed_wr_seen_r = '0;
  logic       gone;

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n && !rd_low_r) rd_resets_r <= rd_resets_r + 1'b1;
    // a read reset once the entry is in: it must never leave
    if (!i_rd_rst_n && pushed_r) doomed_rd_r <= 1'b1;
    doomed_wr_seen_r <= {doomed_wr_seen_r[2:0], doomed_wr_r};
  end

  always_ff @(posedge i_wr_clk) begin
    rd_resets_w1_r <= rd_resets_r;
    rd_resets_w2_r <= rd_resets_w1_r;
    rd_resets_w3_r <= rd_resets_w2_r;
    rd_resets_w4_r <= rd_resets_w3_r;
    if (take) begin
      pushed_r  <= 1'b1;
      payload_r <= i_payload;
      if (rd_resets_r != rd_resets_w4_r || !i_rd_rst_n) either_r <= 1'b1;
    end
    if (!i_wr_rst_n && pushed_r) doomed_wr_r <= 1'b1;
  end

  assign gone = doomed_rd_r || doomed_wr_seen_r[3];
  assign marked = doomed_wr_r;

  always_ff @(posedge i_rd_clk) begin
    if (pop) begin
      if (o_rd_data[3:2] == TRACKED) popped_r <= 1'b1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!starting && pop) begin
      assert (o_rd_data[3:2] != 2'd3);
      if (o_rd_data[3:2] == TRACKED) begin
        assert (pushed_r && !popped_r && o_rd_data[1:0] == {1'b0, payload_r});
        assert (!gone);
      end
      if (o_rd_data[3:2] == BEFORE) assert (!popped_r);
      // an entry from after a write reset may pass a tracked entry that the flush discards
      if (o_rd_data[3:2] == AFTER) assert (popped_r || gone || either_r || o_rd_data[1]);
    end
  end
`endif

`ifdef CHECK_READY
  assign marked = 1'b0;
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
