module fz_xchg_note
  import fz_pkg::*;
  import fz_xchg_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    // the sync log interval alone is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          i_note_valid,
    output logic          o_note_ready,
    input  fz_ts_note_t   i_note,
    output logic          o_lookup_valid,
    input  logic          i_lookup_ready,
    output fz_ts_lookup_t o_lookup,
    input  logic          i_result_valid,
    input  fz_ts_result_t i_result,
    output logic          o_follow_up_valid,
    input  logic          i_follow_up_ready,
    output fz_gen_desc_t  o_follow_up,
    output logic          o_t3_valid,
    input  logic          i_t3_ready,
    output fz_xchg_t3_t   o_t3
);

  localparam int COUNT_W = $clog2(LOOKUPS_OUTSTANDING + 1);

  typedef struct packed {
    logic        follow_up;
    fz_port_t    port;
    fz_tb_t      tb;
    logic [15:0] sequence_id;
  } tag_t;

  typedef struct packed {
    tag_t          tag;
    fz_ts_result_t result;
  } done_t;

  logic wanted;
  logic room;
  logic issue;
  tag_t tag_in;
  logic tag_ready;
  logic tag_valid;
  tag_t tag_out;
  logic [COUNT_W-1:0] tag_count;
  logic done_ready;
  logic done_valid;
  done_t done_in;
  done_t done_out;
  logic done_pop;
  logic [COUNT_W-1:0] done_count;

  // only two-step sync and delay request egress stamps are for this unit
  assign wanted = i_note.key.tx
      && ((i_note.key.event_type == EV_SYNC) || (i_note.key.event_type == EV_DELAY_REQ));
  assign room = (tag_count + done_count) < COUNT_W'(LOOKUPS_OUTSTANDING);

  assign o_lookup_valid = i_rst_n && i_note_valid && wanted && room;
  assign o_lookup = '{port: i_note.port, key: i_note.key};
  assign issue = o_lookup_valid && i_lookup_ready;
  assign o_note_ready = i_rst_n && (wanted ? (room && i_lookup_ready) : 1'b1);

  assign tag_in = '{
          follow_up: (i_note.key.event_type == EV_SYNC),
          port: i_note.port,
          tb: i_note.key.tb,
          sequence_id: i_note.key.sequence_id
      };

  fz_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(LOOKUPS_OUTSTANDING)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(tag_ready),
      .i_data (tag_in),
      .o_valid(tag_valid),
      .i_ready(i_result_valid),
      .o_data (tag_out),
      .o_count(tag_count)
  );

  // results come back in lookup order and cannot wait
  assign done_in = '{tag: tag_out, result: i_result};

  fz_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(LOOKUPS_OUTSTANDING)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_result_valid),
      .o_ready(done_ready),
      .i_data (done_in),
      .o_valid(done_valid),
      .i_ready(done_pop),
      .o_data (done_out),
      .o_count(done_count)
  );

  // follow-up descriptors and delay request stamps
  assign o_follow_up_valid = done_valid && done_out.tag.follow_up && done_out.result.hit;
  assign o_t3_valid = done_valid && !done_out.tag.follow_up;
  assign done_pop = done_valid && (done_out.tag.follow_up
      ? (!done_out.result.hit || i_follow_up_ready) : i_t3_ready);

  always_comb begin
    o_follow_up = '0;
    o_follow_up.kind = GEN_FOLLOW_UP;
    o_follow_up.port = done_out.tag.port;
    o_follow_up.tb = done_out.tag.tb;
    o_follow_up.sequence_id = done_out.tag.sequence_id;
    o_follow_up.log_interval = i_cfg.ctx[done_out.tag.port][done_out.tag.tb].log_sync_interval;
    o_follow_up.timestamp = done_out.result.entry.ts;
  end

  assign o_t3 = '{
          port: done_out.tag.port,
          tb: done_out.tag.tb,
          sequence_id: done_out.tag.sequence_id,
          hit: done_out.result.hit,
          entry: done_out.result.entry
      };

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_tag_room :
  assert property (@(posedge i_clk) disable iff (in_reset) issue |-> tag_ready)
  else $error("fz_xchg_note: tag queue overrun");

  a_result_has_tag :
  assert property (@(posedge i_clk) disable iff (in_reset) i_result_valid |-> tag_valid)
  else $error("fz_xchg_note: result without a lookup");

  a_result_room :
  assert property (@(posedge i_clk) disable iff (in_reset) i_result_valid |-> done_ready)
  else $error("fz_xchg_note: result queue overrun");

  a_lookup_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_lookup_valid && !i_lookup_ready) |=> (o_lookup_valid && $stable(
      o_lookup
  )))
  else $error("fz_xchg_note: lookup withdrawn");
`endif

endmodule
