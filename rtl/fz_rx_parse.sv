module fz_rx_parse
  import fz_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic    i_clk,
    input logic    i_rst_n,
    // only the domain table and the header fields that classify a message are read
    /* verilator lint_off UNUSEDSIGNAL */
    input fz_cfg_t i_cfg,

    // walker
    input logic        i_type_valid,
    input fz_ptp_hdr_t i_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input fz_drop_e    i_early_drop,
    input logic        i_end,
    input logic        i_ptp,
    input fz_drop_e    i_drop,

    // message class, valid with i_type_valid
    output logic   o_mapped,
    output fz_tb_t o_tb,
    output logic   o_event,
    output logic   o_header_ok,

    // end of frame, valid with i_end
    output logic                o_passed,
    output logic [NUM_DROP-1:0] o_drop
);

  if (LANES != 4 && LANES != 8) begin : g_lane_count
    $error("fz_rx_parse: LANES must be 4 or 8");
  end

  logic                    mapped;
  fz_tb_t                  tb;
  logic                    mapped_r;
  fz_drop_e                final_drop;
  logic     [NUM_DROP-1:0] drop_r;

  // domain table, lowest entry wins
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

  assign o_mapped = mapped;
  assign o_tb = tb;
  assign o_event = fz_is_event(i_hdr.msg_type) && (i_hdr.encap == ENCAP_L2 || i_hdr.event_port);
  assign o_header_ok = mapped && (i_early_drop == DROP_NONE);

  // final reason
  always_comb begin
    final_drop = i_drop;
    if (i_drop == DROP_NONE && !mapped_r) final_drop = DROP_DOMAIN;
  end

  assign o_passed = i_end && i_ptp && (final_drop == DROP_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mapped_r <= 1'b0;
      drop_r   <= '0;
    end else begin
      if (i_type_valid) mapped_r <= mapped;
      drop_r <= '0;
      if (i_end && i_ptp) drop_r[final_drop] <= 1'b1;
    end
  end

  assign o_drop = drop_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_drop_one_hot :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(o_drop));

  a_drop_ptp_only :
  assert property (@(posedge i_clk) disable iff (in_reset) (i_end && !i_ptp) |=> o_drop == '0);
`endif

endmodule
