// ideal stand-in with the block's ports, for checking the testbench alone
module fz_standin_top
  import fz_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  fz_xgmii_t [  NUM_PORTS-1:0] i_pcs_rx,
    output fz_xgmii_t [  NUM_PORTS-1:0] o_mac_rx,
    input  fz_xgmii_t [  NUM_PORTS-1:0] i_mac_tx,
    output fz_xgmii_t [  NUM_PORTS-1:0] o_pcs_tx,
    input  logic                        i_cpu_in_tvalid,
    output logic                        o_cpu_in_tready,
    input  logic      [           63:0] i_cpu_in_tdata,
    input  logic      [            7:0] i_cpu_in_tkeep,
    input  logic                        i_cpu_in_tlast,
    input  logic      [            3:0] i_cpu_in_tuser,
    output logic                        o_cpu_out_tvalid,
    input  logic                        i_cpu_out_tready,
    output logic      [           63:0] o_cpu_out_tdata,
    output logic      [            7:0] o_cpu_out_tkeep,
    output logic                        o_cpu_out_tlast,
    output logic      [            3:0] o_cpu_out_tuser,
    input  logic                        i_axil_awvalid,
    output logic                        o_axil_awready,
    input  logic      [           15:0] i_axil_awaddr,
    input  logic      [            2:0] i_axil_awprot,
    input  logic                        i_axil_wvalid,
    output logic                        o_axil_wready,
    input  logic      [           31:0] i_axil_wdata,
    input  logic      [            3:0] i_axil_wstrb,
    output logic                        o_axil_bvalid,
    input  logic                        i_axil_bready,
    output logic      [            1:0] o_axil_bresp,
    input  logic                        i_axil_arvalid,
    output logic                        o_axil_arready,
    input  logic      [           15:0] i_axil_araddr,
    input  logic      [            2:0] i_axil_arprot,
    output logic                        o_axil_rvalid,
    input  logic                        i_axil_rready,
    output logic      [           31:0] o_axil_rdata,
    output logic      [            1:0] o_axil_rresp,
    output logic                        o_irq,
    input  logic                        i_pps,
    input  logic      [            1:0] i_event,
    output logic      [NUM_DOMAINS-1:0] o_pps
);

  logic reset_seen_r;
  fz_xgmii_t [SHIM_LATENCY-1:0][NUM_PORTS-1:0] rx_line_r;
  fz_xgmii_t [SHIM_LATENCY-1:0][NUM_PORTS-1:0] tx_line_r;
  logic [NUM_PORTS-1:0] rx_resync_r;
  logic [NUM_PORTS-1:0] tx_resync_r;
  logic [NUM_PORTS-1:0] rx_in_frame_r;
  logic [NUM_PORTS-1:0] tx_in_frame_r;

  function automatic logic has_term(fz_xgmii_t word);
    for (int lane = 0; lane < 4; lane++) if (word.ctrl[lane] && word.data[8*lane+:8] == 8'hFD) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic is_start(fz_xgmii_t word);
    return word.ctrl[0] && word.data[7:0] == 8'hFB;
  endfunction

  function automatic fz_xgmii_t resync(fz_xgmii_t word, logic active, output logic still);
    still = active;
    if (!active) return word;
    if (is_start(word)) begin
      still = 1'b0;
      return word;
    end
    if (has_term(word)) begin
      still = 1'b0;
      return XGMII_IDLE_WORD;
    end
    if (word.ctrl[0] && word.data[7:0] != 8'hFE) begin
      still = 1'b0;
      return word;
    end
    return XGMII_IDLE_WORD;
  endfunction

  always_ff @(posedge i_clk) begin
    reset_seen_r <= !i_rst_n;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n) begin
        for (int stage = 0; stage < SHIM_LATENCY - 1; stage++) begin
          rx_line_r[stage][port] <= XGMII_IDLE_WORD;
          tx_line_r[stage][port] <= XGMII_IDLE_WORD;
        end
        rx_line_r[SHIM_LATENCY-1][port] <= (!reset_seen_r && rx_in_frame_r[port]) ?
        '{data: 32'h0707_07FE, ctrl: 4'hF}
        : XGMII_IDLE_WORD;
        tx_line_r[SHIM_LATENCY-1][port] <= (!reset_seen_r && tx_in_frame_r[port]) ?
        '{data: 32'h0707_07FE, ctrl: 4'hF}
        : XGMII_IDLE_WORD;
        rx_resync_r[port] <= 1'b1;
        tx_resync_r[port] <= 1'b1;
        rx_in_frame_r[port] <= 1'b0;
        tx_in_frame_r[port] <= 1'b0;
      end else begin
        logic still;
        rx_line_r[0][port] <= resync(i_pcs_rx[port], rx_resync_r[port], still);
        rx_resync_r[port]  <= still;
        tx_line_r[0][port] <= resync(i_mac_tx[port], tx_resync_r[port], still);
        tx_resync_r[port]  <= still;
        for (int stage = 1; stage < SHIM_LATENCY; stage++) begin
          rx_line_r[stage][port] <= rx_line_r[stage-1][port];
          tx_line_r[stage][port] <= tx_line_r[stage-1][port];
        end
        if (is_start(rx_line_r[SHIM_LATENCY-2][port])) rx_in_frame_r[port] <= 1'b1;
        if (has_term(rx_line_r[SHIM_LATENCY-2][port])) rx_in_frame_r[port] <= 1'b0;
        if (is_start(tx_line_r[SHIM_LATENCY-2][port])) tx_in_frame_r[port] <= 1'b1;
        if (has_term(tx_line_r[SHIM_LATENCY-2][port])) tx_in_frame_r[port] <= 1'b0;
      end
    end
  end

  assign o_mac_rx = rx_line_r[SHIM_LATENCY-1];
  assign o_pcs_tx = tx_line_r[SHIM_LATENCY-1];

  // streams loop back, frames from the cpu port return on the generated stream
  logic abort_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) abort_pending_r <= 1'b1;
    else if (i_cpu_out_tready && !reset_seen_r) abort_pending_r <= 1'b0;
  end

  assign o_cpu_in_tready  = i_rst_n && !reset_seen_r && !abort_pending_r && i_cpu_out_tready;
  assign o_cpu_out_tvalid = i_rst_n && !reset_seen_r && (abort_pending_r || i_cpu_in_tvalid);
  assign o_cpu_out_tdata  = abort_pending_r ? '0 : i_cpu_in_tdata;
  assign o_cpu_out_tkeep  = abort_pending_r ? '0 : i_cpu_in_tkeep;
  assign o_cpu_out_tlast  = abort_pending_r ? 1'b1 : i_cpu_in_tlast;
  assign o_cpu_out_tuser  = abort_pending_r ? 4'h8 : {1'b0, i_cpu_in_tuser[2:0]};

  // reads return the address, writes are acknowledged
  logic rvalid_r;
  logic [15:0] raddr_r;
  logic bvalid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      bvalid_r <= 1'b0;
      raddr_r  <= '0;
    end else begin
      if (i_axil_arvalid && !rvalid_r) begin
        rvalid_r <= 1'b1;
        raddr_r  <= i_axil_araddr;
      end else if (i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
      if (i_axil_awvalid && i_axil_wvalid && !bvalid_r) bvalid_r <= 1'b1;
      else if (i_axil_bready) bvalid_r <= 1'b0;
    end
  end

  assign o_axil_arready = i_rst_n && !rvalid_r;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata = {16'd0, raddr_r};
  assign o_axil_rresp = 2'd0;
  assign o_axil_awready = i_rst_n && i_axil_wvalid && !bvalid_r;
  assign o_axil_wready = i_rst_n && i_axil_awvalid && !bvalid_r;
  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp = 2'd0;
  assign o_irq = 1'b0;
  assign o_pps = '0;

endmodule
