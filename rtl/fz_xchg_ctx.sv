module fz_xchg_ctx
  import fz_pkg::*;
  import fz_xchg_pkg::*;
#(
    parameter  int NUM_PORTS = 8,
    localparam int NUM_CTX   = NUM_PORTS * NUM_DOMAINS,
    localparam int CTX_W     = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int DESC_W    = $clog2(DESC_DEPTH + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // roles, schedules, identities and the port's asymmetry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t                        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [         31:0] i_now,
    input  logic                           i_t3_valid,
    output logic                           o_t3_ready,
    input  fz_xchg_t3_t                    i_t3,
    input  logic                           i_msg_valid,
    output logic                           o_msg_ready,
    input  fz_msg_t                        i_msg,
    input  logic                           i_tick_valid,
    output logic                           o_tick_ready,
    input  logic           [    CTX_W-1:0] i_tick_ctx,
    input  logic                           i_credit_full,
    output logic                           o_credit_take,
    input  logic           [NUM_PORTS-1:0] i_link_delay_valid,
    input  fz_link_delay_t [NUM_PORTS-1:0] i_link_delay,
    input  logic           [   DESC_W-1:0] i_sync_count,
    output logic                           o_sync_push,
    output fz_gen_desc_t                   o_sync,
    input  logic           [   DESC_W-1:0] i_delay_req_count,
    output logic                           o_delay_req_push,
    output fz_gen_desc_t                   o_delay_req,
    output logic                           o_job_valid,
    output fz_xchg_job_t                   o_job,
    input  logic                           i_meas_taken,
    output logic                           o_epoch_discard,
    output logic                           o_identity_discard,
    output logic                           o_ns_range_discard,
    output logic                           o_sync_no_ts
);

  localparam int ROW_W = $bits(fz_xchg_ctx_t);
  localparam int PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  // a one-port build masks the one-bit index of a one-entry array to zero, to keep its reads in range
  localparam logic [PORT_INDEX_W-1:0] PORT_INDEX_MASK = (NUM_PORTS > 1) ? '1 : '0;
  localparam int PENDING_W = $clog2(MEAS_DEPTH + 1);
  localparam logic [31:0] NS_LIMIT = 32'd1_000_000_000;

  typedef enum logic [1:0] {
    EV_NONE = 2'd0,
    EV_T3   = 2'd1,
    EV_MSG  = 2'd2,
    EV_TICK = 2'd3
  } event_e;

  function automatic logic [CTX_W-1:0] ctx_of(input fz_port_t port, input fz_tb_t tb);
    return CTX_W'({port, tb});
  endfunction

  function automatic fz_port_t port_of(input logic [CTX_W-1:0] ctx);
    return PORT_W'(ctx >> TB_W);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fz_tb_t tb_of(input logic [CTX_W-1:0] ctx);
    return ctx[TB_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // pipeline registers
  logic p1_valid_r;
  event_e p1_kind_r;
  logic [CTX_W-1:0] p1_ctx_r;
  logic p2_valid_r;
  event_e p2_kind_r;
  logic [CTX_W-1:0] p2_ctx_r;
  fz_msg_t p1_msg_r;
  fz_xchg_t3_t p1_t3_r;
  // the update reads the fields of its event kind only
  /* verilator lint_off UNUSEDSIGNAL */
  fz_msg_t p2_msg_r;
  fz_xchg_t3_t p2_t3_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // issue with the same-context interlock
  logic [CTX_W-1:0] t3_ctx;
  logic [CTX_W-1:0] msg_ctx;
  logic t3_busy;
  logic msg_busy;
  logic tick_busy;
  logic [PENDING_W-1:0] meas_pending_r;
  logic meas_room;
  logic desc_room;
  logic t3_go;
  logic msg_go;
  logic tick_go;
  logic issue;
  logic [CTX_W-1:0] issue_ctx;

  assign t3_ctx = ctx_of(i_t3.port, i_t3.tb);
  assign msg_ctx = ctx_of(i_msg.port, i_msg.tb);
  assign t3_busy = (p1_valid_r && p1_ctx_r == t3_ctx) || (p2_valid_r && p2_ctx_r == t3_ctx);
  assign msg_busy = (p1_valid_r && p1_ctx_r == msg_ctx) || (p2_valid_r && p2_ctx_r == msg_ctx);
  assign tick_busy = (p1_valid_r && p1_ctx_r == i_tick_ctx)
      || (p2_valid_r && p2_ctx_r == i_tick_ctx);

  // every event that may write a queue holds a place in it from issue on
  assign meas_room = meas_pending_r < PENDING_W'(MEAS_DEPTH);

  // visits are a slot apart, so the one in flight has pushed before the next is issued
  assign desc_room = (i_sync_count < DESC_W'(DESC_DEPTH))
      && (i_delay_req_count < DESC_W'(DESC_DEPTH));

  assign t3_go = i_rst_n && i_t3_valid && !t3_busy && meas_room;
  assign msg_go = i_rst_n && !t3_go && i_msg_valid && !msg_busy && meas_room;
  assign tick_go = i_rst_n && !t3_go && !msg_go && i_tick_valid && !tick_busy && desc_room;
  assign issue = t3_go || msg_go || tick_go;
  assign issue_ctx = t3_go ? t3_ctx : (msg_go ? msg_ctx : i_tick_ctx);

  assign o_t3_ready = t3_go;
  assign o_msg_ready = msg_go;
  assign o_tick_ready = tick_go;

  // context ram
  logic ram_we;
  fz_xchg_ctx_t ram_rdata;
  fz_xchg_ctx_t row_nxt;
  logic [NUM_CTX-1:0] row_valid_r;

  fz_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(NUM_CTX)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(p2_ctx_r),
      .i_wdata(row_nxt),
      .i_re   (issue),
      .i_raddr(issue_ctx),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p1_kind_r  <= EV_NONE;
      p2_valid_r <= 1'b0;
      p2_kind_r  <= EV_NONE;
    end else begin
      p1_valid_r <= issue;
      p1_kind_r  <= t3_go ? EV_T3 : (msg_go ? EV_MSG : (tick_go ? EV_TICK : EV_NONE));
      p2_valid_r <= p1_valid_r;
      p2_kind_r  <= p1_kind_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_ctx_r <= issue_ctx;
    p1_msg_r <= i_msg;
    p1_t3_r  <= i_t3;
    p2_ctx_r <= p1_ctx_r;
    p2_msg_r <= p1_msg_r;
    p2_t3_r  <= p1_t3_r;
  end

  // stage 1: current row and the comparisons
  fz_port_t p1_port;
  /* verilator lint_off UNUSEDSIGNAL */
  fz_ctx_cfg_t p1_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic p1_init;
  fz_xchg_ctx_t p1_row;
  fz_port_id_t p1_own;

  assign p1_port = port_of(p1_ctx_r);
  assign p1_cfg  = i_cfg.ctx[p1_port][tb_of(p1_ctx_r)];
  assign p1_init = !row_valid_r[p1_ctx_r] || (ram_rdata.role != p1_cfg.role);
  assign p1_own  = '{clock_id: i_cfg.global_cfg.clock_id, port_num: 16'(p1_port) + 16'd1};

  // a cleared row gets its first due times in the update stage
  always_comb begin
    p1_row = ram_rdata;
    if (p1_init) begin
      p1_row = '0;
      p1_row.role = p1_cfg.role;
    end
  end

  fz_xchg_ctx_t p2_row_r;
  logic p2_init_r;
  logic [31:0] p2_first_sync_r;
  logic [31:0] p2_first_delay_req_r;
  logic p2_source_ok_r;
  logic p2_ns_ok_r;
  logic p2_ahead_last_r;
  logic p2_equal_last_r;
  logic p2_early_equal_r;
  logic p2_early_ahead_r;
  logic p2_out_equal_msg_r;
  logic p2_out_equal_t3_r;
  logic p2_requesting_ok_r;
  logic p2_sync_epoch_equal_r;
  logic p2_t3_epoch_equal_r;
  logic p2_row_epoch_equal_r;
  logic p2_sync_reached_r;
  logic p2_delay_req_reached_r;
  logic [31:0] p2_sync_due_next_r;
  logic [31:0] p2_delay_req_due_next_r;
  // timers read the stored row, a cleared row acts on no timer
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] sync_since;
  logic [31:0] delay_req_since;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sync_since = i_now - ram_rdata.sync_due;
  assign delay_req_since = i_now - ram_rdata.delay_req_due;

  always_ff @(posedge i_clk) begin
    p2_row_r <= p1_row;
    p2_init_r <= p1_init;
    p2_first_sync_r <= (p1_cfg.role == ROLE_MASTER) ? p1_cfg.sync_phase : p1_cfg.sync_interval;
    p2_first_delay_req_r <= p1_cfg.sync_phase;
    p2_source_ok_r <= (p1_msg_r.source == p1_cfg.parent);
    p2_ns_ok_r <= (p1_msg_r.body_ns < NS_LIMIT);
    p2_ahead_last_r <= fz_seq_ahead(p1_msg_r.sequence_id, p1_row.last_seq);
    p2_equal_last_r <= (p1_msg_r.sequence_id == p1_row.last_seq);
    p2_early_equal_r <= (p1_row.early_seq == p1_msg_r.sequence_id);
    p2_early_ahead_r <= fz_seq_ahead(p1_row.early_seq, p1_msg_r.sequence_id);
    p2_out_equal_msg_r <= (p1_row.out_seq == p1_msg_r.sequence_id);
    p2_out_equal_t3_r <= (p1_row.out_seq == p1_t3_r.sequence_id);
    p2_requesting_ok_r <= (p1_msg_r.requesting == p1_own);
    p2_sync_epoch_equal_r <= (p1_msg_r.rx.epoch == p1_row.t3_epoch);
    p2_t3_epoch_equal_r <= (p1_t3_r.entry.epoch == p1_row.t2_epoch);
    p2_row_epoch_equal_r <= (p1_row.t2_epoch == p1_row.t3_epoch);
    p2_sync_reached_r <= !p1_init && !sync_since[31];
    p2_delay_req_reached_r <= !p1_init && !delay_req_since[31];
    p2_sync_due_next_r <= ram_rdata.sync_due + p1_cfg.sync_interval;
    p2_delay_req_due_next_r <= ram_rdata.delay_req_due + p1_cfg.delay_req_interval;
  end

  // stage 2: update and write back
  fz_port_t p2_port;
  fz_tb_t p2_tb;
  /* verilator lint_off UNUSEDSIGNAL */
  fz_ctx_cfg_t p2_cfg;
  fz_port_cfg_t p2_port_cfg;
  fz_tb_cfg_t p2_tb_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic p2_slave;
  logic p2_master;
  logic p2_peer;
  logic p2_is_source;
  logic msg_two_step;
  logic range_applies;
  fz_body_ts_t msg_body;
  logic signed [32:0] asymmetry;

  assign p2_port = port_of(p2_ctx_r);
  assign p2_tb = tb_of(p2_ctx_r);
  assign p2_cfg = i_cfg.ctx[p2_port][p2_tb];
  assign p2_port_cfg = i_cfg.port[p2_port];
  assign p2_tb_cfg = i_cfg.tb[p2_tb];
  assign p2_slave = (p2_row_r.role == ROLE_SLAVE);
  assign p2_master = (p2_row_r.role == ROLE_MASTER);
  assign p2_peer = p2_port_cfg.peer_enable;
  assign p2_is_source = !p2_tb_cfg.source_pps && (p2_tb_cfg.source_port == p2_port);
  assign msg_two_step = p2_msg_r.flags[FLAG_TWO_STEP];
  assign msg_body = '{sec: p2_msg_r.body_sec, ns: p2_msg_r.body_ns[29:0]};
  assign asymmetry = 33'($signed(p2_port_cfg.asymmetry));
  assign range_applies = (p2_msg_r.msg_type == MSG_FOLLOW_UP)
      || (p2_msg_r.msg_type == MSG_DELAY_RESP)
      || ((p2_msg_r.msg_type == MSG_SYNC) && !msg_two_step);

  fz_xchg_ctx_t row_upd;
  logic sync_done;
  logic delay_req_done;
  logic pair;
  logic pair_epoch_bad;
  logic job_go;
  logic no_job;
  logic identity_discard;
  logic ns_discard;
  logic sync_no_ts;
  logic sync_push;
  logic delay_req_push;
  logic credit_take;

  always_comb begin
    row_upd = p2_row_r;
    if (p2_init_r) begin
      row_upd.sync_due = i_now + p2_first_sync_r;
      row_upd.delay_req_due = i_now + p2_first_delay_req_r;
    end
    sync_done = 1'b0;
    delay_req_done = 1'b0;
    identity_discard = 1'b0;
    ns_discard = 1'b0;
    sync_no_ts = 1'b0;
    sync_push = 1'b0;
    delay_req_push = 1'b0;
    credit_take = 1'b0;

    unique case (p2_kind_r)
      EV_MSG: begin
        if (p2_slave) begin
          if (!p2_source_ok_r) begin
            identity_discard = 1'b1;
          end else if (range_applies && !p2_ns_ok_r) begin
            ns_discard = 1'b1;
          end else begin
            unique case (p2_msg_r.msg_type)
              MSG_SYNC: begin
                sync_no_ts = !p2_msg_r.rx_valid;
                if (p2_msg_r.rx_valid && !(p2_row_r.last_valid && !p2_ahead_last_r)) begin
                  row_upd.last_valid = 1'b1;
                  row_upd.last_seq = p2_msg_r.sequence_id;
                  row_upd.pending_age = '0;
                  row_upd.t2 = p2_msg_r.rx.ts;
                  row_upd.t2_epoch = p2_msg_r.rx.epoch;
                  row_upd.sync_corr = p2_msg_r.correction;
                  if (!msg_two_step) begin
                    row_upd.sync_half = HALF_COMPLETE;
                    row_upd.t1 = msg_body;
                    row_upd.follow_up_corr = '0;
                  end else if (p2_row_r.early_valid && p2_early_equal_r) begin
                    row_upd.sync_half = HALF_COMPLETE;
                    row_upd.t1 = p2_row_r.early_origin;
                    row_upd.follow_up_corr = p2_row_r.early_corr;
                  end else begin
                    row_upd.sync_half = HALF_WAITING;
                  end
                  // an early follow-up survives only while it is ahead of the new sync
                  if (!p2_early_ahead_r) begin
                    row_upd.early_valid = 1'b0;
                  end
                  sync_done = (row_upd.sync_half == HALF_COMPLETE);
                end
              end
              MSG_FOLLOW_UP: begin
                if ((p2_row_r.sync_half == HALF_WAITING) && p2_equal_last_r) begin
                  row_upd.sync_half = HALF_COMPLETE;
                  row_upd.t1 = msg_body;
                  row_upd.follow_up_corr = p2_msg_r.correction;
                  sync_done = 1'b1;
                end else if (!p2_row_r.last_valid || p2_ahead_last_r) begin
                  row_upd.early_valid = 1'b1;
                  row_upd.early_seq = p2_msg_r.sequence_id;
                  row_upd.early_origin = msg_body;
                  row_upd.early_corr = p2_msg_r.correction;
                end
              end
              MSG_DELAY_RESP: begin
                if (p2_peer || !p2_row_r.out_valid || !p2_out_equal_msg_r || p2_row_r.resp_valid
                    || !p2_requesting_ok_r) begin
                  identity_discard = 1'b1;
                end else begin
                  row_upd.resp_valid = 1'b1;
                  row_upd.t4 = msg_body;
                  row_upd.resp_corr = p2_msg_r.correction;
                  delay_req_done = p2_row_r.t3_valid;
                end
              end
              default: ;
            endcase
          end
        end
      end

      EV_T3: begin
        if (p2_slave && !p2_peer && p2_row_r.out_valid && p2_out_equal_t3_r && !p2_row_r.t3_valid) begin
          if (p2_t3_r.hit) begin
            row_upd.t3_valid = 1'b1;
            row_upd.t3 = p2_t3_r.entry.ts;
            row_upd.t3_epoch = p2_t3_r.entry.epoch;
            delay_req_done = p2_row_r.resp_valid;
          end else begin
            row_upd.out_valid  = 1'b0;
            row_upd.resp_valid = 1'b0;
          end
        end
      end

      EV_TICK: begin
        if (p2_master && p2_sync_reached_r && !(p2_cfg.two_step && i_credit_full)) begin
          sync_push = 1'b1;
          credit_take = p2_cfg.two_step;
          row_upd.sync_seq = p2_row_r.sync_seq + 16'd1;
          row_upd.sync_due = p2_sync_due_next_r;
        end
        if (p2_slave && p2_sync_reached_r) begin
          row_upd.sync_due = p2_sync_due_next_r;
          if ((p2_cfg.pending_limit != '0) && (p2_row_r.pending_age + 4'd1 >= p2_cfg.pending_limit)) begin
            row_upd.pending_age = '0;
            row_upd.sync_half   = HALF_EMPTY;
            row_upd.early_valid = 1'b0;
            row_upd.last_valid  = 1'b0;
          end else if (p2_row_r.pending_age != '1) begin
            row_upd.pending_age = p2_row_r.pending_age + 4'd1;
          end
        end
        if (p2_slave && !p2_peer && p2_delay_req_reached_r) begin
          delay_req_push = 1'b1;
          row_upd.delay_req_seq = p2_row_r.delay_req_seq + 16'd1;
          row_upd.delay_req_due = p2_delay_req_due_next_r;
          row_upd.out_valid = 1'b1;
          row_upd.out_seq = p2_row_r.delay_req_seq;
          row_upd.t3_valid = 1'b0;
          row_upd.resp_valid = 1'b0;
        end
      end

      default: ;
    endcase
  end

  // pairing: the second half to complete forms the exchange
  logic delay_half_complete;
  logic sync_last_epoch_equal;
  logic delay_last_epoch_equal;

  assign delay_half_complete = p2_row_r.out_valid && p2_row_r.t3_valid && p2_row_r.resp_valid;

  // epochs are compared a stage early, t2 new with a Sync and t3 new with a store result
  assign sync_last_epoch_equal = ((p2_kind_r == EV_MSG) && (p2_msg_r.msg_type == MSG_SYNC)) ?
      p2_sync_epoch_equal_r : p2_row_epoch_equal_r;
  assign delay_last_epoch_equal = (p2_kind_r == EV_T3) ? p2_t3_epoch_equal_r : p2_row_epoch_equal_r;

  always_comb begin
    row_nxt = row_upd;
    pair = 1'b0;
    pair_epoch_bad = 1'b0;
    if (p2_valid_r && p2_slave && !p2_peer) begin
      if (sync_done && delay_half_complete) begin
        pair = 1'b1;
        pair_epoch_bad = !sync_last_epoch_equal;
        if (pair_epoch_bad) begin
          row_nxt.out_valid  = 1'b0;
          row_nxt.t3_valid   = 1'b0;
          row_nxt.resp_valid = 1'b0;
        end
      end else if (delay_req_done && (p2_row_r.sync_half == HALF_COMPLETE)) begin
        pair = 1'b1;
        pair_epoch_bad = !delay_last_epoch_equal;
        if (pair_epoch_bad) begin
          row_nxt.sync_half = HALF_EMPTY;
        end
      end
      if (pair && !pair_epoch_bad) begin
        row_nxt.sync_half  = HALF_EMPTY;
        row_nxt.out_valid  = 1'b0;
        row_nxt.t3_valid   = 1'b0;
        row_nxt.resp_valid = 1'b0;
      end
    end else if (p2_valid_r && p2_slave && p2_peer && sync_done
        && i_link_delay_valid[PORT_INDEX_W'(p2_port)&PORT_INDEX_MASK]) begin
      pair = 1'b1;
      row_nxt.sync_half = HALF_EMPTY;
    end
  end

  assign ram_we = i_rst_n && p2_valid_r;
  assign job_go = pair && !pair_epoch_bad && p2_is_source;
  assign no_job = p2_valid_r && ((p2_kind_r == EV_MSG) || (p2_kind_r == EV_T3)) && !job_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
    end else if (p2_valid_r) begin
      row_valid_r[p2_ctx_r] <= 1'b1;
    end
  end

  // descriptors
  assign o_sync_push = p2_valid_r && sync_push;
  assign o_delay_req_push = p2_valid_r && delay_req_push;
  assign o_credit_take = p2_valid_r && credit_take;

  always_comb begin
    o_sync = '0;
    o_sync.kind = GEN_SYNC;
    o_sync.port = p2_port;
    o_sync.tb = p2_tb;
    o_sync.sequence_id = p2_row_r.sync_seq;
    o_sync.two_step = p2_cfg.two_step;
    o_sync.log_interval = p2_cfg.log_sync_interval;

    o_delay_req = '0;
    o_delay_req.kind = GEN_DELAY_REQ;
    o_delay_req.port = p2_port;
    o_delay_req.tb = p2_tb;
    o_delay_req.sequence_id = p2_row_r.delay_req_seq;
    o_delay_req.log_interval = LOG_INTERVAL_DELAY_REQ;
  end

  // stage 3: job and counters, registered ahead of the arithmetic
  always_ff @(posedge i_clk) begin
    o_job.tb <= p2_tb;
    o_job.kind <= p2_peer ? MEAS_P2P : MEAS_E2E;
    o_job.epoch <= row_upd.t2_epoch;
    o_job.master_to_slave <= '{
        a: row_upd.t2,
        b: fz_body_to_ts(row_upd.t1),
        c1: row_upd.sync_corr,
        c2: row_upd.follow_up_corr,
        adjust: -asymmetry
    };
    o_job.slave_to_master <= '{
        a: fz_body_to_ts(row_upd.t4),
        b: row_upd.t3,
        c1: row_upd.resp_corr,
        c2: '0,
        adjust: asymmetry
    };
    o_job.link_delay <= i_link_delay[PORT_INDEX_W'(p2_port)&PORT_INDEX_MASK];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_job_valid <= 1'b0;
      o_epoch_discard <= 1'b0;
      o_identity_discard <= 1'b0;
      o_ns_range_discard <= 1'b0;
      o_sync_no_ts <= 1'b0;
    end else begin
      o_job_valid <= p2_valid_r && job_go;
      o_epoch_discard <= p2_valid_r && pair && pair_epoch_bad;
      o_identity_discard <= p2_valid_r && identity_discard;
      o_ns_range_discard <= p2_valid_r && ns_discard;
      o_sync_no_ts <= p2_valid_r && sync_no_ts;
    end
  end

  // measurement places held from issue until the servo takes the result
  logic pending_up;
  logic [1:0] pending_down;

  assign pending_up   = t3_go || msg_go;
  assign pending_down = 2'(no_job) + 2'(i_meas_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_pending_r <= '0;
    end else begin
      meas_pending_r <= meas_pending_r + PENDING_W'(pending_up) - PENDING_W'(pending_down);
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_no_write_read_collision :
  assert property (@(posedge i_clk) disable iff (in_reset)
    !(issue && p2_valid_r && (issue_ctx == p2_ctx_r)))
  else $error("fz_xchg_ctx: read of a row being written");

  a_interlock :
  assert property (@(posedge i_clk) disable iff (in_reset)
    !(issue && p1_valid_r && (issue_ctx == p1_ctx_r)))
  else $error("fz_xchg_ctx: event issued for a context in flight");

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) meas_pending_r <= PENDING_W'(MEAS_DEPTH))
  else $error("fz_xchg_ctx: measurement places overcommitted");

  a_one_launch :
  assert property (@(posedge i_clk) disable iff (in_reset) !(o_sync_push && o_delay_req_push))
  else $error("fz_xchg_ctx: two launches from one visit");

  a_sync_room :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_sync_push |-> (i_sync_count < DESC_W'(DESC_DEPTH)))
  else $error("fz_xchg_ctx: sync descriptor queue overrun");

  a_delay_req_room :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_delay_req_push |-> (i_delay_req_count < DESC_W'(DESC_DEPTH)))
  else $error("fz_xchg_ctx: delay request descriptor queue overrun");

  a_row_known :
  assert property (@(posedge i_clk) disable iff (in_reset) p2_valid_r |-> !$isunknown(
      {p2_row_r.role, p2_row_r.sync_half, p2_row_r.out_valid}
  ))
  else $error("fz_xchg_ctx: unknown context state");

  // properties also proved at one port, with their own reference state here
  fz_xchg_ctx_t model_row[NUM_CTX];
  logic [1:0] model_taken_r;
  logic [1:0][CTX_W-1:0] model_ctx_r;
  logic [1:0][1:0] model_kind_r;

  always_ff @(posedge i_clk) begin
    if (ram_we) begin
      model_row[p2_ctx_r] <= row_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_taken_r <= '0;
    end else begin
      model_taken_r <= {model_taken_r[0], issue};
    end
    model_ctx_r  <= {model_ctx_r[0], issue_ctx};
    model_kind_r <= {model_kind_r[0], t3_go ? 2'd1 : (msg_go ? 2'd2 : 2'd3)};
  end

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (in_reset)
    !(p1_valid_r && p2_valid_r && (p1_ctx_r == p2_ctx_r))
    && (!p1_valid_r || !row_valid_r[p1_ctx_r] || (ram_rdata === model_row[p1_ctx_r])))
  else $error("fz_xchg_ctx: context read while an update of it was in flight");

  a_applied_once :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (ram_we == model_taken_r[1]) && (int'(t3_go) + int'(msg_go) + int'(tick_go) <= 1)
    && (!ram_we || ((p2_ctx_r == model_ctx_r[1]) && (p2_kind_r == event_e'(model_kind_r[1])))))
  else $error("fz_xchg_ctx: event written back other than once");
`endif

endmodule
