module fz_tx_edit
  import fz_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit USE_TC = 1'b1,
    parameter bit USE_P2P = 1'b1,
    parameter bit USE_IPV6 = 1'b1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    // only this port's fields of the shared structures are read
    /* verilator lint_off UNUSEDSIGNAL */
    input fz_cfg_t      i_cfg,
    input fz_time_bus_t i_time_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input fz_drain_t    i_drain,

    // start characters at the shim input and output
    input logic i_start_in,
    input logic i_start_out,

    // header walker
    input logic        i_encap_valid,
    input logic        i_type_valid,
    input logic        i_hdr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input fz_ptp_hdr_t i_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input fz_drop_e    i_early_drop,
    input logic        i_end,
    input logic        i_ptp,
    input fz_drop_e    i_drop,

    // edit requests
    output logic                   o_layout_valid,
    output fz_edit_layout_t        o_layout,
    output logic                   o_corr_valid,
    output fz_corr_t               o_corr_addend,
    output logic                   o_corr_apply,
    output logic                   o_ovr_valid,
    output logic            [79:0] o_ovr_value,
    output logic                   o_spoil,

    // store insertion
    output logic          o_ins_valid,
    output fz_ts_insert_t o_ins
);

  localparam int CYCLE_W = 6;
  localparam int AGE_W = 3;
  localparam logic [30:0] NS_WRAP = 31'd1_000_000_000;
  localparam logic [15:0] TRAILER_LEN = 16'd2;
  localparam logic [15:0] UDP_HEADER_LEN = 16'd8;

  // cycles from the start character at the input, fixed by the 12-cycle line
  localparam int COUNT_READY = 15;
  localparam int FRACTION_READY = 14;
  localparam int TIME_READY = 16;

  typedef enum logic [1:0] {
    ADDEND_NONE,
    ADDEND_FRACTION,
    ADDEND_COUNT,
    ADDEND_DELAY_REQ
  } addend_e;

  // time bus, registered once
  fz_count_t                   bus_count_r;
  fz_time_t  [NUM_DOMAINS-1:0] bus_dom_r;
  fz_epoch_t [NUM_DOMAINS-1:0] bus_epoch_r;

  always_ff @(posedge i_clk) begin
    bus_count_r <= i_time_bus.count;
    bus_dom_r   <= i_time_bus.dom;
    bus_epoch_r <= i_time_bus.epoch;
  end

  // capture as the start character leaves
  logic signed [63:0] latency_wide;
  logic signed [63:0] asymmetry_wide;
  logic signed [63:0] latency_less_asymmetry;

  assign latency_wide = 64'(i_cfg.port[PORT].tx_latency);
  assign asymmetry_wide = 64'($signed(i_cfg.port[PORT].asymmetry));
  assign latency_less_asymmetry = latency_wide - asymmetry_wide;

  fz_corr_t                    cap_count_r;
  fz_time_t  [NUM_DOMAINS-1:0] cap_dom_r;
  fz_epoch_t [NUM_DOMAINS-1:0] cap_epoch_r;
  logic      [           31:0] cap_latency_r;
  logic      [           63:0] cap_less_asym_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_count_r     <= '0;
      cap_dom_r       <= '0;
      cap_epoch_r     <= '0;
      cap_latency_r   <= '0;
      cap_less_asym_r <= '0;
    end else if (i_start_out) begin
      cap_count_r <= fz_count_to_corr(bus_count_r);
      cap_dom_r <= bus_dom_r;
      cap_epoch_r <= bus_epoch_r;
      cap_latency_r <= i_cfg.port[PORT].tx_latency;
      cap_less_asym_r <= latency_less_asymmetry;
    end
  end

  // frame classification, held until the next frame's domainNumber
  fz_tb_t            tb_r;
  logic              event_r;
  logic              mapped_r;
  logic        [3:0] msg_type_r;
  logic              two_step_r;
  logic              transparent_r;
  logic              own_candidate_r;
  logic              own_r;
  logic              mapped;
  fz_tb_t            tb;
  logic              event_msg;
  logic              transparent;
  logic              own_candidate;
  fz_role_e          role;
  fz_port_id_t       own_identity;

  assign own_identity = '{clock_id: i_cfg.global_cfg.clock_id, port_num: 16'(PORT + 1)};

  always_comb begin
    mapped = 1'b0;
    tb = '0;
    for (int i = NUM_DOMAINS - 1; i >= 0; i--) begin
      if (i_cfg.tb[i].map_valid && i_cfg.tb[i].domain == i_hdr.domain) begin
        mapped = 1'b1;
        tb = fz_tb_t'(i);
      end
    end
  end

  assign event_msg = fz_is_event(i_hdr.msg_type) && (i_hdr.encap == ENCAP_L2 || i_hdr.event_port);
  assign role = i_cfg.ctx[PORT][tb].role;

  always_comb begin
    transparent = 1'b0;
    if (USE_TC) begin
      unique case (i_cfg.tb[tb].tc_mode)
        TC_E2E:  transparent = i_hdr.msg_type == MSG_SYNC || i_hdr.msg_type == MSG_DELAY_REQ;
        TC_P2P:  transparent = i_hdr.msg_type == MSG_SYNC;
        default: transparent = 1'b0;
      endcase
    end

    own_candidate = 1'b0;
    if (i_hdr.msg_type == MSG_SYNC || i_hdr.msg_type == MSG_DELAY_REQ) begin
      own_candidate = role == ROLE_MASTER || role == ROLE_SLAVE;
    end else if (i_hdr.msg_type == MSG_PDELAY_REQ || i_hdr.msg_type == MSG_PDELAY_RESP) begin
      own_candidate = USE_P2P && i_cfg.port[PORT].peer_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_r            <= '0;
      event_r         <= 1'b0;
      mapped_r        <= 1'b0;
      msg_type_r      <= '0;
      two_step_r      <= 1'b0;
      transparent_r   <= 1'b0;
      own_candidate_r <= 1'b0;
      own_r           <= 1'b0;
    end else begin
      if (i_type_valid) begin
        tb_r            <= tb;
        event_r         <= event_msg;
        mapped_r        <= mapped;
        msg_type_r      <= i_hdr.msg_type;
        two_step_r      <= i_hdr.flags[FLAG_TWO_STEP];
        transparent_r   <= transparent;
        own_candidate_r <= own_candidate;
        own_r           <= 1'b0;
      end
      if (i_hdr_valid) begin
        own_r <= own_candidate_r && i_hdr.source == own_identity;
      end
    end
  end

  // egress count, plain and less the asymmetry
  logic [32:0] count_low_r;
  logic [32:0] less_low_r;
  fz_corr_t    count_r;
  fz_corr_t    less_r;

  always_ff @(posedge i_clk) begin
    count_low_r <= {1'b0, cap_count_r[31:0]} + {1'b0, cap_latency_r};
    less_low_r <= {1'b0, cap_count_r[31:0]} + {1'b0, cap_less_asym_r[31:0]};
    count_r <= {cap_count_r[63:32] + 32'(count_low_r[32]), count_low_r[31:0]};
    less_r <= {cap_count_r[63:32] + cap_less_asym_r[63:32] + 32'(less_low_r[32]), less_low_r[31:0]};
  end

  // egress time of the frame's time base
  fz_time_t         dom;
  logic      [16:0] frac_sum_r;
  logic      [30:0] ns_sum_r;
  logic      [47:0] sec_sum_r;
  logic      [15:0] frac_carry_r;
  logic      [30:0] ns_carry_r;
  logic      [47:0] sec_carry_r;
  fz_ts_t           egress_r;
  fz_epoch_t        epoch_r;

  assign dom = cap_dom_r[tb_r];

  always_ff @(posedge i_clk) begin
    frac_sum_r   <= {1'b0, dom.frac[31:16]} + {1'b0, cap_latency_r[15:0]};
    ns_sum_r     <= {1'b0, dom.ns} + {15'd0, cap_latency_r[31:16]};
    sec_sum_r    <= dom.sec;
    epoch_r      <= cap_epoch_r[tb_r];
    frac_carry_r <= frac_sum_r[15:0];
    ns_carry_r   <= ns_sum_r + 31'(frac_sum_r[16]);
    sec_carry_r  <= sec_sum_r;
    if (ns_carry_r >= NS_WRAP) begin
      egress_r <= '{sec: sec_carry_r + 48'd1, ns: 30'(ns_carry_r - NS_WRAP), frac: frac_carry_r};
    end else begin
      egress_r <= '{sec: sec_carry_r, ns: ns_carry_r[29:0], frac: frac_carry_r};
    end
  end

  // frame progress at the input
  logic [CYCLE_W-1:0] cycle_r;
  logic [CYCLE_W-1:0] cycle;
  logic [  AGE_W-1:0] type_age_r;

  assign cycle = i_start_in ? '0 : (cycle_r == '1 ? cycle_r : cycle_r + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r    <= '1;
      type_age_r <= '0;
    end else begin
      cycle_r <= cycle;
      if (i_start_in) begin
        type_age_r <= '0;
      end else if (i_type_valid) begin
        type_age_r <= AGE_W'(1);
      end else if (type_age_r != '0 && type_age_r != '1) begin
        type_age_r <= type_age_r + 1'b1;
      end
    end
  end

  // layout, again with the trailer once messageLength is known
  fz_edit_off_t        ptp_off;
  logic         [11:0] trailer_off;
  logic                trailer;

  assign ptp_off = i_hdr.encap == ENCAP_L2 ? EDIT_OFF_W'(i_hdr.ptp_off)
      : EDIT_OFF_W'(i_hdr.udp_off) + EDIT_OFF_W'(UDP_HEADER_LEN);
  assign trailer_off = 12'(ptp_off) + i_hdr.msg_len[11:0];
  assign trailer = USE_IPV6 && i_type_valid && i_hdr.encap == ENCAP_IPV6
      && {1'b0, i_hdr.udp_len} >= {1'b0, i_hdr.msg_len} + {1'b0, UDP_HEADER_LEN} + {1'b0, TRAILER_LEN}
      && i_hdr.msg_len[15:11] == '0 && !trailer_off[11];

  always_comb begin
    o_layout = '0;
    unique case (i_hdr.encap)
      ENCAP_IPV4: o_layout.csum = CSUM_IPV4;
      ENCAP_IPV6: o_layout.csum = USE_IPV6 ? CSUM_IPV6 : CSUM_NONE;
      default: o_layout.csum = CSUM_NONE;
    endcase
    o_layout.csum_off = EDIT_OFF_W'(i_hdr.udp_off) + EDIT_OFF_W'(6);
    o_layout.corr_off = ptp_off + EDIT_OFF_W'(PTP_OFF_CORRECTION);
    o_layout.ovr_off = ptp_off + EDIT_OFF_W'(PTP_OFF_BODY);
    o_layout.trailer = trailer;
    o_layout.trailer_off = trailer_off[EDIT_OFF_W-1:0];
  end

  // a walker result in the cycle of the next start is about the frame before it
  assign o_layout_valid = (i_encap_valid || (i_type_valid && i_hdr.encap != ENCAP_NONE))
      && !i_start_in;

  // which amount correctionField may gain, decided before the owner is known
  logic    editable;
  logic    edit_ok_r;
  addend_e addend_kind;
  addend_e addend_kind_r;
  logic    addend_sent_r;
  logic    addend_ready;
  logic    one_step_sync;

  assign editable = i_type_valid && event_msg && mapped && i_early_drop == DROP_NONE;

  always_comb begin
    addend_kind = ADDEND_NONE;
    if (transparent) begin
      addend_kind = i_hdr.msg_type == MSG_DELAY_REQ ? ADDEND_DELAY_REQ : ADDEND_COUNT;
    end else if (own_candidate && !i_hdr.flags[FLAG_TWO_STEP]) begin
      if (i_hdr.msg_type == MSG_SYNC) begin
        addend_kind = ADDEND_FRACTION;
      end else if (i_hdr.msg_type == MSG_PDELAY_RESP) begin
        addend_kind = ADDEND_COUNT;
      end
    end
  end

  assign one_step_sync = own_r && msg_type_r == MSG_SYNC && !two_step_r;

  // an own one-step sync in a transparent time base takes the fraction instead, at once,
  // because the owner is known only one cycle before the addend deadline
  logic    switch_now;
  addend_e kind;
  logic    fraction_ready;

  assign switch_now = i_hdr_valid && edit_ok_r && addend_kind_r != ADDEND_FRACTION
      && own_candidate_r && msg_type_r == MSG_SYNC && !two_step_r && i_hdr.source == own_identity;
  assign kind = switch_now ? ADDEND_FRACTION : addend_kind_r;
  assign fraction_ready = cycle >= CYCLE_W'(FRACTION_READY) && type_age_r >= AGE_W'(2);

  always_comb begin
    unique case (kind)
      ADDEND_FRACTION: addend_ready = fraction_ready;
      ADDEND_COUNT, ADDEND_DELAY_REQ: addend_ready = cycle >= CYCLE_W'(COUNT_READY);
      default: addend_ready = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addend_kind_r <= ADDEND_NONE;
      addend_sent_r <= 1'b0;
    end else if (i_start_in) begin
      addend_kind_r <= ADDEND_NONE;
      addend_sent_r <= 1'b0;
    end else if (editable) begin
      addend_kind_r <= addend_kind;
      addend_sent_r <= 1'b0;
    end else begin
      addend_kind_r <= kind;
      addend_sent_r <= o_corr_valid || (addend_sent_r && !switch_now);
    end
  end

  assign o_corr_valid = addend_ready && (!addend_sent_r || switch_now) && !i_start_in;

  always_comb begin
    unique case (kind)
      ADDEND_FRACTION: o_corr_addend = fz_corr_t'(frac_sum_r[15:0]);
      ADDEND_DELAY_REQ: o_corr_addend = less_r;
      default: o_corr_addend = count_r;
    endcase
  end

  // apply once the owner is known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edit_ok_r <= 1'b0;
    end else if (i_start_in) begin
      edit_ok_r <= 1'b0;
    end else if (i_type_valid) begin
      edit_ok_r <= editable;
    end
  end

  logic own_now;

  assign own_now = own_candidate_r && i_hdr.source == own_identity;
  assign o_corr_apply = i_hdr_valid && edit_ok_r && !i_start_in
      && (own_now ? !two_step_r && (msg_type_r == MSG_SYNC || msg_type_r == MSG_PDELAY_RESP)
                  : transparent_r);

  // originTimestamp of an own one-step sync
  logic ovr_now;
  logic ovr_pending_r;
  logic ovr_ready;

  assign ovr_ready = cycle >= CYCLE_W'(TIME_READY) && type_age_r >= AGE_W'(4);
  assign ovr_now   = i_hdr_valid && edit_ok_r && own_now && msg_type_r == MSG_SYNC && !two_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_pending_r <= 1'b0;
    end else if (i_start_in || o_ovr_valid) begin
      ovr_pending_r <= 1'b0;
    end else if (ovr_now) begin
      ovr_pending_r <= 1'b1;
    end
  end

  assign o_ovr_valid = (ovr_pending_r || ovr_now) && ovr_ready && !i_start_in;
  assign o_ovr_value = {egress_r.sec, 2'b00, egress_r.ns};

  // drain
  assign o_spoil = i_type_valid && event_msg && (i_drain.all || (mapped && i_drain.tb[tb]))
      && !i_start_in;

  // insertion at the end of a good frame
  logic         insert;
  fz_consumer_e consumer;

  always_comb begin
    insert   = 1'b0;
    consumer = CONS_SW;
    if (own_r) begin
      unique case (msg_type_r)
        MSG_SYNC: begin
          insert   = two_step_r;
          consumer = CONS_XCHG;
        end
        MSG_DELAY_REQ: begin
          insert   = 1'b1;
          consumer = CONS_XCHG;
        end
        MSG_PDELAY_REQ: begin
          insert   = 1'b1;
          consumer = CONS_P2P;
        end
        MSG_PDELAY_RESP: begin
          insert   = two_step_r;
          consumer = CONS_P2P;
        end
        default: insert = 1'b0;
      endcase
    end else begin
      insert = i_cfg.port[PORT].sw_timestamps;
    end
  end

  logic key_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_ok_r <= 1'b0;
    end else if (i_hdr_valid) begin
      key_ok_r <= event_r && mapped_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ins_valid <= 1'b0;
      o_ins       <= '0;
    end else begin
      o_ins_valid <= i_end && i_ptp && i_drop == DROP_NONE && key_ok_r && insert
          && i_cfg.port[PORT].enable;
      o_ins.key.tx <= 1'b1;
      o_ins.key.event_type <= fz_event_e'(msg_type_r[1:0]);
      o_ins.key.tb <= tb_r;
      o_ins.key.sequence_id <= i_hdr.sequence_id;
      o_ins.key.source <= i_hdr.source;
      o_ins.entry.ts <= egress_r;
      o_ins.entry.epoch <= epoch_r;
      o_ins.entry.tc_edit <= 1'b0;
      o_ins.entry.count <= count_r;
      o_ins.consumer <= consumer;
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_overwrite_own :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_ovr_valid |-> one_step_sync || ovr_now);
  a_apply_known :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_corr_apply |-> addend_kind_r != ADDEND_NONE);
  a_insert_has_time :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_ins_valid |-> o_ins.entry.ts.ns < 30'd1_000_000_000);
  a_resp_count :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_corr_apply && own_now && msg_type_r == MSG_PDELAY_RESP |-> addend_kind_r == ADDEND_COUNT);
`endif

endmodule
