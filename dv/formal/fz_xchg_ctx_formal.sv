module fz_xchg_ctx_formal
  import fz_pkg::*;
  import fz_xchg_pkg::*;
#(
    parameter  int NUM_PORTS = 1,
    localparam int NUM_CTX   = NUM_PORTS * NUM_DOMAINS,
    localparam int CTX_W     = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int DESC_W    = $clog2(DESC_DEPTH + 1)
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input fz_cfg_t                        i_cfg,
    input logic           [         31:0] i_now,
    input logic                           i_t3_valid,
    input fz_xchg_t3_t                    i_t3,
    input logic                           i_msg_valid,
    input fz_msg_t                        i_msg,
    input logic                           i_tick_valid,
    input logic           [    CTX_W-1:0] i_tick_ctx,
    input logic                           i_credit_full,
    input logic           [NUM_PORTS-1:0] i_link_delay_valid,
    input fz_link_delay_t [NUM_PORTS-1:0] i_link_delay,
    input logic           [   DESC_W-1:0] i_sync_count,
    input logic           [   DESC_W-1:0] i_delay_req_count,
    input logic                           i_meas_taken,
    input logic                           i_track,
    input logic           [    CTX_W-1:0] i_ctx
);

  logic t3_ready;
  logic msg_ready;
  logic tick_ready;
  logic credit_take;
  logic sync_push;
  fz_gen_desc_t sync;
  logic delay_req_push;
  fz_gen_desc_t delay_req;
  logic job_valid;
  fz_xchg_job_t job;
  logic epoch_discard;
  logic identity_discard;
  logic ns_range_discard;
  logic sync_no_ts;

  fz_xchg_ctx #(
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .i_clk,
      .i_rst_n,
      .i_cfg,
      .i_now,
      .i_t3_valid,
      .o_t3_ready        (t3_ready),
      .i_t3,
      .i_msg_valid,
      .o_msg_ready       (msg_ready),
      .i_msg,
      .i_tick_valid,
      .o_tick_ready      (tick_ready),
      .i_tick_ctx,
      .i_credit_full,
      .o_credit_take     (credit_take),
      .i_link_delay_valid,
      .i_link_delay,
      .i_sync_count,
      .o_sync_push       (sync_push),
      .o_sync            (sync),
      .i_delay_req_count,
      .o_delay_req_push  (delay_req_push),
      .o_delay_req       (delay_req),
      .o_job_valid       (job_valid),
      .o_job             (job),
      .i_meas_taken,
      .o_epoch_discard   (epoch_discard),
      .o_identity_discard(identity_discard),
      .o_ns_range_discard(ns_range_discard),
      .o_sync_no_ts      (sync_no_ts)
  );

  // reset first, symbolic context held
  logic start_r = 1'b1;
  logic [CTX_W-1:0] ctx_r;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
    ctx_r   <= i_ctx;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
    if (!start_r) assume (i_ctx == ctx_r);
    // the port field of a request names a port of the build
    assume (int'(i_t3.port) < NUM_PORTS && int'(i_msg.port) < NUM_PORTS);
  end

  // events taken, by kind and context
  logic taken;
  logic [1:0] taken_kind;
  logic [CTX_W-1:0] taken_ctx;

  assign taken = t3_ready || msg_ready || tick_ready;
  assign taken_kind = t3_ready ? 2'd1 : (msg_ready ? 2'd2 : 2'd3);
  assign taken_ctx = t3_ready ? CTX_W'({i_t3.port, i_t3.tb})
                   : (msg_ready ? CTX_W'({i_msg.port, i_msg.tb}) : i_tick_ctx);

`ifdef CHECK_ONE_IN_FLIGHT
  // at most one read-modify-write of a context between its read and its write, and every read of
  // the symbolic context returns the row last written to it
  logic [2:0] flight_r;
  logic written_r;
  fz_xchg_ctx_t last_row_r;
  logic read1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r  <= '0;
      written_r <= 1'b0;
      read1_r   <= 1'b0;
    end else begin
      flight_r <= flight_r + 3'(taken && taken_ctx == ctx_r)
          - 3'(dut.ram_we && dut.p2_ctx_r == ctx_r);
      read1_r <= taken && taken_ctx == ctx_r;
      if (dut.ram_we && dut.p2_ctx_r == ctx_r) begin
        written_r  <= 1'b1;
        last_row_r <= dut.row_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      assert (flight_r <= 3'd1);
      if (read1_r && written_r) assert (dut.ram_rdata == last_row_r);
      assert (written_r == dut.row_valid_r[ctx_r]);
      if (written_r && !(dut.ram_we && dut.p2_ctx_r == ctx_r)) assert (dut.u_ram.g_flops.mem[ctx_r] == last_row_r);
      assert (flight_r == 3'(dut.p1_valid_r && dut.p1_ctx_r == ctx_r) + 3'(dut.p2_valid_r && dut.p2_ctx_r == ctx_r));
      if (read1_r) assert (dut.p1_valid_r && dut.p1_ctx_r == ctx_r);
    end
  end
`endif

`ifdef CHECK_APPLIED_ONCE
  // a tracked event is written back exactly once, two cycles after it is taken, to its context with
  // its kind, and every write back comes from an event taken two cycles earlier
  logic [1:0] taken_r;
  logic [1:0][1:0] kind_r;
  logic [1:0][CTX_W-1:0] where_r;
  logic [1:0] tracked_r;
  logic tracking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r    <= '0;
      tracked_r  <= '0;
      tracking_r <= 1'b0;
    end else begin
      taken_r    <= {taken_r[0], taken};
      kind_r     <= {kind_r[0], taken_kind};
      where_r    <= {where_r[0], taken_ctx};
      tracked_r  <= {tracked_r[0], taken && i_track && !tracking_r};
      if (taken && i_track) tracking_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      assert (dut.ram_we == taken_r[1]);
      if (taken_r[1]) assert (dut.p2_ctx_r == where_r[1] && dut.p2_kind_r == kind_r[1]);
      if (tracked_r[1]) assert (dut.ram_we && dut.p2_ctx_r == where_r[1]);
      assert (int'(t3_ready) + int'(msg_ready) + int'(tick_ready) <= 1);
      assert (dut.p1_valid_r == taken_r[0] && dut.p2_valid_r == taken_r[1]);
    end
  end
`endif

`ifdef CHECK_MEAS_ROOM
  // jobs sent to the measurement queue and not yet taken by the servo never exceed its depth; the
  // servo may take any job already sent, earlier than the arithmetic would let it
  logic [5:0] jobs_r;
  logic [1:0] in_flight;

  assign in_flight = 2'(dut.p1_valid_r && (dut.p1_kind_r == 2'd1 || dut.p1_kind_r == 2'd2))
      + 2'(dut.p2_valid_r && (dut.p2_kind_r == 2'd1 || dut.p2_kind_r == 2'd2));

  always_comb begin
    if (i_meas_taken) assume (jobs_r != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_r <= '0;
    end else begin
      jobs_r <= jobs_r + 6'(job_valid) - 6'(i_meas_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      assert (int'(jobs_r) + int'(job_valid) <= MEAS_DEPTH);
      assert (int'(dut.meas_pending_r) == int'(in_flight) + int'(jobs_r) + int'(job_valid));
    end
  end
`endif

endmodule
