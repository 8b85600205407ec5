module fz_p2p
  import fz_pkg::*;
  import fz_p2p_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  fz_cfg_t                          i_cfg,
    // peer delay works on store entry counts and needs no live time
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_time_bus_t                     i_time_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             i_peer_msg_valid,
    output logic                             o_peer_msg_ready,
    input  fz_msg_t                          i_peer_msg,
    input  logic                             i_note_valid,
    output logic                             o_note_ready,
    input  fz_ts_note_t                      i_note,
    output logic                             o_lookup_valid,
    input  logic                             i_lookup_ready,
    output fz_ts_lookup_t                    o_lookup,
    input  logic                             i_result_valid,
    // only the hit and the entry count are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_ts_result_t                    i_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             o_pdelay_req_valid,
    input  logic                             i_pdelay_req_ready,
    output fz_gen_desc_t                     o_pdelay_req,
    output logic                             o_pdelay_resp_valid,
    input  logic                             i_pdelay_resp_ready,
    output fz_gen_desc_t                     o_pdelay_resp,
    output logic                             o_pdelay_resp_fu_valid,
    input  logic                             i_pdelay_resp_fu_ready,
    output fz_gen_desc_t                     o_pdelay_resp_fu,
    output logic             [NUM_PORTS-1:0] o_link_delay_valid,
    output fz_link_delay_t   [NUM_PORTS-1:0] o_link_delay,
    output logic             [NUM_PORTS-1:0] o_link_delay_saturated,
    output fz_result_count_t [NUM_PORTS-1:0] o_link_delay_count,
    output fz_peer_events_t  [NUM_PORTS-1:0] o_events
);

  localparam int TAG_COUNT_W = $clog2(LOOKUP_DEPTH + 1);

  logic note_request;
  logic note_response;
  logic tag_ready;
  logic tag_valid;
  fz_p2p_tag_t note_tag;
  fz_p2p_tag_t result_tag;
  logic [TAG_COUNT_W-1:0] tag_count;
  logic follow_up_room;
  logic lookup_fire;

  logic msg_fire;
  logic msg_request;
  logic msg_answer;
  logic resp_msg_ready;

  logic exchange_valid;
  fz_p2p_exchange_t exchange;

  fz_peer_events_t [NUM_PORTS-1:0] req_events;
  logic [NUM_PORTS-1:0] body_discard;

  // notifications become lookups
  assign note_request = i_note.key.tx && (i_note.key.event_type == EV_PDELAY_REQ);
  assign note_response = i_note.key.tx && (i_note.key.event_type == EV_PDELAY_RESP);

  assign o_lookup_valid = i_note_valid && (note_request || note_response) && tag_ready
      && (note_request || follow_up_room);
  assign o_lookup = '{port: i_note.port, key: i_note.key};
  assign lookup_fire = o_lookup_valid && i_lookup_ready;

  // other kinds are taken and dropped
  assign o_note_ready = i_rst_n && ((!note_request && !note_response) || lookup_fire);

  assign note_tag = '{
          response: note_response,
          port: i_note.port,
          tb: i_note.key.tb,
          sequence_id: i_note.key.sequence_id
      };

  // lookups in flight, results come back in order
  fz_fifo #(
      .WIDTH($bits(fz_p2p_tag_t)),
      .DEPTH(LOOKUP_DEPTH)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lookup_fire),
      .o_ready(tag_ready),
      .i_data (note_tag),
      .o_valid(tag_valid),
      .i_ready(i_result_valid),
      .o_data (result_tag),
      .o_count(tag_count)
  );

  // messages by type
  assign msg_request = i_peer_msg.msg_type == MSG_PDELAY_REQ;
  assign msg_fire = i_peer_msg_valid && o_peer_msg_ready;
  assign msg_answer = msg_fire && msg_request;
  assign o_peer_msg_ready = i_rst_n && resp_msg_ready;

  fz_p2p_req #(
      .NUM_PORTS(NUM_PORTS)
  ) u_req (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_msg           (i_peer_msg),
      .i_msg_valid     (msg_fire && !msg_request),
      .i_t1_valid      (i_result_valid && !result_tag.response),
      .i_t1_port       (result_tag.port),
      .i_t1_sequence_id(result_tag.sequence_id),
      .i_t1_hit        (i_result.hit),
      .i_t1_count      (i_result.entry.count),
      .o_desc_valid    (o_pdelay_req_valid),
      .i_desc_ready    (i_pdelay_req_ready),
      .o_desc          (o_pdelay_req),
      .o_exchange_valid(exchange_valid),
      .o_exchange      (exchange),
      .o_events        (req_events)
  );

  fz_p2p_resp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_resp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_msg            (i_peer_msg),
      .i_msg_valid      (msg_answer),
      .o_msg_ready      (resp_msg_ready),
      .i_result_valid   (i_result_valid && result_tag.response),
      .i_result_tag     (result_tag),
      .i_result_hit     (i_result.hit),
      .i_result_count   (i_result.entry.count),
      .i_reserve        (lookup_fire && note_response),
      .o_room           (follow_up_room),
      .o_resp_valid     (o_pdelay_resp_valid),
      .i_resp_ready     (i_pdelay_resp_ready),
      .o_resp           (o_pdelay_resp),
      .o_follow_up_valid(o_pdelay_resp_fu_valid),
      .i_follow_up_ready(i_pdelay_resp_fu_ready),
      .o_follow_up      (o_pdelay_resp_fu)
  );

  fz_p2p_delay #(
      .NUM_PORTS(NUM_PORTS)
  ) u_delay (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (i_cfg),
      .i_exchange_valid      (exchange_valid),
      .i_exchange            (exchange),
      .o_link_delay_valid    (o_link_delay_valid),
      .o_link_delay          (o_link_delay),
      .o_link_delay_saturated(o_link_delay_saturated),
      .o_link_delay_count    (o_link_delay_count),
      .o_body_discard        (body_discard)
  );

  // the requester never raises a body discard, the delay pipeline does
  always_comb begin
    o_events = req_events;
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_events[port].body_discard = body_discard[port];
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_lookup_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_lookup_valid && !i_lookup_ready) |=> (o_lookup_valid && $stable(
      o_lookup
  )))
  else $error("fz_p2p: lookup withdrawn");

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (in_reset) i_result_valid |-> tag_valid)
  else $error("fz_p2p: lookup result with no lookup in flight");

  a_tag_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) tag_count <= TAG_COUNT_W'(LOOKUP_DEPTH))
  else $error("fz_p2p: lookups in flight past the limit");

  a_note_held :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (i_note_valid && !o_note_ready) |=> i_note_valid)
  else $error("fz_p2p: notification withdrawn");

  a_msg_held :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (i_peer_msg_valid && !o_peer_msg_ready) |=> (i_peer_msg_valid && $stable(
      i_peer_msg
  )))
  else $error("fz_p2p: peer message withdrawn");

  a_resp_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_pdelay_resp_valid && !i_pdelay_resp_ready) |=> (o_pdelay_resp_valid && $stable(
      o_pdelay_resp
  )))
  else $error("fz_p2p: pdelay_resp descriptor withdrawn");

  a_follow_up_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_pdelay_resp_fu_valid && !i_pdelay_resp_fu_ready)
    |=> (o_pdelay_resp_fu_valid && $stable(
      o_pdelay_resp_fu
  )))
  else $error("fz_p2p: follow-up descriptor withdrawn");

  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_peer_msg_ready || o_note_ready || o_lookup_valid || o_pdelay_req_valid
      || o_pdelay_resp_valid || o_pdelay_resp_fu_valid))
  else $error("fz_p2p: handshake active in reset");
`endif

endmodule
