module fz_msg_rx
  import fz_pkg::*;
  import fz_cpu_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter bit USE_TC = 1'b1,
    parameter bit USE_P2P = 1'b1,
    parameter bit USE_IPV6 = 1'b1
) (
    input logic    i_clk,
    input logic    i_rst_n,
    // port bits, roles, rate limits and the domain table are read
    /* verilator lint_off UNUSEDSIGNAL */
    input fz_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // cpu stream in
    input  logic        i_cpu_in_tvalid,
    output logic        o_cpu_in_tready,
    input  logic [63:0] i_cpu_in_tdata,
    input  logic [ 7:0] i_cpu_in_tkeep,
    input  logic        i_cpu_in_tlast,
    input  logic [ 3:0] i_cpu_in_tuser,

    // timestamp lookup
    output logic          o_lookup_valid,
    input  logic          i_lookup_ready,
    output fz_ts_lookup_t o_lookup,
    input  logic          i_result_valid,
    input  fz_ts_result_t i_result,

    // messages to hardware
    output logic    o_slave_msg_valid,
    input  logic    i_slave_msg_ready,
    output fz_msg_t o_slave_msg,
    output logic    o_delay_req_msg_valid,
    input  logic    i_delay_req_msg_ready,
    output fz_msg_t o_delay_req_msg,
    output logic    o_peer_msg_valid,
    input  logic    i_peer_msg_ready,
    output fz_msg_t o_peer_msg,

    // software receive queue
    output logic        o_swq_valid,
    input  logic        i_swq_ready,
    output logic [31:0] o_swq_data,

    output logic [NUM_PORTS-1:0] o_rate_drop,
    output logic [NUM_PORTS-1:0] o_queue_drop,
    output logic [NUM_PORTS-1:0] o_malformed
);

  localparam int DECIDED_DEPTH = 8;
  localparam int DECIDED_LIMIT = 4;
  localparam int LOOKUP_DEPTH = 4;
  localparam int WRITE_DELAY = 3;
  localparam int MAX_BEATS = FRAME_MAX / 8;
  localparam int TOKEN_W = 8;
  localparam int PERIOD_W = 24;
  localparam int PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  // a one-port build masks the one-bit index of a one-entry array to zero, to keep its reads in range
  localparam logic [PORT_INDEX_W-1:0] PORT_INDEX_MASK = (NUM_PORTS > 1) ? '1 : '0;

  // input beats
  logic                  accept;
  logic                  start;
  logic                  keep_full;
  logic                  keep_last_ok;
  logic                  keep_ok;
  logic     [       3:0] keep_count;
  logic     [      63:0] data_masked;
  logic                  in_frame_r;
  logic     [BEAT_W-1:0] index_r;
  fz_port_t              port_r;
  logic                  bad_r;
  logic                  too_long;
  logic                  port_bad;
  logic                  ready_r;

  assign accept = i_cpu_in_tvalid && ready_r;
  assign o_cpu_in_tready = ready_r && i_rst_n;
  assign start = i_cpu_in_tuser[3];
  assign keep_full = (i_cpu_in_tkeep == 8'hFF);
  assign keep_last_ok = (i_cpu_in_tkeep != 8'h00) && ((i_cpu_in_tkeep & (i_cpu_in_tkeep + 8'd1)) == 8'h00);
  assign keep_ok = i_cpu_in_tlast ? keep_last_ok : keep_full;
  assign port_bad = (int'(i_cpu_in_tuser[2:0]) >= NUM_PORTS);
  assign too_long = !start && (index_r == BEAT_W'(MAX_BEATS - 1));

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < 8; i++) begin
      keep_count = keep_count + 4'(i_cpu_in_tkeep[i]);
    end
    for (int i = 0; i < 8; i++) begin
      data_masked[8*i+:8] = i_cpu_in_tkeep[i] ? i_cpu_in_tdata[8*i+:8] : 8'h00;
    end
  end

  // registered beat and end of frame
  logic                  beat_valid_r;
  logic     [BEAT_W-1:0] beat_index_r;
  logic     [      63:0] beat_data_r;
  logic                  beat_last_r;
  logic                  end_valid_r;
  fz_port_t              end_port_r;
  logic     [ LEN_W-1:0] end_length_r;
  logic                  end_bad_r;
  logic                  frame_beat;
  logic     [BEAT_W-1:0] frame_index;
  logic                  frame_end;
  logic                  cut;

  // a start of frame inside a frame cuts it, and a one-beat frame that cuts another goes uncounted
  assign cut = accept && start && in_frame_r;
  assign frame_beat = accept && (start || in_frame_r);
  assign frame_index = start ? '0 : index_r + 1'b1;
  assign frame_end = frame_beat && i_cpu_in_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      index_r <= '0;
      port_r <= '0;
      bad_r <= 1'b0;
      beat_valid_r <= 1'b0;
      end_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= frame_beat;
      end_valid_r  <= cut || frame_end;
      if (frame_beat) begin
        in_frame_r <= !i_cpu_in_tlast;
        index_r <= too_long ? index_r : frame_index;
        if (start) begin
          port_r <= i_cpu_in_tuser[2:0];
          bad_r  <= !keep_ok || port_bad;
        end else begin
          bad_r <= bad_r || !keep_ok || too_long;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    beat_index_r <= too_long ? index_r : frame_index;
    beat_data_r  <= data_masked;
    beat_last_r  <= i_cpu_in_tlast;
    if (cut) begin
      end_port_r <= port_r;
      end_length_r <= '0;
      end_bad_r <= 1'b1;
    end else begin
      end_port_r <= start ? i_cpu_in_tuser[2:0] : port_r;
      end_length_r <= {frame_index, 3'b000} + LEN_W'(keep_count);
      end_bad_r <= (start ? port_bad : (bad_r || too_long)) || !keep_ok;
    end
  end

  // checks
  logic         parsed_valid;
  fz_rx_frame_t parsed;

  fz_msg_rx_parse #(
      .USE_IPV6(USE_IPV6)
  ) u_parse (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_beat_valid(beat_valid_r),
      .i_beat_index(beat_index_r),
      .i_beat_data (beat_data_r),
      .i_end_valid (end_valid_r),
      .i_end_port  (end_port_r),
      .i_end_length(end_length_r),
      .i_end_bad   (end_bad_r),
      .o_valid     (parsed_valid),
      .o_frame     (parsed)
  );

  // the queue write trails the checks, so a frame is decided before the next one is written
  logic [WRITE_DELAY-1:0]             delay_valid_r;
  logic [WRITE_DELAY-1:0]             delay_last_r;
  logic [WRITE_DELAY-1:0][BEAT_W-1:0] delay_index_r;
  logic [WRITE_DELAY-1:0][      63:0] delay_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_valid_r <= '0;
    end else begin
      delay_valid_r <= {delay_valid_r[WRITE_DELAY-2:0], beat_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    delay_last_r  <= {delay_last_r[WRITE_DELAY-2:0], beat_last_r};
    delay_index_r <= {delay_index_r[WRITE_DELAY-2:0], beat_index_r};
    delay_data_r  <= {delay_data_r[WRITE_DELAY-2:0], beat_data_r};
  end

  // rate limit per port
  logic [NUM_PORTS-1:0][ TOKEN_W-1:0] tokens_r;
  logic [NUM_PORTS-1:0][PERIOD_W-1:0] period_count_r;
  logic [NUM_PORTS-1:0][ TOKEN_W-1:0] tokens_held;
  logic [NUM_PORTS-1:0]               tick;
  logic [NUM_PORTS-1:0]               consume;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      tokens_held[p] = (tokens_r[p] > i_cfg.port[p].rate_burst) ? i_cfg.port[p].rate_burst : tokens_r[p];
      tick[p] = (i_cfg.port[p].rate_period != '0)
          && ({1'b0, period_count_r[p]} + 1'b1 >= {1'b0, i_cfg.port[p].rate_period});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r <= '1;
      period_count_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        period_count_r[p] <= tick[p] ? '0 : period_count_r[p] + 1'b1;
        if (tick[p] || consume[p] || tokens_r[p] != tokens_held[p]) begin
          tokens_r[p] <= ((tick[p] && tokens_held[p] != i_cfg.port[p].rate_burst) ? tokens_held[p] + 1'b1
              : tokens_held[p]) - TOKEN_W'(consume[p]);
        end
      end
    end
  end

  // decision
  logic                           decided_ready;
  logic                           decided_push;
  logic           [          3:0] decided_count;
  fz_rx_decided_t                 decided;
  fz_port_t                       dport;
  fz_role_e                       role;
  fz_rx_dest_e                    dest;
  logic                           port_enable;
  logic                           timed;
  logic                           to_software;
  logic                           rate_ok;
  logic                           queue_ok;
  logic                           frame_fits;
  logic                           record_room;
  logic                           commit;
  logic                           rate_drop;
  logic                           queue_drop;
  logic                           malformed;
  logic           [NUM_PORTS-1:0] malformed_r;
  logic           [NUM_PORTS-1:0] rate_drop_r;
  logic           [NUM_PORTS-1:0] queue_drop_r;

  assign dport = parsed.port;
  assign port_enable = i_cfg.port[dport].enable;
  assign role = i_cfg.ctx[dport][parsed.tb].role;
  assign timed = parsed.ptp && port_enable && parsed.mapped;

  always_comb begin
    dest = DEST_SW;
    if (timed) begin
      unique case (parsed.msg_type)
        MSG_SYNC, MSG_FOLLOW_UP, MSG_DELAY_RESP: if (role == ROLE_SLAVE) dest = DEST_SLAVE;
        MSG_DELAY_REQ: if (role == ROLE_MASTER) dest = DEST_DELAY_REQ;
        MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FU:
        if (USE_P2P && i_cfg.port[dport].peer_enable) dest = DEST_PEER;
        default: ;
      endcase
    end
  end

  // a timed message with tlvs also goes to software as a copy, and losing the copy loses nothing else
  assign to_software = (dest == DEST_SW) || parsed.tlvs;
  assign rate_ok = (i_cfg.port[dport].rate_period == '0) || (tokens_held[PORT_INDEX_W'(dport)&PORT_INDEX_MASK] != '0);
  assign queue_ok = frame_fits && record_room;
  assign malformed = parsed_valid && parsed.malformed;
  assign rate_drop = parsed_valid && !parsed.malformed && to_software && !rate_ok;
  assign queue_drop = parsed_valid && !parsed.malformed && to_software && rate_ok && !queue_ok;
  assign commit = parsed_valid && !parsed.malformed && to_software && rate_ok && queue_ok;
  assign decided_push = parsed_valid && !parsed.malformed && ((dest != DEST_SW) || commit);

  always_comb begin
    consume = '0;
    if (int'(dport) < NUM_PORTS) begin
      consume[PORT_INDEX_W'(dport)] = commit && (i_cfg.port[dport].rate_period != '0);
    end
  end

  assign decided = '{
          dest: dest,
          copy: (dest != DEST_SW) && commit,
          lookup: timed && fz_is_event(parsed.msg_type),
          frame: parsed
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      malformed_r <= '0;
      rate_drop_r <= '0;
      queue_drop_r <= '0;
    end else begin
      ready_r <= (decided_count < 4'(DECIDED_LIMIT));
      malformed_r <= '0;
      rate_drop_r <= '0;
      queue_drop_r <= '0;
      if (int'(dport) < NUM_PORTS) begin
        malformed_r[PORT_INDEX_W'(dport)]  <= malformed;
        rate_drop_r[PORT_INDEX_W'(dport)]  <= rate_drop;
        queue_drop_r[PORT_INDEX_W'(dport)] <= queue_drop;
      end
    end
  end

  // no counter pulses while the registers are in reset
  assign o_malformed  = malformed_r & {NUM_PORTS{i_rst_n}};
  assign o_rate_drop  = rate_drop_r & {NUM_PORTS{i_rst_n}};
  assign o_queue_drop = queue_drop_r & {NUM_PORTS{i_rst_n}};

  // software queue
  fz_swq_meta_t meta;
  logic         meta_valid;

  fz_msg_rx_swq u_swq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat_valid (delay_valid_r[WRITE_DELAY-1]),
      .i_beat_index (delay_index_r[WRITE_DELAY-1]),
      .i_beat_data  (delay_data_r[WRITE_DELAY-1]),
      .o_frame_fits (frame_fits),
      .o_record_room(record_room),
      .i_commit     (commit),
      .i_meta_valid (meta_valid),
      .i_meta       (meta),
      .o_swq_valid  (o_swq_valid),
      .i_swq_ready  (i_swq_ready),
      .o_swq_data   (o_swq_data)
  );

  // decided frames, then lookups in frame order
  logic                 head_valid;
  logic                 head_pop;
  fz_rx_decided_t       head;
  logic                 waiting_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [2:0] waiting_count;
  logic           [2:0] result_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 waiting_valid;
  logic                 waiting_pop;
  fz_rx_decided_t       waiting;
  logic                 result_valid;
  fz_ts_result_t        result;

  fz_fifo #(
      .WIDTH($bits(fz_rx_decided_t)),
      .DEPTH(DECIDED_DEPTH)
  ) u_decided (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(decided_push),
      .o_ready(decided_ready),
      .i_data (decided),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(decided_count)
  );

  assign o_lookup_valid = head_valid && head.lookup && waiting_ready;
  assign o_lookup = '{
          port: head.frame.port,
          key: '{
              tx: 1'b0,
              event_type: fz_event_e'(head.frame.msg_type[1:0]),
              tb: head.frame.tb,
              sequence_id: head.frame.sequence_id,
              source: head.frame.source
          }
      };
  assign head_pop = head_valid && waiting_ready && (!head.lookup || i_lookup_ready);

  fz_fifo #(
      .WIDTH($bits(fz_rx_decided_t)),
      .DEPTH(LOOKUP_DEPTH)
  ) u_waiting (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(head_pop),
      .o_ready(waiting_ready),
      .i_data (head),
      .o_valid(waiting_valid),
      .i_ready(waiting_pop),
      .o_data (waiting),
      .o_count(waiting_count)
  );

  // results come back in request order, and there are never more than the waiting frames
  logic result_ready;

  fz_fifo #(
      .WIDTH($bits(fz_ts_result_t)),
      .DEPTH(LOOKUP_DEPTH)
  ) u_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_result_valid),
      .o_ready(result_ready),
      .i_data (i_result),
      .o_valid(result_valid),
      .i_ready(waiting_pop && waiting.lookup),
      .o_data (result),
      .o_count(result_count)
  );

  // correctionField restore, low half then high half
  logic                send_valid_r;
  fz_rx_dest_e         send_dest_r;
  logic                send_copy_r;
  // a frame that gets this far is never malformed
  /* verilator lint_off UNUSEDSIGNAL */
  fz_rx_frame_t        send_frame_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                send_hit_r;
  fz_ts_entry_t        send_entry_r;
  logic         [31:0] send_low_r;
  logic                send_carry_r;
  logic         [31:0] send_high_b_r;
  logic                send_go;
  logic                slave_free;
  logic                delay_req_free;
  logic                peer_free;
  logic                slave_msg_valid_r;
  logic                delay_req_msg_valid_r;
  logic                peer_msg_valid_r;
  logic                restore;
  logic         [32:0] restore_low;
  logic         [31:0] restore_high;
  fz_msg_t             message;
  logic                entry_hit;

  assign entry_hit = waiting.lookup && result.hit;
  assign restore = USE_TC && entry_hit && result.entry.tc_edit && (waiting.dest != DEST_SW);
  assign restore_low = 33'(waiting.frame.correction[31:0])
      + (restore ? 33'(result.entry.count[31:0]) : 33'd0);

  assign slave_free = !slave_msg_valid_r || i_slave_msg_ready;
  assign delay_req_free = !delay_req_msg_valid_r || i_delay_req_msg_ready;
  assign peer_free = !peer_msg_valid_r || i_peer_msg_ready;

  // no message is offered while the consumers are in reset
  assign o_slave_msg_valid = i_rst_n && slave_msg_valid_r;
  assign o_delay_req_msg_valid = i_rst_n && delay_req_msg_valid_r;
  assign o_peer_msg_valid = i_rst_n && peer_msg_valid_r;

  always_comb begin
    unique case (send_dest_r)
      DEST_SLAVE: send_go = slave_free;
      DEST_DELAY_REQ: send_go = delay_req_free;
      DEST_PEER: send_go = peer_free;
      default: send_go = 1'b1;
    endcase
  end

  assign waiting_pop = waiting_valid && (!waiting.lookup || result_valid) && (!send_valid_r || send_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_valid_r <= 1'b0;
    end else if (!send_valid_r || send_go) begin
      send_valid_r <= waiting_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (waiting_pop) begin
      send_dest_r <= waiting.dest;
      send_copy_r <= waiting.copy;
      send_frame_r <= waiting.frame;
      send_hit_r <= entry_hit;
      send_entry_r <= entry_hit ? result.entry : '0;
      send_low_r <= restore_low[31:0];
      send_carry_r <= restore_low[32];
      send_high_b_r <= restore ? result.entry.count[63:32] : 32'd0;
    end
  end

  assign restore_high = send_frame_r.correction[63:32] + send_high_b_r + 32'(send_carry_r);

  always_comb begin
    message = '0;
    message.port = send_frame_r.port;
    message.tb = send_frame_r.tb;
    message.msg_type = send_frame_r.msg_type;
    message.sequence_id = send_frame_r.sequence_id;
    message.source = send_frame_r.source;
    message.flags = send_frame_r.flags;
    message.correction = {restore_high, send_low_r};
    message.log_interval = send_frame_r.log_interval;
    message.body_sec = send_frame_r.body_sec;
    message.body_ns = send_frame_r.body_ns;
    message.requesting = send_frame_r.requesting;
    message.rx_valid = send_hit_r;
    message.rx = send_entry_r;
  end

  // record metadata for software
  always_comb begin
    meta = '0;
    meta.words[0][LEN_W-1:0] = send_frame_r.length;
    meta.words[0][18:16] = send_frame_r.port;
    meta.words[0][19] = send_copy_r;
    meta.words[0][20] = send_frame_r.ptp;
    meta.words[0][21] = send_frame_r.mapped;
    meta.words[0][23:22] = send_frame_r.tb;
    meta.words[0][24] = send_hit_r;
    meta.words[0][25] = send_entry_r.tc_edit;
    meta.words[0][27:26] = send_entry_r.epoch[1:0];
    meta.words[0][31:28] = send_frame_r.msg_type;
    meta.words[1] = {send_entry_r.ts.frac, send_entry_r.ts.sec[47:32]};
    meta.words[2] = send_entry_r.ts.sec[31:0];
    meta.words[3] = {2'b00, send_entry_r.ts.ns};
    meta.words[4] = send_entry_r.count[63:32];
    meta.words[5] = send_entry_r.count[31:0];
    meta.words[6] = send_entry_r.epoch[63:32];
    meta.words[7] = send_entry_r.epoch[31:0];
  end

  // a copy's record is written as its message leaves, so records stay in frame order
  assign meta_valid = send_valid_r && send_go && ((send_dest_r == DEST_SW) || send_copy_r);

  // output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slave_msg_valid_r <= 1'b0;
      delay_req_msg_valid_r <= 1'b0;
      peer_msg_valid_r <= 1'b0;
    end else begin
      if (i_slave_msg_ready) slave_msg_valid_r <= 1'b0;
      if (i_delay_req_msg_ready) delay_req_msg_valid_r <= 1'b0;
      if (i_peer_msg_ready) peer_msg_valid_r <= 1'b0;
      if (send_valid_r && send_go) begin
        unique case (send_dest_r)
          DEST_SLAVE: slave_msg_valid_r <= 1'b1;
          DEST_DELAY_REQ: delay_req_msg_valid_r <= 1'b1;
          DEST_PEER: peer_msg_valid_r <= 1'b1;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_valid_r && send_go) begin
      unique case (send_dest_r)
        DEST_SLAVE: o_slave_msg <= message;
        DEST_DELAY_REQ: o_delay_req_msg <= message;
        DEST_PEER: o_peer_msg <= message;
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_decided_room :
  assert property (@(posedge i_clk) disable iff (in_reset) decided_push |-> decided_ready)
  else $error("fz_msg_rx: decided queue overrun");

  a_result_room :
  assert property (@(posedge i_clk) disable iff (in_reset) i_result_valid |-> result_ready)
  else $error("fz_msg_rx: lookup result with no frame waiting for it");

  a_decision_on_last :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (parsed_valid && !parsed.malformed) |-> (delay_valid_r[WRITE_DELAY-1] && delay_last_r[WRITE_DELAY-1]))
  else $error("fz_msg_rx: decision out of step with the queue write");

  a_lookup_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_lookup_valid && !i_lookup_ready) |=> (o_lookup_valid && $stable(
      o_lookup
  )))
  else $error("fz_msg_rx: lookup changed before it was taken");

  a_slave_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_slave_msg_valid && !i_slave_msg_ready) |=> (o_slave_msg_valid && $stable(
      o_slave_msg
  )))
  else $error("fz_msg_rx: slave message changed before it was taken");

  a_delay_req_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_delay_req_msg_valid && !i_delay_req_msg_ready) |=> (o_delay_req_msg_valid && $stable(
      o_delay_req_msg
  )))
  else $error("fz_msg_rx: delay request changed before it was taken");

  a_peer_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_peer_msg_valid && !i_peer_msg_ready) |=> (o_peer_msg_valid && $stable(
      o_peer_msg
  )))
  else $error("fz_msg_rx: peer message changed before it was taken");

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_cpu_in_tready)
  else $error("fz_msg_rx: stream ready in reset");

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(
      {malformed, rate_drop, queue_drop, commit}
  ))
  else $error("fz_msg_rx: frame with two outcomes");

  a_drop_not_pushed :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (rate_drop || queue_drop) && decided_push |-> (dest != DEST_SW))
  else $error("fz_msg_rx: software frame both dropped and queued");

  a_meta_epoch :
  assert property (@(posedge i_clk) disable iff (in_reset)
    meta_valid |-> (meta.words[0][27:26] == meta.words[7][1:0]) && (send_hit_r || meta.words[7:6] == '0))
  else $error("fz_msg_rx: record epoch words disagree with the entry");

  a_copy_has_tlvs :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (send_valid_r && send_copy_r) |-> ((send_dest_r != DEST_SW) && send_frame_r.tlvs))
  else $error("fz_msg_rx: software copy of a message without tlvs");

  // frames through each bucket against rate and burst, over every window since the burst was lowered
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bucket_check
    logic [PERIOD_W-1:0] check_count_r;
    logic [ TOKEN_W-1:0] check_burst_r;
    logic [ TOKEN_W-1:0] check_excess_r;
    logic [ TOKEN_W-1:0] check_excess;
    logic [   TOKEN_W:0] check_next;
    logic                check_tick;
    logic                check_pass;

    assign check_tick = (i_cfg.port[port].rate_period != '0)
        && ({1'b0, check_count_r} + 1'b1 >= {1'b0, i_cfg.port[port].rate_period});
    assign check_pass = commit && (dport == fz_port_t'(port)) && (i_cfg.port[port].rate_period != '0);
    assign check_excess = (i_cfg.port[port].rate_burst < check_burst_r) ? '0 : check_excess_r;
    // the top bit marks a step below zero, since a step past the burst has already failed the assertion
    assign check_next = (TOKEN_W + 1)'(check_excess) + (TOKEN_W + 1)'(check_pass) - (TOKEN_W + 1)'(check_tick);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        check_count_r  <= '0;
        check_excess_r <= '0;
      end else begin
        check_count_r  <= check_tick ? '0 : check_count_r + 1'b1;
        check_excess_r <= check_next[TOKEN_W] ? '0 : check_next[TOKEN_W-1:0];
      end
      check_burst_r <= i_cfg.port[port].rate_burst;
    end

    a_bucket_bound :
    assert property (@(posedge i_clk) disable iff (in_reset)
      check_pass |-> (check_excess < i_cfg.port[port].rate_burst))
    else $error("fz_msg_rx: port %0d passed more frames than its rate and burst allow", port);
  end
`endif

endmodule
