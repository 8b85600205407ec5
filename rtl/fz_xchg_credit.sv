module fz_xchg_credit
  import fz_pkg::*;
  import fz_xchg_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    // the follow-up timeout alone is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [31:0] i_now,
    input  logic           i_take,
    input  logic           i_follow_up_sent,
    output logic           o_full,
    output logic           o_timeout
);

  localparam int COUNT_W = $clog2(FOLLOW_UP_CREDITS + 1);

  logic [COUNT_W-1:0] owed_r;
  logic take_r;
  logic [31:0] deadline_r;
  logic head_valid;
  logic [31:0] head_deadline;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] head_late;
  /* verilator lint_on UNUSEDSIGNAL */
  logic expired_r;
  logic pop;
  logic give_back;
  logic fifo_ready;
  logic [$clog2(FOLLOW_UP_CREDITS + 1)-1:0] fifo_count;

  // deadline of each credit, oldest first
  always_ff @(posedge i_clk) begin
    deadline_r <= i_now + i_cfg.global_cfg.follow_up_timeout;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
    end else begin
      take_r <= i_take;
    end
  end

  fz_fifo #(
      .WIDTH(32),
      .DEPTH(FOLLOW_UP_CREDITS)
  ) u_deadlines (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take_r),
      .o_ready(fifo_ready),
      .i_data (deadline_r),
      .o_valid(head_valid),
      .i_ready(pop),
      .o_data (head_deadline),
      .o_count(fifo_count)
  );

  // the expiry compare is registered, and a pop in between cancels it
  assign head_late = i_now - head_deadline;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expired_r <= 1'b0;
    end else begin
      expired_r <= head_valid && !pop && !head_late[31];
    end
  end

  assign give_back = expired_r && !i_follow_up_sent;
  assign pop = head_valid && (i_follow_up_sent || expired_r);
  assign o_timeout = give_back && head_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + COUNT_W'(i_take) - COUNT_W'(pop);
    end
  end

  assign o_full = (owed_r == COUNT_W'(FOLLOW_UP_CREDITS));

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_no_take_when_full :
  assert property (@(posedge i_clk) disable iff (in_reset) !(i_take && o_full))
  else $error("fz_xchg_credit: credit taken while eight are owed");

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (in_reset) take_r |-> fifo_ready)
  else $error("fz_xchg_credit: deadline queue overrun");

  a_owed_matches :
  assert property (@(posedge i_clk) disable iff (in_reset)
    owed_r == COUNT_W'(fifo_count) + COUNT_W'(take_r))
  else $error("fz_xchg_credit: owed count out of step");
`endif

endmodule
