// The synthesized or routed block starts from unknown state with idle inputs. After reset ends,
// every handshake, last, interrupt, 1PPS output and XGMII control lane must be known.
module tb_gate_reset;
  import fz_pkg::*;

  parameter int NUM_PORTS = 1;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 2000;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;

  fz_xgmii_t      [NUM_PORTS-1:0]   pcs_rx;
  fz_xgmii_t      [NUM_PORTS-1:0]   mac_rx;
  fz_xgmii_t      [NUM_PORTS-1:0]   mac_tx;
  fz_xgmii_t      [NUM_PORTS-1:0]   pcs_tx;

  logic                             cpu_in_tready;
  logic                             cpu_out_tvalid;
  logic           [           63:0] cpu_out_tdata;
  logic           [            7:0] cpu_out_tkeep;
  logic                             cpu_out_tlast;
  logic           [            3:0] cpu_out_tuser;

  logic                             axil_awready;
  logic                             axil_wready;
  logic                             axil_bvalid;
  logic           [            1:0] axil_bresp;
  logic                             axil_arready;
  logic                             axil_rvalid;
  logic           [           31:0] axil_rdata;
  logic           [            1:0] axil_rresp;
  logic                             irq;
  logic           [NUM_DOMAINS-1:0] pps;

  assign pcs_rx = {NUM_PORTS{XGMII_IDLE_WORD}};
  assign mac_tx = {NUM_PORTS{XGMII_IDLE_WORD}};

  fz_top dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_pcs_rx        (pcs_rx),
      .o_mac_rx        (mac_rx),
      .i_mac_tx        (mac_tx),
      .o_pcs_tx        (pcs_tx),
      .i_cpu_in_tvalid (1'b0),
      .o_cpu_in_tready (cpu_in_tready),
      .i_cpu_in_tdata  (64'd0),
      .i_cpu_in_tkeep  (8'd0),
      .i_cpu_in_tlast  (1'b0),
      .i_cpu_in_tuser  (4'd0),
      .o_cpu_out_tvalid(cpu_out_tvalid),
      .i_cpu_out_tready(1'b1),
      .o_cpu_out_tdata (cpu_out_tdata),
      .o_cpu_out_tkeep (cpu_out_tkeep),
      .o_cpu_out_tlast (cpu_out_tlast),
      .o_cpu_out_tuser (cpu_out_tuser),
      .i_axil_awvalid  (1'b0),
      .o_axil_awready  (axil_awready),
      .i_axil_awaddr   (16'd0),
      .i_axil_awprot   (3'd0),
      .i_axil_wvalid   (1'b0),
      .o_axil_wready   (axil_wready),
      .i_axil_wdata    (32'd0),
      .i_axil_wstrb    (4'd0),
      .o_axil_bvalid   (axil_bvalid),
      .i_axil_bready   (1'b1),
      .o_axil_bresp    (axil_bresp),
      .i_axil_arvalid  (1'b0),
      .o_axil_arready  (axil_arready),
      .i_axil_araddr   (16'd0),
      .i_axil_arprot   (3'd0),
      .o_axil_rvalid   (axil_rvalid),
      .i_axil_rready   (1'b1),
      .o_axil_rdata    (axil_rdata),
      .o_axil_rresp    (axil_rresp),
      .o_irq           (irq),
      .i_pps           (1'b0),
      .i_event         (2'd0),
      .o_pps           (pps)
  );

  always #1.6 clk = ~clk;

  // control outputs, one bit each
  logic [NUM_PORTS*8+9+NUM_DOMAINS-1:0] controls;
  string names[$];

  always_comb begin
    controls = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      controls[port*8+:4]   = mac_rx[port].ctrl;
      controls[port*8+4+:4] = pcs_tx[port].ctrl;
    end
    controls[NUM_PORTS*8+:9] = {cpu_in_tready, cpu_out_tvalid, cpu_out_tlast, axil_awready,
                                axil_wready, axil_bvalid, axil_arready, axil_rvalid, irq};
    controls[NUM_PORTS*8+9+:NUM_DOMAINS] = pps;
  end

  initial begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int lane = 0; lane < 4; lane++) names.push_back($sformatf("o_mac_rx[%0d].ctrl[%0d]", port, lane));
      for (int lane = 0; lane < 4; lane++) names.push_back($sformatf("o_pcs_tx[%0d].ctrl[%0d]", port, lane));
    end
    names.push_back("o_irq");
    names.push_back("o_axil_rvalid");
    names.push_back("o_axil_arready");
    names.push_back("o_axil_bvalid");
    names.push_back("o_axil_wready");
    names.push_back("o_axil_awready");
    names.push_back("o_cpu_out_tlast");
    names.push_back("o_cpu_out_tvalid");
    names.push_back("o_cpu_in_tready");
    for (int domain = 0; domain < NUM_DOMAINS; domain++) names.push_back($sformatf("o_pps[%0d]", domain));
  end

  int unknown_cycles = 0;
  int checks = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // every control output is known from the first cycle after reset on
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      checks++;
      if ($isunknown(controls)) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) begin
          for (int bit_index = 0; bit_index < $bits(controls); bit_index++) begin
            if ($isunknown(controls[bit_index])) begin
              $display("tb_gate_reset: cycle %0d after reset, %s is %b", checks, names[bit_index],
                       controls[bit_index]);
            end
          end
        end
      end
    end

    if (unknown_cycles != 0) begin
      $error("tb_gate_reset: %0d of %0d cycles after reset had an unknown control output", unknown_cycles,
             checks);
    end else begin
      $display("tb_gate_reset: %0d cycles after reset, %0d control outputs known in every one", checks,
               $bits(controls));
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (RESET_CYCLES + CHECK_CYCLES + 100) @(posedge clk);
    $error("tb_gate_reset: watchdog");
    $finish;
  end
endmodule
