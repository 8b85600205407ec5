module fz_tx_shim
  import fz_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit USE_TC = 1'b1,
    parameter bit USE_P2P = 1'b1,
    parameter bit USE_IPV6 = 1'b1
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input fz_cfg_t      i_cfg,
    input fz_drain_t    i_drain,
    input fz_time_bus_t i_time_bus,

    // xgmii, mac to pcs
    input  fz_xgmii_t i_mac,
    output fz_xgmii_t o_pcs,

    // store insertion and events
    output logic          o_ins_valid,
    output fz_ts_insert_t o_ins,
    output logic          o_no_trailer,
    output logic          o_drained,
    output logic          o_refused
);

  // header walker on the raw input
  logic        walk_encap_valid;
  logic        walk_type_valid;
  logic        walk_hdr_valid;
  fz_ptp_hdr_t walk_hdr;
  fz_drop_e    walk_early_drop;
  logic        walk_end;
  logic        walk_ptp;
  fz_drop_e    walk_drop;

  /* verilator lint_off PINCONNECTEMPTY */
  fz_hdr_walk #(
      .USE_IPV6(USE_IPV6)
  ) u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word       (i_mac),
      .o_start      (),
      .o_encap_valid(walk_encap_valid),
      .o_type_valid (walk_type_valid),
      .o_corr_room  (),
      .o_hdr_valid  (walk_hdr_valid),
      .o_hdr        (walk_hdr),
      .o_early_drop (walk_early_drop),
      .o_end        (walk_end),
      .o_ptp        (walk_ptp),
      .o_frame_len  (),
      .o_fcs_ok     (),
      .o_drop       (walk_drop)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // decisions and egress time
  logic                   start_in;
  logic                   start_out;
  logic                   layout_valid;
  fz_edit_layout_t        layout;
  logic                   corr_valid;
  fz_corr_t               corr_addend;
  logic                   corr_apply;
  logic                   ovr_valid;
  logic            [79:0] ovr_value;
  logic                   spoil;

  assign start_in  = i_mac.ctrl[0] && i_mac.data[7:0] == XGMII_START;
  assign start_out = o_pcs.ctrl[0] && o_pcs.data[7:0] == XGMII_START;

  fz_tx_edit #(
      .PORT    (PORT),
      .USE_TC  (USE_TC),
      .USE_P2P (USE_P2P),
      .USE_IPV6(USE_IPV6)
  ) u_tx_edit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_time_bus    (i_time_bus),
      .i_drain       (i_drain),
      .i_start_in    (start_in),
      .i_start_out   (start_out),
      .i_encap_valid (walk_encap_valid),
      .i_type_valid  (walk_type_valid),
      .i_hdr_valid   (walk_hdr_valid),
      .i_hdr         (walk_hdr),
      .i_early_drop  (walk_early_drop),
      .i_end         (walk_end),
      .i_ptp         (walk_ptp),
      .i_drop        (walk_drop),
      .o_layout_valid(layout_valid),
      .o_layout      (layout),
      .o_corr_valid  (corr_valid),
      .o_corr_addend (corr_addend),
      .o_corr_apply  (corr_apply),
      .o_ovr_valid   (ovr_valid),
      .o_ovr_value   (ovr_value),
      .o_spoil       (spoil),
      .o_ins_valid   (o_ins_valid),
      .o_ins         (o_ins)
  );

  // delay line with edits
  /* verilator lint_off PINCONNECTEMPTY */
  fz_edit #(
      .USE_IPV6(USE_IPV6)
  ) u_edit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_word             (i_mac),
      .o_word             (o_pcs),
      .i_layout_valid     (layout_valid),
      .i_layout           (layout),
      .i_corr_valid       (corr_valid),
      .i_corr_addend      (corr_addend),
      .i_corr_apply       (corr_apply),
      .i_ovr_valid        (ovr_valid),
      .i_ovr_value        (ovr_value),
      .i_spoil            (spoil),
      .i_spoil_not_ready  (1'b0),
      .o_no_trailer       (o_no_trailer),
      .o_spoiled          (o_drained),
      .o_spoiled_not_ready(),
      .o_refused          (o_refused)
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |=> o_pcs == XGMII_IDLE_WORD);
  a_no_insert_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_ins_valid);
`endif

endmodule
