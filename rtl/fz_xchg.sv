module fz_xchg
  import fz_pkg::*;
  import fz_xchg_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  fz_cfg_t                        i_cfg,
    // timestamps arrive with their epochs, and schedules run on a cycle count
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_time_bus_t                   i_time_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_slave_msg_valid,
    output logic                           o_slave_msg_ready,
    input  fz_msg_t                        i_slave_msg,
    input  logic                           i_delay_req_msg_valid,
    output logic                           o_delay_req_msg_ready,
    input  fz_msg_t                        i_delay_req_msg,
    input  logic                           i_note_valid,
    output logic                           o_note_ready,
    input  fz_ts_note_t                    i_note,
    output logic                           o_lookup_valid,
    input  logic                           i_lookup_ready,
    output fz_ts_lookup_t                  o_lookup,
    input  logic                           i_result_valid,
    input  fz_ts_result_t                  i_result,
    output logic                           o_sync_valid,
    input  logic                           i_sync_ready,
    output fz_gen_desc_t                   o_sync,
    output logic                           o_follow_up_valid,
    input  logic                           i_follow_up_ready,
    output fz_gen_desc_t                   o_follow_up,
    output logic                           o_delay_req_valid,
    input  logic                           i_delay_req_ready,
    output fz_gen_desc_t                   o_delay_req,
    output logic                           o_delay_resp_valid,
    input  logic                           i_delay_resp_ready,
    output fz_gen_desc_t                   o_delay_resp,
    input  logic                           i_follow_up_sent,
    input  logic           [NUM_PORTS-1:0] i_link_delay_valid,
    input  fz_link_delay_t [NUM_PORTS-1:0] i_link_delay,
    output logic                           o_meas_valid,
    input  logic                           i_meas_ready,
    output fz_meas_t                       o_meas,
    output logic                           o_epoch_discard,
    output logic                           o_identity_discard,
    output logic                           o_ns_range_discard,
    output logic                           o_sync_no_ts,
    output logic                           o_delay_req_no_ts,
    output logic                           o_follow_up_timeout
);

  localparam int NUM_CTX = NUM_PORTS * NUM_DOMAINS;
  localparam int CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int DESC_W = $clog2(DESC_DEPTH + 1);
  localparam int MEAS_W = $clog2(MEAS_DEPTH + 1);

  logic [31:0] now;
  logic tick_valid;
  logic tick_ready;
  logic [CTX_W-1:0] tick_ctx;
  logic credit_full;
  logic credit_take;
  logic t3_valid;
  logic t3_ready;
  fz_xchg_t3_t t3;
  logic sync_push;
  fz_gen_desc_t sync_desc;
  logic [DESC_W-1:0] sync_count;
  logic sync_fifo_ready;
  logic delay_req_push;
  fz_gen_desc_t delay_req_desc;
  logic [DESC_W-1:0] delay_req_count;
  logic delay_req_fifo_ready;
  logic job_valid;
  fz_xchg_job_t job;
  logic result_valid;
  fz_meas_t result;
  logic meas_fifo_ready;
  logic [MEAS_W-1:0] meas_count;

  // delay responses keep no state
  fz_xchg_resp u_resp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_msg_valid (i_delay_req_msg_valid),
      .o_msg_ready (o_delay_req_msg_ready),
      .i_msg       (i_delay_req_msg),
      .o_desc_valid(o_delay_resp_valid),
      .i_desc_ready(i_delay_resp_ready),
      .o_desc      (o_delay_resp),
      .o_no_ts     (o_delay_req_no_ts)
  );

  // store notifications, lookups and follow-up descriptors
  fz_xchg_note u_note (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_note_valid     (i_note_valid),
      .o_note_ready     (o_note_ready),
      .i_note           (i_note),
      .o_lookup_valid   (o_lookup_valid),
      .i_lookup_ready   (i_lookup_ready),
      .o_lookup         (o_lookup),
      .i_result_valid   (i_result_valid),
      .i_result         (i_result),
      .o_follow_up_valid(o_follow_up_valid),
      .i_follow_up_ready(i_follow_up_ready),
      .o_follow_up      (o_follow_up),
      .o_t3_valid       (t3_valid),
      .i_t3_ready       (t3_ready),
      .o_t3             (t3)
  );

  fz_xchg_sched #(
      .NUM_CTX(NUM_CTX)
  ) u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_now       (now),
      .o_tick_valid(tick_valid),
      .i_tick_ready(tick_ready),
      .o_tick_ctx  (tick_ctx)
  );

  fz_xchg_credit u_credit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_now           (now),
      .i_take          (credit_take),
      .i_follow_up_sent(i_follow_up_sent),
      .o_full          (credit_full),
      .o_timeout       (o_follow_up_timeout)
  );

  // context pipeline
  fz_xchg_ctx #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ctx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_now             (now),
      .i_t3_valid        (t3_valid),
      .o_t3_ready        (t3_ready),
      .i_t3              (t3),
      .i_msg_valid       (i_slave_msg_valid),
      .o_msg_ready       (o_slave_msg_ready),
      .i_msg             (i_slave_msg),
      .i_tick_valid      (tick_valid),
      .o_tick_ready      (tick_ready),
      .i_tick_ctx        (tick_ctx),
      .i_credit_full     (credit_full),
      .o_credit_take     (credit_take),
      .i_link_delay_valid(i_link_delay_valid),
      .i_link_delay      (i_link_delay),
      .i_sync_count      (sync_count),
      .o_sync_push       (sync_push),
      .o_sync            (sync_desc),
      .i_delay_req_count (delay_req_count),
      .o_delay_req_push  (delay_req_push),
      .o_delay_req       (delay_req_desc),
      .o_job_valid       (job_valid),
      .o_job             (job),
      .i_meas_taken      (o_meas_valid && i_meas_ready),
      .o_epoch_discard   (o_epoch_discard),
      .o_identity_discard(o_identity_discard),
      .o_ns_range_discard(o_ns_range_discard),
      .o_sync_no_ts      (o_sync_no_ts)
  );

  fz_fifo #(
      .WIDTH($bits(fz_gen_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_sync_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sync_push),
      .o_ready(sync_fifo_ready),
      .i_data (sync_desc),
      .o_valid(o_sync_valid),
      .i_ready(i_sync_ready),
      .o_data (o_sync),
      .o_count(sync_count)
  );

  fz_fifo #(
      .WIDTH($bits(fz_gen_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_delay_req_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(delay_req_push),
      .o_ready(delay_req_fifo_ready),
      .i_data (delay_req_desc),
      .o_valid(o_delay_req_valid),
      .i_ready(i_delay_req_ready),
      .o_data (o_delay_req),
      .o_count(delay_req_count)
  );

  // exchange arithmetic and the queue to the servo
  fz_xchg_arith u_arith (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_valid),
      .i_job  (job),
      .o_valid(result_valid),
      .o_meas (result)
  );

  fz_fifo #(
      .WIDTH($bits(fz_meas_t)),
      .DEPTH(MEAS_DEPTH)
  ) u_meas_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(result_valid),
      .o_ready(meas_fifo_ready),
      .i_data (result),
      .o_valid(o_meas_valid),
      .i_ready(i_meas_ready),
      .o_data (o_meas),
      .o_count(meas_count)
  );

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_sync_queue_room :
  assert property (@(posedge i_clk) disable iff (in_reset) sync_push |-> sync_fifo_ready)
  else $error("fz_xchg: sync descriptor lost");

  a_delay_req_queue_room :
  assert property (@(posedge i_clk) disable iff (in_reset) delay_req_push |-> delay_req_fifo_ready)
  else $error("fz_xchg: delay request descriptor lost");

  a_meas_queue_room :
  assert property (@(posedge i_clk) disable iff (in_reset) result_valid |-> meas_fifo_ready)
  else $error("fz_xchg: measurement lost");

  a_meas_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_meas_valid && !i_meas_ready) |=> (o_meas_valid && $stable(
      o_meas
  )))
  else $error("fz_xchg: measurement withdrawn");

  a_meas_count :
  assert property (@(posedge i_clk) disable iff (in_reset) meas_count <= MEAS_W'(MEAS_DEPTH))
  else $error("fz_xchg: measurement queue past its depth");
`endif

endmodule
