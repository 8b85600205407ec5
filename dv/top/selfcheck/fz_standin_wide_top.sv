// ideal stand-in with the ports of the block with wide ports, for checking the testbench alone
module fz_standin_wide_top
  import fz_pkg::*;
  import fz_pkg::WIDE_LANES;
  import fz_pkg::fz_xgmii_wide_t;
  import fz_pkg::XGMII_IDLE_WIDE_WORD;
#(
    parameter  int NUM_PORTS  = 8,
    parameter  int NUM_WIDE   = 4,
    localparam int WIDE_SLOTS = (NUM_WIDE == 0) ? 1 : NUM_WIDE
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_wide_clk,
    input  logic                             i_wide_rst_n,
    input  fz_xgmii_t      [  NUM_PORTS-1:0] i_pcs_rx,
    output fz_xgmii_t      [  NUM_PORTS-1:0] o_mac_rx,
    input  fz_xgmii_t      [  NUM_PORTS-1:0] i_mac_tx,
    output fz_xgmii_t      [  NUM_PORTS-1:0] o_pcs_tx,
    input  fz_xgmii_wide_t [ WIDE_SLOTS-1:0] i_pcs_rx_wide,
    output fz_xgmii_wide_t [ WIDE_SLOTS-1:0] o_mac_rx_wide,
    input  fz_xgmii_wide_t [ WIDE_SLOTS-1:0] i_mac_tx_wide,
    output fz_xgmii_wide_t [ WIDE_SLOTS-1:0] o_pcs_tx_wide,
    input  logic                             i_cpu_in_tvalid,
    output logic                             o_cpu_in_tready,
    input  logic           [           63:0] i_cpu_in_tdata,
    input  logic           [            7:0] i_cpu_in_tkeep,
    input  logic                             i_cpu_in_tlast,
    input  logic           [            3:0] i_cpu_in_tuser,
    output logic                             o_cpu_out_tvalid,
    input  logic                             i_cpu_out_tready,
    output logic           [           63:0] o_cpu_out_tdata,
    output logic           [            7:0] o_cpu_out_tkeep,
    output logic                             o_cpu_out_tlast,
    output logic           [            3:0] o_cpu_out_tuser,
    input  logic                             i_axil_awvalid,
    output logic                             o_axil_awready,
    input  logic           [           15:0] i_axil_awaddr,
    input  logic           [            2:0] i_axil_awprot,
    input  logic                             i_axil_wvalid,
    output logic                             o_axil_wready,
    input  logic           [           31:0] i_axil_wdata,
    input  logic           [            3:0] i_axil_wstrb,
    output logic                             o_axil_bvalid,
    input  logic                             i_axil_bready,
    output logic           [            1:0] o_axil_bresp,
    input  logic                             i_axil_arvalid,
    output logic                             o_axil_arready,
    input  logic           [           15:0] i_axil_araddr,
    input  logic           [            2:0] i_axil_arprot,
    output logic                             o_axil_rvalid,
    input  logic                             i_axil_rready,
    output logic           [           31:0] o_axil_rdata,
    output logic           [            1:0] o_axil_rresp,
    output logic                             o_irq,
    input  logic                             i_pps,
    input  logic           [            1:0] i_event,
    output logic           [NUM_DOMAINS-1:0] o_pps
);

  localparam int FIRST_WIDE = NUM_PORTS - NUM_WIDE;
  localparam fz_xgmii_wide_t ERROR_WIDE_WORD = '{data: 64'hFEFE_FEFE_FEFE_FEFE, ctrl: 8'hFF};

  if (!(NUM_WIDE == 0 || NUM_WIDE == (NUM_PORTS + 1) / 2 || NUM_WIDE == NUM_PORTS)) begin : g_wide_refused
    $fatal(1, "NUM_WIDE %0d is refused with NUM_PORTS %0d", NUM_WIDE, NUM_PORTS);
  end

  // narrow ports, streams and registers
  fz_xgmii_t [NUM_PORTS-1:0] narrow_mac_rx;
  fz_xgmii_t [NUM_PORTS-1:0] narrow_pcs_tx;

  fz_standin_top #(
      .NUM_PORTS(NUM_PORTS)
  ) u_narrow (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_pcs_rx(i_pcs_rx),
      .o_mac_rx(narrow_mac_rx),
      .i_mac_tx(i_mac_tx),
      .o_pcs_tx(narrow_pcs_tx),
      .i_cpu_in_tvalid(i_cpu_in_tvalid),
      .o_cpu_in_tready(o_cpu_in_tready),
      .i_cpu_in_tdata(i_cpu_in_tdata),
      .i_cpu_in_tkeep(i_cpu_in_tkeep),
      .i_cpu_in_tlast(i_cpu_in_tlast),
      .i_cpu_in_tuser(i_cpu_in_tuser),
      .o_cpu_out_tvalid(o_cpu_out_tvalid),
      .i_cpu_out_tready(i_cpu_out_tready),
      .o_cpu_out_tdata(o_cpu_out_tdata),
      .o_cpu_out_tkeep(o_cpu_out_tkeep),
      .o_cpu_out_tlast(o_cpu_out_tlast),
      .o_cpu_out_tuser(o_cpu_out_tuser),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_awprot(i_axil_awprot),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(o_axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .o_axil_bvalid(o_axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr(i_axil_araddr),
      .i_axil_arprot(i_axil_arprot),
      .o_axil_rvalid(o_axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axil_rdata(o_axil_rdata),
      .o_axil_rresp(o_axil_rresp),
      .o_irq(o_irq),
      .i_pps(i_pps),
      .i_event(i_event),
      .o_pps(o_pps)
  );

  // the narrow entries of wide ports carry idle
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_mac_rx[port] = (port >= FIRST_WIDE) ? XGMII_IDLE_WORD : narrow_mac_rx[port];
      o_pcs_tx[port] = (port >= FIRST_WIDE) ? XGMII_IDLE_WORD : narrow_pcs_tx[port];
    end
  end

  // wide delay lines
  function automatic logic is_control(fz_xgmii_wide_t word, int lane, logic [7:0] value);
    return word.ctrl[lane] && word.data[8*lane+:8] == value;
  endfunction

  // inside a frame after this word: a start opens it, a terminate closes it
  function automatic logic open_after(fz_xgmii_wide_t word, logic open);
    for (int lane = 0; lane < WIDE_LANES; lane++) begin
      if (is_control(word, lane, 8'hFB)) open = 1'b1;
      else if (is_control(word, lane, 8'hFD)) open = 1'b0;
    end
    return open;
  endfunction

  // After reset every word is idle up to the first start in lane 0 or lane 4, and the lanes ahead
  // of a lane-4 start are idle too.
  function automatic fz_xgmii_wide_t resync(fz_xgmii_wide_t word, logic active, output logic still);
    still = active;
    if (!active) return word;
    if (is_control(word, 0, 8'hFB)) begin
      still = 1'b0;
      return word;
    end
    if (is_control(word, 4, 8'hFB)) begin
      still = 1'b0;
      return '{data: {word.data[63:32], 32'h0707_0707}, ctrl: {word.ctrl[7:4], 4'hF}};
    end
    return XGMII_IDLE_WIDE_WORD;
  endfunction

  logic wide_reset_seen_r;
  fz_xgmii_wide_t [SHIM_LATENCY-1:0][WIDE_SLOTS-1:0] rx_wide_r;
  fz_xgmii_wide_t [SHIM_LATENCY-1:0][WIDE_SLOTS-1:0] tx_wide_r;
  logic [WIDE_SLOTS-1:0] rx_wide_resync_r;
  logic [WIDE_SLOTS-1:0] tx_wide_resync_r;
  logic [WIDE_SLOTS-1:0] rx_wide_open_r;
  logic [WIDE_SLOTS-1:0] tx_wide_open_r;

  always_ff @(posedge i_wide_clk) begin
    wide_reset_seen_r <= !i_wide_rst_n;
    for (int slot = 0; slot < WIDE_SLOTS; slot++) begin
      if (!i_wide_rst_n || slot >= NUM_WIDE) begin
        for (int stage = 0; stage < SHIM_LATENCY - 1; stage++) begin
          rx_wide_r[stage][slot] <= XGMII_IDLE_WIDE_WORD;
          tx_wide_r[stage][slot] <= XGMII_IDLE_WIDE_WORD;
        end
        rx_wide_r[SHIM_LATENCY-1][slot] <= (!i_wide_rst_n && !wide_reset_seen_r && rx_wide_open_r[slot]) ?
            ERROR_WIDE_WORD : XGMII_IDLE_WIDE_WORD;
        tx_wide_r[SHIM_LATENCY-1][slot] <= (!i_wide_rst_n && !wide_reset_seen_r && tx_wide_open_r[slot]) ?
            ERROR_WIDE_WORD : XGMII_IDLE_WIDE_WORD;
        rx_wide_resync_r[slot] <= 1'b1;
        tx_wide_resync_r[slot] <= 1'b1;
        rx_wide_open_r[slot] <= 1'b0;
        tx_wide_open_r[slot] <= 1'b0;
      end else begin
        logic still;
        rx_wide_r[0][slot] <= resync(i_pcs_rx_wide[slot], rx_wide_resync_r[slot], still);
        rx_wide_resync_r[slot] <= still;
        tx_wide_r[0][slot] <= resync(i_mac_tx_wide[slot], tx_wide_resync_r[slot], still);
        tx_wide_resync_r[slot] <= still;
        for (int stage = 1; stage < SHIM_LATENCY; stage++) begin
          rx_wide_r[stage][slot] <= rx_wide_r[stage-1][slot];
          tx_wide_r[stage][slot] <= tx_wide_r[stage-1][slot];
        end
        rx_wide_open_r[slot] <= open_after(rx_wide_r[SHIM_LATENCY-2][slot], rx_wide_open_r[slot]);
        tx_wide_open_r[slot] <= open_after(tx_wide_r[SHIM_LATENCY-2][slot], tx_wide_open_r[slot]);
      end
    end
  end

  assign o_mac_rx_wide = rx_wide_r[SHIM_LATENCY-1];
  assign o_pcs_tx_wide = tx_wide_r[SHIM_LATENCY-1];

  initial
    assert (NUM_WIDE == 0 || NUM_WIDE == (NUM_PORTS + 1) / 2 || NUM_WIDE == NUM_PORTS)
    else $fatal(1, "NUM_WIDE %0d is refused with NUM_PORTS %0d", NUM_WIDE, NUM_PORTS);

endmodule
