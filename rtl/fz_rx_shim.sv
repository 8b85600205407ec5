module fz_rx_shim
  import fz_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit USE_TC = 1'b1,
    parameter bit USE_P2P = 1'b1,
    parameter bit USE_IPV6 = 1'b1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  fz_cfg_t                       i_cfg,
    input  fz_time_bus_t                  i_time_bus,
    input  fz_link_delay_t                i_link_delay,
    input  fz_xgmii_t                     i_pcs,
    output fz_xgmii_t                     o_mac,
    output logic                          o_ins_valid,
    output fz_ts_insert_t                 o_ins,
    output logic           [NUM_DROP-1:0] o_drop,
    output logic                          o_refused
);

  // time bus, registered once per port
  fz_time_bus_t time_bus_r;

  always_ff @(posedge i_clk) begin
    time_bus_r <= i_time_bus;
  end

  // walker input
  fz_xgmii_t walk_word_r;
  logic      start_char;

  assign start_char = i_pcs.ctrl[0] && (i_pcs.data[7:0] == XGMII_START);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_word_r <= XGMII_IDLE_WORD;
    end else begin
      walk_word_r <= i_pcs;
    end
  end

  // header walk
  logic               walk_start;
  logic               walk_encap_valid;
  logic               walk_type_valid;
  logic               walk_corr_room;
  logic               walk_hdr_valid;
  fz_ptp_hdr_t        walk_hdr;
  fz_drop_e           walk_early_drop;
  logic               walk_end;
  logic               walk_ptp;
  logic        [15:0] walk_frame_len;
  logic               walk_fcs_ok;
  fz_drop_e           walk_drop;

  fz_hdr_walk #(
      .USE_IPV6(USE_IPV6)
  ) u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word       (walk_word_r),
      .o_start      (walk_start),
      .o_encap_valid(walk_encap_valid),
      .o_type_valid (walk_type_valid),
      .o_corr_room  (walk_corr_room),
      .o_hdr_valid  (walk_hdr_valid),
      .o_hdr        (walk_hdr),
      .o_early_drop (walk_early_drop),
      .o_end        (walk_end),
      .o_ptp        (walk_ptp),
      .o_frame_len  (walk_frame_len),
      .o_fcs_ok     (walk_fcs_ok),
      .o_drop       (walk_drop)
  );

  // checks
  logic   class_mapped;
  fz_tb_t class_tb;
  logic   class_event;
  logic   class_header_ok;
  logic   frame_passed;

  fz_rx_parse u_parse (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_type_valid(walk_type_valid),
      .i_hdr       (walk_hdr),
      .i_early_drop(walk_early_drop),
      .i_end       (walk_end),
      .i_ptp       (walk_ptp),
      .i_drop      (walk_drop),
      .o_mapped    (class_mapped),
      .o_tb        (class_tb),
      .o_event     (class_event),
      .o_header_ok (class_header_ok),
      .o_passed    (frame_passed),
      .o_drop      (o_drop)
  );

  // timestamp and correction amount
  logic     corr_valid;
  fz_corr_t corr_addend;
  logic     corr_apply;

  fz_rx_ts #(
      .PORT   (PORT),
      .USE_TC (USE_TC),
      .USE_P2P(USE_P2P)
  ) u_ts (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_time_bus   (time_bus_r),
      .i_link_delay (i_link_delay),
      .i_start      (start_char),
      .i_type_valid (walk_type_valid),
      .i_hdr        (walk_hdr),
      .i_mapped     (class_mapped),
      .i_tb         (class_tb),
      .i_event      (class_event),
      .i_header_ok  (class_header_ok),
      .i_corr_room  (walk_corr_room),
      .i_end        (walk_end),
      .i_passed     (frame_passed),
      .o_corr_valid (corr_valid),
      .o_corr_addend(corr_addend),
      .o_corr_apply (corr_apply),
      .o_ins_valid  (o_ins_valid),
      .o_ins        (o_ins)
  );

  // edit layout of the frame
  fz_edit_layout_t layout;
  fz_edit_off_t    udp_off;
  fz_edit_off_t    ptp_off;

  assign udp_off = fz_edit_off_t'(walk_hdr.udp_off);
  assign ptp_off = (walk_hdr.encap == ENCAP_L2) ? fz_edit_off_t'(walk_hdr.ptp_off)
                                                : udp_off + fz_edit_off_t'(8);

  always_comb begin
    layout = '0;
    unique case (walk_hdr.encap)
      ENCAP_IPV4: layout.csum = CSUM_IPV4;
      ENCAP_IPV6: layout.csum = CSUM_IPV6;
      default: layout.csum = CSUM_NONE;
    endcase
    layout.csum_off = udp_off + fz_edit_off_t'(6);
    layout.corr_off = ptp_off + fz_edit_off_t'(PTP_OFF_CORRECTION);
  end

  // requests in the cycle of a start and the two after it may still be about the frame before,
  // because the walker sees each word a cycle late and the edit decision is registered once more
  logic [1:0] start_after_r;
  logic       request_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_after_r <= '0;
    end else begin
      start_after_r <= {start_after_r[0], start_char};
    end
  end

  assign request_ok = !start_char && start_after_r == '0;

  // delay line and edits
  logic edit_no_trailer;
  logic edit_spoiled;
  logic edit_not_ready;

  fz_edit #(
      .USE_IPV6(USE_IPV6)
  ) u_edit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_word             (i_pcs),
      .o_word             (o_mac),
      .i_layout_valid     (walk_encap_valid && request_ok),
      .i_layout           (layout),
      .i_corr_valid       (corr_valid && request_ok),
      .i_corr_addend      (corr_addend),
      .i_corr_apply       (corr_apply && request_ok),
      .i_ovr_valid        (1'b0),
      .i_ovr_value        ('0),
      .i_spoil            (1'b0),
      .i_spoil_not_ready  (1'b0),
      .o_no_trailer       (edit_no_trailer),
      .o_spoiled          (edit_spoiled),
      .o_spoiled_not_ready(edit_not_ready),
      .o_refused          (o_refused)
  );

  // the walker's length and fcs results feed only the checks below
`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_start_captured :
  assert property (@(posedge i_clk) disable iff (in_reset) walk_start |-> $past(start_char, 2));

  a_header_timing :
  assert property (@(posedge i_clk) disable iff (in_reset) walk_hdr_valid |-> $past(
      walk_type_valid, 7
  ));

  a_passed_frame_whole :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (walk_end && walk_ptp && walk_drop == DROP_NONE)
    |-> walk_fcs_ok && (walk_frame_len >= 16'(walk_hdr.ptp_off) + 16'd38));

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (in_reset)
    !edit_no_trailer && !edit_spoiled && !edit_not_ready);

  a_walk_order :
  assert property (@(posedge i_clk) disable iff (in_reset)
    walk_type_valid |-> walk_hdr.encap != ENCAP_NONE);

  a_insert_needs_pass :
  assert property (@(posedge i_clk) disable iff (in_reset) o_ins_valid |-> $past(frame_passed));

  a_insert_with_drop_none :
  assert property (@(posedge i_clk) disable iff (in_reset) o_ins_valid |-> o_drop[DROP_NONE]);
`endif

endmodule
