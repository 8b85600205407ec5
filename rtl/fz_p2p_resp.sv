module fz_p2p_resp
  import fz_pkg::*;
  import fz_p2p_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // the peer bits of each port alone are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t      i_cfg,
    input  fz_msg_t      i_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_msg_valid,
    output logic         o_msg_ready,
    input  logic         i_result_valid,
    // every result here is for a response
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_p2p_tag_t  i_result_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_result_hit,
    input  fz_corr_t     i_result_count,
    input  logic         i_reserve,
    output logic         o_room,
    output logic         o_resp_valid,
    input  logic         i_resp_ready,
    output fz_gen_desc_t o_resp,
    output logic         o_follow_up_valid,
    input  logic         i_follow_up_ready,
    output fz_gen_desc_t o_follow_up
);

  localparam int RESERVE_W = $clog2(FOLLOW_UP_DEPTH + 1);
  localparam int RESP_COUNT_W = $clog2(RESP_DEPTH + 1);
  localparam int PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  // a one-port build masks the one-bit index of a one-entry array to zero, to keep its reads in range
  localparam logic [PORT_INDEX_W-1:0] PORT_INDEX_MASK = (NUM_PORTS > 1) ? '1 : '0;

  logic answer;
  logic two_step;
  logic [PORT_INDEX_W-1:0] msg_port;
  logic [PORT_INDEX_W-1:0] result_port;
  logic write;
  fz_gen_desc_t resp;
  logic resp_queue_ready;
  logic [RESP_COUNT_W-1:0] resp_count;

  fz_p2p_record_t [NUM_PORTS-1:0][RECORDS-1:0] record_r;
  fz_p2p_record_t [NUM_PORTS-1:0][RECORDS-1:0] record_nxt;
  logic [NUM_PORTS-1:0][RECORD_W-1:0] victim_r;
  logic [NUM_PORTS-1:0][RECORD_W-1:0] victim_nxt;
  logic [RECORD_W-1:0] write_index;
  logic [RECORDS-1:0] write_match;
  logic [RECORDS-1:0] write_free;

  logic [RECORDS-1:0] result_match;
  logic result_found;
  logic [RECORD_W-1:0] result_index;
  /* verilator lint_off UNUSEDSIGNAL */
  fz_p2p_record_t result_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic release_result;

  logic stage1_valid_r;
  fz_gen_desc_t stage1_desc_r;
  fz_corr_t stage1_correction_r;
  fz_corr_t stage1_count_r;
  logic [32:0] sum_lo;
  logic stage2_valid_r;
  fz_gen_desc_t stage2_desc_r;
  logic [31:0] stage2_correction_hi_r;
  logic [31:0] stage2_count_hi_r;
  logic stage2_carry_r;
  logic stage3_valid_r;
  fz_gen_desc_t stage3_desc_r;

  logic follow_up_queue_ready;
  logic [RESERVE_W-1:0] follow_up_count;
  logic release_pop;
  logic [RESERVE_W-1:0] reserved_r;

  // pdelay_resp descriptors
  // ports of the record table, both below NUM_PORTS as the receive unit and the store give them
  assign msg_port = PORT_INDEX_W'(i_msg.port);
  assign result_port = PORT_INDEX_W'(i_result_tag.port);

  assign answer = (i_msg.msg_type == MSG_PDELAY_REQ) && i_cfg.port[i_msg.port].peer_enable
      && i_msg.rx_valid;
  assign two_step = i_cfg.port[i_msg.port].peer_two_step;
  assign write = i_msg_valid && answer && two_step;

  always_comb begin
    resp = '0;
    resp.kind = GEN_PDELAY_RESP;
    resp.port = i_msg.port;
    resp.tb = i_msg.tb;
    resp.sequence_id = i_msg.sequence_id;
    resp.two_step = two_step;
    resp.log_interval = LOG_INTERVAL_PEER;
    resp.requesting = i_msg.source;
    if (!two_step) begin
      resp.correction = i_msg.correction;
      resp.count = i_msg.rx.count;
    end
  end

  assign o_msg_ready = resp_queue_ready;

  fz_fifo #(
      .WIDTH($bits(fz_gen_desc_t)),
      .DEPTH(RESP_DEPTH)
  ) u_resp_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_msg_valid && answer),
      .o_ready(resp_queue_ready),
      .i_data (resp),
      .o_valid(o_resp_valid),
      .i_ready(i_resp_ready),
      .o_data (o_resp),
      .o_count(resp_count)
  );

  // record placement: same request, then a free entry, then the older one
  always_comb begin
    for (int index = 0; index < RECORDS; index++) begin
      write_match[index] = record_r[msg_port&PORT_INDEX_MASK][index].valid
          && (record_r[msg_port&PORT_INDEX_MASK][index].tb == i_msg.tb)
          && (record_r[msg_port&PORT_INDEX_MASK][index].sequence_id == i_msg.sequence_id);
      write_free[index] = !record_r[msg_port&PORT_INDEX_MASK][index].valid;
    end
    write_index = victim_r[msg_port&PORT_INDEX_MASK];
    for (int index = RECORDS - 1; index >= 0; index--) begin
      if (write_free[index]) begin
        write_index = RECORD_W'(index);
      end
    end
    for (int index = RECORDS - 1; index >= 0; index--) begin
      if (write_match[index]) begin
        write_index = RECORD_W'(index);
      end
    end
  end

  // record lookup on a result
  always_comb begin
    for (int index = 0; index < RECORDS; index++) begin
      result_match[index] = record_r[result_port&PORT_INDEX_MASK][index].valid
          && (record_r[result_port&PORT_INDEX_MASK][index].tb == i_result_tag.tb)
          && (record_r[result_port&PORT_INDEX_MASK][index].sequence_id == i_result_tag.sequence_id);
    end
    result_found = |result_match;
    result_index = '0;
    for (int index = RECORDS - 1; index >= 0; index--) begin
      if (result_match[index]) begin
        result_index = RECORD_W'(index);
      end
    end
    result_record = record_r[result_port&PORT_INDEX_MASK][result_index];
  end

  assign release_result = i_result_valid && !(result_found && i_result_hit);

  // record table
  always_comb begin
    record_nxt = record_r;
    victim_nxt = victim_r;

    if (i_result_valid && result_found) begin
      record_nxt[result_port][result_index].valid = 1'b0;
    end

    if (write) begin
      record_nxt[msg_port][write_index] = '{
          valid: 1'b1,
          tb: i_msg.tb,
          sequence_id: i_msg.sequence_id,
          requesting: i_msg.source,
          correction: i_msg.correction,
          rx_count: i_msg.rx.count
      };
      victim_nxt[msg_port] = (write_index == RECORD_W'(RECORDS - 1)) ? '0 : write_index + 1'b1;
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_cfg.port[port].peer_enable) begin
        record_nxt[port] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_r <= '0;
      victim_r <= '0;
    end else begin
      record_r <= record_nxt;
      victim_r <= victim_nxt;
    end
  end

  // record found, operands registered so the match does not feed an adder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= i_result_valid && result_found && i_result_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_result_valid) begin
      stage1_desc_r <= '0;
      stage1_desc_r.kind <= GEN_PDELAY_RESP_FU;
      stage1_desc_r.port <= i_result_tag.port;
      stage1_desc_r.tb <= result_record.tb;
      stage1_desc_r.sequence_id <= result_record.sequence_id;
      stage1_desc_r.log_interval <= LOG_INTERVAL_PEER;
      stage1_desc_r.count <= result_record.rx_count;
      stage1_desc_r.requesting <= result_record.requesting;
      stage1_correction_r <= result_record.correction;
      stage1_count_r <= i_result_count;
    end
  end

  // follow-up correction, low half
  assign sum_lo = {1'b0, stage1_correction_r[31:0]} + {1'b0, stage1_count_r[31:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_valid_r <= 1'b0;
    end else begin
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage1_valid_r) begin
      stage2_desc_r <= stage1_desc_r;
      stage2_desc_r.correction[31:0] <= sum_lo[31:0];
      stage2_correction_hi_r <= stage1_correction_r[63:32];
      stage2_count_hi_r <= stage1_count_r[63:32];
      stage2_carry_r <= sum_lo[32];
    end
  end

  // follow-up correction, high half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage3_valid_r <= 1'b0;
    end else begin
      stage3_valid_r <= stage2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage2_valid_r) begin
      stage3_desc_r <= stage2_desc_r;
      stage3_desc_r.correction[63:32] <= stage2_correction_hi_r + stage2_count_hi_r
          + {31'd0, stage2_carry_r};
    end
  end

  fz_fifo #(
      .WIDTH($bits(fz_gen_desc_t)),
      .DEPTH(FOLLOW_UP_DEPTH)
  ) u_follow_up_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage3_valid_r),
      .o_ready(follow_up_queue_ready),
      .i_data (stage3_desc_r),
      .o_valid(o_follow_up_valid),
      .i_ready(i_follow_up_ready),
      .o_data (o_follow_up),
      .o_count(follow_up_count)
  );

  // follow-up reservations, held from lookup to descriptor taken
  assign release_pop = o_follow_up_valid && i_follow_up_ready;
  assign o_room = i_rst_n && (reserved_r < RESERVE_W'(FOLLOW_UP_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + RESERVE_W'(i_reserve) - RESERVE_W'(release_result)
          - RESERVE_W'(release_pop);
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
    reserved_r <= RESERVE_W'(FOLLOW_UP_DEPTH))
  else $error("fz_p2p_resp: follow-up reservations past the queue depth");

  a_reserve_covers_queue :
  assert property (@(posedge i_clk) disable iff (in_reset) follow_up_count <= reserved_r)
  else $error("fz_p2p_resp: queued follow-up without a reservation");

  a_follow_up_room :
  assert property (@(posedge i_clk) disable iff (in_reset) stage3_valid_r |-> follow_up_queue_ready)
  else $error("fz_p2p_resp: follow-up queue full on push");

  a_reserve_first :
  assert property (@(posedge i_clk) disable iff (in_reset) !(i_reserve && !o_room))
  else $error("fz_p2p_resp: reservation without room");

  a_resp_count :
  assert property (@(posedge i_clk) disable iff (in_reset) resp_count <= RESP_COUNT_W'(RESP_DEPTH))
  else $error("fz_p2p_resp: response queue past its depth");

  a_msg_taken_with_room :
  assert property (@(posedge i_clk) disable iff (in_reset) i_msg_valid |-> o_msg_ready)
  else $error("fz_p2p_resp: request taken while the queue was full");
`endif

endmodule
