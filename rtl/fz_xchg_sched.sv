module fz_xchg_sched
  import fz_xchg_pkg::*;
#(
    parameter  int NUM_CTX = 32,
    localparam int CTX_W   = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    output logic [     31:0] o_now,
    output logic             o_tick_valid,
    input  logic             i_tick_ready,
    output logic [CTX_W-1:0] o_tick_ctx
);

  localparam int SLOT_W = $clog2(SLOT_CYCLES);

  logic [31:0] now_r;
  logic [SLOT_W-1:0] slot_r;
  logic slot_done_r;
  logic [CTX_W-1:0] ctx_r;
  logic accept;

  assign accept = o_tick_valid && i_tick_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 32'd1;
    end
  end

  // a visit is offered once its slot has run, and the next slot starts when it is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      slot_done_r <= 1'b0;
      ctx_r <= '0;
    end else if (accept) begin
      slot_r <= '0;
      slot_done_r <= 1'b0;
      ctx_r <= (ctx_r == CTX_W'(NUM_CTX - 1)) ? '0 : ctx_r + 1'b1;
    end else if (!slot_done_r) begin
      slot_r <= slot_r + 1'b1;
      slot_done_r <= (slot_r == SLOT_W'(SLOT_CYCLES - 2));
    end
  end

  assign o_now = now_r;
  assign o_tick_valid = i_rst_n && slot_done_r;
  assign o_tick_ctx = ctx_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_visit_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_tick_valid && !i_tick_ready) |=> (o_tick_valid && $stable(
      o_tick_ctx
  )))
  else $error("fz_xchg_sched: visit withdrawn");

  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (in_reset)
    accept |=> !o_tick_valid [* (SLOT_CYCLES - 1)])
  else $error("fz_xchg_sched: visits closer than a slot");
`endif

endmodule
