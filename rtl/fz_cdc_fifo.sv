module fz_cdc_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 8
) (
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [WIDTH-1:0] o_rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = ADDR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t to_gray(input ptr_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic ptr_t from_gray(input ptr_t value);
    ptr_t result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // crossing registers
  logic wr_req_r;
  logic rd_notice_r;
  logic rd_ack_r;
  ptr_t wr_gray_r;
  ptr_t rd_gray_r;
  logic [WIDTH-1:0] mem[DEPTH];

  // write side
  logic wr_drop_r;
  logic wr_run;
  logic wr_clear;
  logic wr_push;
  logic wr_full;
  logic wr_seen_notice;
  logic wr_seen_ack;
  ptr_t wr_bin_r;
  ptr_t wr_rd_gray;

  fz_sync u_wr_notice_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_notice_r),
      .o_sync (wr_seen_notice)
  );

  fz_sync u_wr_ack_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_ack_r),
      .o_sync (wr_seen_ack)
  );

  // the read pointer is ignored, held at zero, while this side is not running
  fz_sync #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n && wr_run),
      .i_async(rd_gray_r),
      .o_sync (wr_rd_gray)
  );

  assign wr_run = !wr_req_r && !wr_drop_r;
  assign wr_clear = i_wr_rst_n && wr_req_r && wr_seen_ack;
  assign wr_full = wr_gray_r == {~wr_rd_gray[PTR_W-1:PTR_W-2], wr_rd_gray[PTR_W-3:0]};
  assign o_wr_ready = i_wr_rst_n && wr_run && !wr_full;
  assign wr_push = i_wr_valid && o_wr_ready;

  // flush handshake, write side leads
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_req_r  <= 1'b1;
      wr_drop_r <= 1'b0;
    end else if (wr_req_r) begin
      if (wr_seen_ack) begin
        wr_req_r  <= 1'b0;
        wr_drop_r <= 1'b1;
      end
    end else if (wr_drop_r) begin
      // a read reset during the drop starts the next flush at once, so nothing is taken between
      if (!wr_seen_ack) begin
        wr_drop_r <= 1'b0;
        wr_req_r  <= wr_seen_notice;
      end
    end else if (wr_seen_notice) begin
      wr_req_r <= 1'b1;
    end
  end

  // a reset must not move the Gray pointer, because the read side may be sampling it. The
  // pointers are cleared only once the read side acknowledges the flush and ignores them.
  always_ff @(posedge i_wr_clk) begin
    if (wr_clear) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else if (wr_push) begin
      wr_bin_r  <= wr_bin_r + 1'b1;
      wr_gray_r <= to_gray(wr_bin_r + 1'b1);
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      mem[wr_bin_r[ADDR_W-1:0]] <= i_wr_data;
    end
  end

  // read side
  logic rd_run;
  logic rd_clear;
  logic rd_pop;
  logic rd_empty;
  logic rd_seen_req;
  ptr_t rd_bin_r;
  ptr_t rd_wr_gray;

  fz_sync u_rd_level_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_req_r),
      .o_sync (rd_seen_req)
  );

  fz_sync #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n && rd_run),
      .i_async(wr_gray_r),
      .o_sync (rd_wr_gray)
  );

  assign rd_run = !rd_notice_r && !rd_ack_r;
  assign rd_clear = i_rd_rst_n && rd_seen_req && !rd_ack_r;
  assign rd_empty = rd_gray_r == rd_wr_gray;
  assign o_rd_valid = i_rd_rst_n && rd_run && !rd_empty;
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign o_rd_data = mem[rd_bin_r[ADDR_W-1:0]];

  // a read reset is announced by the notice and answered by the write side's request
  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_notice_r <= 1'b1;
      rd_ack_r    <= 1'b0;
    end else if (rd_ack_r) begin
      if (!rd_seen_req) begin
        rd_ack_r <= 1'b0;
      end
    end else if (rd_seen_req) begin
      rd_notice_r <= 1'b0;
      rd_ack_r    <= 1'b1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (rd_clear) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else if (rd_pop) begin
      rd_bin_r  <= rd_bin_r + 1'b1;
      rd_gray_r <= to_gray(rd_bin_r + 1'b1);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("fz_cdc_fifo: DEPTH %0d is not a power of two of at least 4", DEPTH);
  end

  a_wr_idle_in_reset :
  assert property (@(posedge i_wr_clk) !i_wr_rst_n |-> !o_wr_ready)
  else $error("fz_cdc_fifo: write ready in reset");

  a_rd_idle_in_reset :
  assert property (@(posedge i_rd_clk) !i_rd_rst_n |-> !o_rd_valid)
  else $error("fz_cdc_fifo: read valid in reset");

  a_wr_states :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) !(wr_req_r && wr_drop_r))
  else $error("fz_cdc_fifo: write flush states overlap");

  a_rd_states :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) !(rd_notice_r && rd_ack_r))
  else $error("fz_cdc_fifo: read flush states overlap");

  a_wr_gray_code :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_run) wr_gray_r == to_gray(
      wr_bin_r
  ))
  else $error("fz_cdc_fifo: write pointer and its Gray code differ");

  a_rd_gray_code :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_run) rd_gray_r == to_gray(
      rd_bin_r
  ))
  else $error("fz_cdc_fifo: read pointer and its Gray code differ");

  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) !$past(
      wr_clear
  ) |-> $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1)
  else $error("fz_cdc_fifo: write Gray pointer moved by more than one bit");

  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) !$past(
      rd_clear
  ) |-> $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1)
  else $error("fz_cdc_fifo: read Gray pointer moved by more than one bit");

  a_wr_occupancy :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_run)
    PTR_W'(wr_bin_r - from_gray(
      wr_rd_gray
  )) <= PTR_W'(DEPTH))
  else $error("fz_cdc_fifo: write side holds more than DEPTH entries");

  a_rd_occupancy :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_run) PTR_W'(from_gray(
      rd_wr_gray
  ) - rd_bin_r) <= PTR_W'(DEPTH))
  else $error("fz_cdc_fifo: read side sees more than DEPTH entries");

  a_wr_clear_acked :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_clear |-> wr_req_r)
  else $error("fz_cdc_fifo: write pointers cleared outside a flush request");

  a_rd_output_stable :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    (o_rd_valid && !i_rd_ready) |=> (!o_rd_valid || $stable(
      o_rd_data
  )))
  else $error("fz_cdc_fifo: head entry changed while waiting for ready");

  a_controls_known :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) !$isunknown(i_wr_valid))
  else $error("fz_cdc_fifo: unknown write valid");
`endif

endmodule
