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

  // the flush id steps 00, 01, 11, 10; the odd steps (01, 10) are requests, the even ones mark done
  function automatic logic [1:0] next_id(input logic [1:0] id);
    return {id[0], ~id[1]};
  endfunction

  // crossing registers
  logic wr_stop_r;
  logic [1:0] wr_id_r;
  logic rd_notice_r;
  logic [1:0] rd_echo_r;
  ptr_t wr_gray_r;
  ptr_t rd_gray_r;
  logic [WIDTH-1:0] mem[DEPTH];

  // write side
  logic [1:0] wr_settle_r;
  logic wr_flush_r;
  logic wr_cleared_r;
  logic wr_usable;
  logic wr_answered;
  logic wr_request;
  logic wr_run;
  logic wr_clear;
  logic wr_push;
  logic wr_full;
  logic wr_seen_notice;
  logic [1:0] wr_seen_echo;
  ptr_t wr_bin_r;
  ptr_t wr_rd_gray;

  fz_sync u_wr_notice_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_notice_r),
      .o_sync (wr_seen_notice)
  );

  fz_sync #(
      .WIDTH(2)
  ) u_wr_echo_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_echo_r),
      .o_sync (wr_seen_echo)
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

  assign wr_usable = i_wr_rst_n && wr_settle_r[1];
  assign wr_answered = wr_seen_echo == wr_id_r;
  assign wr_request = wr_usable && wr_answered && !(^wr_id_r) &&
      (wr_seen_notice || (wr_flush_r && !wr_cleared_r));
  assign wr_clear = wr_usable && wr_flush_r && wr_answered && ^wr_id_r;
  assign wr_run = !wr_flush_r;
  assign wr_full = wr_gray_r == {~wr_rd_gray[PTR_W-1:PTR_W-2], wr_rd_gray[PTR_W-3:0]};
  assign o_wr_ready = i_wr_rst_n && wr_run && !wr_full;
  assign wr_push = i_wr_valid && o_wr_ready;

  // flush sequence, write side leads
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_settle_r  <= '0;
      wr_flush_r   <= 1'b1;
      wr_cleared_r <= 1'b0;
      wr_stop_r    <= 1'b1;
    end else begin
      // the synchronizers show the other side from cycle 2
      wr_settle_r <= {wr_settle_r[0], 1'b1};
      if (wr_request) begin
        wr_flush_r   <= 1'b1;
        wr_cleared_r <= 1'b0;
        wr_stop_r    <= 1'b0;
      end else if (wr_clear) begin
        // a request sent before a write reset clears, but a new one must follow it
        wr_cleared_r <= !wr_stop_r;
      end else if (wr_usable && wr_flush_r && wr_answered) begin
        wr_flush_r <= 1'b0;
      end
    end
  end

  // The id is not reset, because a reset that moved it could leave two steps in flight. It steps
  // only when the read side has echoed it, so from any start value the echo catches up in one step.
  always_ff @(posedge i_wr_clk) begin
    if (wr_request || wr_clear) begin
      wr_id_r <= next_id(wr_id_r);
    end
  end

  // a reset must not move the Gray pointer, because the read side may be sampling it. The
  // pointers are cleared only once the read side answers a request and ignores them.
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
  logic [1:0] rd_settle_r;
  logic rd_stop_r;
  logic rd_usable;
  logic rd_new;
  logic rd_answer;
  logic rd_run;
  logic rd_clear;
  logic rd_pop;
  logic rd_empty;
  logic rd_seen_stop;
  logic [1:0] rd_seen_id;
  ptr_t rd_bin_r;
  ptr_t rd_wr_gray;

  fz_sync u_rd_stop_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_stop_r),
      .o_sync (rd_seen_stop)
  );

  fz_sync #(
      .WIDTH(2)
  ) u_rd_id_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_id_r),
      .o_sync (rd_seen_id)
  );

  fz_sync #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n && rd_run),
      .i_async(wr_gray_r),
      .o_sync (rd_wr_gray)
  );

  assign rd_usable = i_rd_rst_n && rd_settle_r[1];
  assign rd_new = rd_usable && rd_seen_id != rd_echo_r;
  assign rd_answer = rd_new && ^rd_seen_id;
  assign rd_clear = rd_answer;
  assign rd_run = !rd_stop_r;
  assign rd_empty = rd_gray_r == rd_wr_gray;
  assign o_rd_valid = i_rd_rst_n && rd_run && !rd_empty;
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign o_rd_data = mem[rd_bin_r[ADDR_W-1:0]];

  // the notice asks for a flush and is held until a request seen after it is answered
  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_settle_r <= '0;
      rd_stop_r   <= 1'b1;
      rd_notice_r <= 1'b1;
    end else begin
      rd_settle_r <= {rd_settle_r[0], 1'b1};
      if (rd_answer) begin
        rd_stop_r   <= 1'b1;
        rd_notice_r <= 1'b0;
      end else if (rd_usable && rd_run) begin
        if (rd_seen_stop) begin
          rd_stop_r   <= 1'b1;
          rd_notice_r <= 1'b1;
        end
      end else if (rd_usable && !rd_notice_r && !(^rd_seen_id)) begin
        rd_stop_r <= 1'b0;
      end
    end
  end

  // not reset, for the reason given at the write side's id
  always_ff @(posedge i_rd_clk) begin
    if (rd_new) begin
      rd_echo_r <= rd_seen_id;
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
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_wr_reset = !i_wr_rst_n || !$sampled(i_wr_rst_n);
  let in_rd_reset = !i_rd_rst_n || !$sampled(i_rd_rst_n);
  // verilog_format: on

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

  a_wr_run_cleared :
  assert property (@(posedge i_wr_clk) disable iff (in_wr_reset) wr_run |-> wr_cleared_r && !wr_stop_r)
  else $error("fz_cdc_fifo: write side runs without a flush of its own");

  a_wr_run_answered :
  assert property (@(posedge i_wr_clk) disable iff (in_wr_reset) wr_run |-> wr_answered && !(^wr_id_r))
  else $error("fz_cdc_fifo: write side runs with a flush id unanswered");

  a_rd_run_answered :
  assert property (@(posedge i_rd_clk) disable iff (in_rd_reset) rd_run |-> !rd_notice_r)
  else $error("fz_cdc_fifo: read side runs before answering a request");

  a_wr_gray_code :
  assert property (@(posedge i_wr_clk) disable iff (in_wr_reset || !wr_run) wr_gray_r == to_gray(
      wr_bin_r
  ))
  else $error("fz_cdc_fifo: write pointer and its Gray code differ");

  a_rd_gray_code :
  assert property (@(posedge i_rd_clk) disable iff (in_rd_reset || !rd_run) rd_gray_r == to_gray(
      rd_bin_r
  ))
  else $error("fz_cdc_fifo: read pointer and its Gray code differ");

  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (in_wr_reset) !$past(
      wr_clear
  ) |-> $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1)
  else $error("fz_cdc_fifo: write Gray pointer moved by more than one bit");

  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (in_rd_reset) !$past(
      rd_clear
  ) |-> $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1)
  else $error("fz_cdc_fifo: read Gray pointer moved by more than one bit");

  a_wr_occupancy :
  assert property (@(posedge i_wr_clk) disable iff (in_wr_reset || !wr_run)
    PTR_W'(wr_bin_r - from_gray(
      wr_rd_gray
  )) <= PTR_W'(DEPTH))
  else $error("fz_cdc_fifo: write side holds more than DEPTH entries");

  a_rd_occupancy :
  assert property (@(posedge i_rd_clk) disable iff (in_rd_reset || !rd_run) PTR_W'(from_gray(
      rd_wr_gray
  ) - rd_bin_r) <= PTR_W'(DEPTH))
  else $error("fz_cdc_fifo: read side sees more than DEPTH entries");

  a_wr_clear_acked :
  assert property (@(posedge i_wr_clk) disable iff (in_wr_reset) wr_clear |-> wr_flush_r)
  else $error("fz_cdc_fifo: write pointers cleared outside a flush request");

  a_rd_output_stable :
  assert property (@(posedge i_rd_clk) disable iff (in_rd_reset)
    (o_rd_valid && !i_rd_ready) |=> (!o_rd_valid || $stable(
      o_rd_data
  )))
  else $error("fz_cdc_fifo: head entry changed while waiting for ready");

  a_controls_known :
  assert property (@(posedge i_wr_clk) disable iff (in_wr_reset) !$isunknown(i_wr_valid))
  else $error("fz_cdc_fifo: unknown write valid");
`endif

endmodule
