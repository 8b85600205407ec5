module fz_xchg_resp
  import fz_pkg::*;
  import fz_xchg_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // the role and delay request log interval alone are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_msg_valid,
    output logic         o_msg_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_msg_t      i_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         o_desc_valid,
    input  logic         i_desc_ready,
    output fz_gen_desc_t o_desc,
    output logic         o_no_ts
);

  localparam int QUEUE_DEPTH = 2;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  /* verilator lint_off UNUSEDSIGNAL */
  fz_ctx_cfg_t ctx_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic request;
  logic answer;
  logic queue_ready;
  fz_gen_desc_t desc;
  logic [COUNT_W-1:0] queue_count;

  assign ctx_cfg = i_cfg.ctx[i_msg.port][i_msg.tb];
  assign request = (ctx_cfg.role == ROLE_MASTER) && (i_msg.msg_type == MSG_DELAY_REQ);
  assign answer  = request && i_msg.rx_valid;

  always_comb begin
    desc = '0;
    desc.kind = GEN_DELAY_RESP;
    desc.port = i_msg.port;
    desc.tb = i_msg.tb;
    desc.sequence_id = i_msg.sequence_id;
    desc.log_interval = ctx_cfg.log_delay_req_interval;
    desc.correction = i_msg.correction;
    desc.timestamp = i_msg.rx.ts;
    desc.requesting = i_msg.source;
  end

  // a request that gets no answer is still taken
  assign o_msg_ready = i_rst_n && (queue_ready || !answer);

  // request without t4, dropped and counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_no_ts <= 1'b0;
    end else begin
      o_no_ts <= i_msg_valid && request && !i_msg.rx_valid;
    end
  end

  fz_fifo #(
      .WIDTH($bits(fz_gen_desc_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_msg_valid && answer),
      .o_ready(queue_ready),
      .i_data (desc),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(queue_count)
  );

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_desc_valid && !i_desc_ready) |=> (o_desc_valid && $stable(
      o_desc
  )))
  else $error("fz_xchg_resp: descriptor withdrawn");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) queue_count <= COUNT_W'(QUEUE_DEPTH))
  else $error("fz_xchg_resp: queue past its depth");
`endif

endmodule
