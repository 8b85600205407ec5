  // the block under test, with the testbench's signals
`ifndef FZ_DUT
`define FZ_DUT fz_top
`endif

`ifdef FZ_DEFAULT_DRAIN
`define FZ_DRAIN_OVERRIDE
`else
`define FZ_DRAIN_OVERRIDE , .RESET_DRAIN_CYCLES(RESET_DRAIN_CYCLES)
`endif

  `FZ_DUT #(
      .NUM_PORTS(NUM_PORTS),
      .USE_TC(USE_TC),
      .USE_P2P(USE_P2P),
      .USE_IPV6(USE_IPV6)
      `FZ_DRAIN_OVERRIDE
  ) dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_pcs_rx(pcs_rx),
    .o_mac_rx(mac_rx),
    .i_mac_tx(mac_tx),
    .o_pcs_tx(pcs_tx),
    .i_cpu_in_tvalid(cpu_in_tvalid),
    .o_cpu_in_tready(cpu_in_tready),
    .i_cpu_in_tdata(cpu_in_tdata),
    .i_cpu_in_tkeep(cpu_in_tkeep),
    .i_cpu_in_tlast(cpu_in_tlast),
    .i_cpu_in_tuser(cpu_in_tuser),
    .o_cpu_out_tvalid(cpu_out_tvalid),
    .i_cpu_out_tready(cpu_out_tready),
    .o_cpu_out_tdata(cpu_out_tdata),
    .o_cpu_out_tkeep(cpu_out_tkeep),
    .o_cpu_out_tlast(cpu_out_tlast),
    .o_cpu_out_tuser(cpu_out_tuser),
    .i_axil_awvalid(axil_req.awvalid),
    .o_axil_awready(axil_awready),
    .i_axil_awaddr(axil_req.awaddr),
    .i_axil_awprot(3'd0),
    .i_axil_wvalid(axil_req.wvalid),
    .o_axil_wready(axil_wready),
    .i_axil_wdata(axil_req.wdata),
    .i_axil_wstrb(axil_req.wstrb),
    .o_axil_bvalid(axil_bvalid),
    .i_axil_bready(axil_req.bready),
    .o_axil_bresp(axil_bresp),
    .i_axil_arvalid(axil_req.arvalid),
    .o_axil_arready(axil_arready),
    .i_axil_araddr(axil_req.araddr),
    .i_axil_arprot(3'd0),
    .o_axil_rvalid(axil_rvalid),
    .i_axil_rready(axil_req.rready),
    .o_axil_rdata(axil_rdata),
    .o_axil_rresp(axil_rresp),
    .o_irq(irq),
    .i_pps(pps_in),
    .i_event(event_in),
    .o_pps(pps_out)
  );

`undef FZ_DRAIN_OVERRIDE
