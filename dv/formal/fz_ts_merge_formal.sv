module fz_ts_merge_formal #(
    parameter  int NUM_PORTS = 2,
    parameter  int WIDTH     = 8,
    parameter  int DEPTH     = 4,
    localparam int COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [NUM_PORTS-1:0]            i_valid,
    input logic [NUM_PORTS-1:0][WIDTH-1:0] i_data,
    input logic                            i_ready,
    input logic                            i_track
);

  logic [NUM_PORTS-1:0] o_ready;
  logic                 o_valid;
  logic [    WIDTH-1:0] o_data;

  fz_ts_merge #(
      .NUM_PORTS(NUM_PORTS),
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH)
  ) dut (
      .i_clk,
      .i_rst_n,
      .i_valid,
      .o_ready,
      .i_data,
      .o_valid,
      .i_ready,
      .o_data
  );

  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // an offered item stays until it is taken, as the bank queues hold it
  logic [NUM_PORTS-1:0] valid_r;
  logic [NUM_PORTS-1:0][WIDTH-1:0] data_r;
  logic [NUM_PORTS-1:0] ready_r;

  always_ff @(posedge i_clk) begin
    valid_r <= i_rst_n ? i_valid : '0;
    data_r  <= i_data;
    ready_r <= o_ready;
  end

  always_comb begin
    if (!start_r) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (valid_r[port] && !ready_r[port]) assume (i_valid[port] && i_data[port] == data_r[port]);
      end
    end
  end

  // shadow occupancy and one tracked item
  logic taken;
  logic [WIDTH-1:0] taken_data;
  logic pop;
  logic [COUNT_W-1:0] count_r;
  logic tracking_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [WIDTH-1:0] tracked_r;

  always_comb begin
    taken = 1'b0;
    taken_data = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (o_ready[port] && i_valid[port]) begin
        taken = 1'b1;
        taken_data = i_data[port];
      end
    end
  end

  assign pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      tracking_r <= 1'b0;
    end else begin
      count_r <= count_r + COUNT_W'(taken) - COUNT_W'(pop);
      if (i_track && taken && !tracking_r) begin
        tracking_r <= 1'b1;
        tracked_r  <= taken_data;
        ahead_r    <= count_r - COUNT_W'(pop);
      end else if (tracking_r && pop) begin
        if (ahead_r == '0) tracking_r <= 1'b0;
        else ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // waits of each port, in items taken from other ports
  logic [NUM_PORTS-1:0][COUNT_W:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n || !i_valid[port] || o_ready[port]) wait_r[port] <= '0;
      else if (taken) wait_r[port] <= wait_r[port] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
`ifdef CHECK_ORDER
      // one item per cycle at most, each leaves after exactly the items taken before it
      assert ((o_ready & (o_ready - 1'b1)) == '0 && (o_ready & ~i_valid) == '0);
      if (tracking_r && ahead_r == '0) assert (o_valid && o_data == tracked_r);
      assert (!tracking_r || ahead_r < count_r);
      assert (dut.u_out.count_r == count_r);
      if (tracking_r) assert (dut.u_out.g_flops.mem[(int'(dut.u_out.g_flops.rd_ptr_r) + int'(ahead_r)) % DEPTH] == tracked_r);
      assert ((int'(dut.u_out.g_flops.rd_ptr_r) + int'(count_r)) % DEPTH == int'(dut.u_out.g_flops.wr_ptr_r));
`endif
`ifdef CHECK_SERVE
      // an item is taken whenever one is offered and the output queue has room, and a waiting port
      // is passed over by fewer items than there are ports
      assert ((o_ready != '0) == (i_valid != '0 && count_r != COUNT_W'(DEPTH)));
      assert (dut.u_out.count_r == count_r);
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (wait_r[port] < (COUNT_W + 1)'(NUM_PORTS));
      end
`endif
    end
  end

endmodule
