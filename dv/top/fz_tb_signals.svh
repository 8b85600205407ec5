  // signals between the testbench and the block
  logic rst_n;
  fz_xgmii_t [NUM_PORTS-1:0] pcs_rx;
  fz_xgmii_t [NUM_PORTS-1:0] mac_rx;
  fz_xgmii_t [NUM_PORTS-1:0] mac_tx;
  fz_xgmii_t [NUM_PORTS-1:0] pcs_tx;
  logic cpu_in_tvalid;
  logic cpu_in_tready;
  logic [63:0] cpu_in_tdata;
  logic [7:0] cpu_in_tkeep;
  logic cpu_in_tlast;
  logic [3:0] cpu_in_tuser;
  logic cpu_out_tvalid;
  logic cpu_out_tready;
  logic [63:0] cpu_out_tdata;
  logic [7:0] cpu_out_tkeep;
  logic cpu_out_tlast;
  logic [3:0] cpu_out_tuser;
  fz_axil_req_t axil_req;
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic [1:0] axil_bresp;
  logic axil_arready;
  logic axil_rvalid;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic irq;
  logic pps_in;
  logic [1:0] event_in;
  logic [NUM_DOMAINS-1:0] pps_out;

  // inputs of the shared build's block, taken from the test module that runs
`define FZ_DRIVE_FROM(test) \
  clk = test.clk; \
  rst_n = test.rst_n; \
  pcs_rx = test.pcs_rx; \
  mac_tx = test.mac_tx; \
  cpu_in_tvalid = test.cpu_in_tvalid; \
  cpu_in_tdata = test.cpu_in_tdata; \
  cpu_in_tkeep = test.cpu_in_tkeep; \
  cpu_in_tlast = test.cpu_in_tlast; \
  cpu_in_tuser = test.cpu_in_tuser; \
  cpu_out_tready = test.cpu_out_tready; \
  axil_req = test.axil_req; \
  pps_in = test.pps_in; \
  event_in = test.event_in;
