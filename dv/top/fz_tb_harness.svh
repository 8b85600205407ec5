  import fz_pkg::*;
  import fz_frame_pkg::*;
  import fz_env_pkg::*;
  import fz_tb_util_pkg::*;
  import fz_top_env_pkg::*;

`ifndef FZ_DUT
`define FZ_DUT fz_top
`endif

  // build of the block: a test defines these macros before the include, or a file list
  // overrides the parameters with -G as rtl/fz_lean.f does
`ifndef FZ_NUM_PORTS
`define FZ_NUM_PORTS 8
`endif
`ifndef FZ_USE_TC
`define FZ_USE_TC 1
`endif
`ifndef FZ_USE_P2P
`define FZ_USE_P2P 1
`endif
`ifndef FZ_USE_IPV6
`define FZ_USE_IPV6 1
`endif

  parameter int NUM_PORTS = `FZ_NUM_PORTS;
  parameter bit USE_TC = `FZ_USE_TC;
  parameter bit USE_P2P = `FZ_USE_P2P;
  parameter bit USE_IPV6 = `FZ_USE_IPV6;

  // the next test module in the same compilation starts from the defaults again
`undef FZ_NUM_PORTS
`undef FZ_USE_TC
`undef FZ_USE_P2P
`undef FZ_USE_IPV6

  // several test modules can share one build, and +test=NAME picks the one that runs;
  // the others keep their clock still and stop in harness_setup
  function automatic bit harness_selected();
    string chosen;
    string path = $sformatf("%m");
    int dots[$];
    if (!$value$plusargs("test=%s", chosen)) return 1;
    for (int i = 0; i < path.len(); i++) if (path[i] == ".") dots.push_back(i);
    // %m inside a function ends in the function's own name
    if (dots.size() == 0) return 0;
    if (dots.size() == 1) return path.substr(0, dots[0] - 1) == chosen;
    return path.substr(dots[dots.size()-2] + 1, dots[dots.size()-1] - 1) == chosen;
  endfunction

  logic clk = 1'b0;
  initial if (harness_selected()) forever #1.6 clk = ~clk;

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

  `FZ_DUT #(
      .NUM_PORTS(NUM_PORTS),
      .USE_TC(USE_TC),
      .USE_P2P(USE_P2P),
      .USE_IPV6(USE_IPV6)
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

  fz_top_env env;
  bit env_running;
  fz_time_bus_t time_bus_probe;

  // the time bus is read where the time unit drives it
`ifndef FZ_NO_TIME_BUS
  assign time_bus_probe = dut.u_phc.o_time_bus;
`else
  assign time_bus_probe = '0;
`endif

  initial begin
    rst_n = 1'b0;
    pcs_rx = '{default: XGMII_IDLE_WORD};
    mac_tx = '{default: XGMII_IDLE_WORD};
    cpu_in_tvalid = 1'b0;
    cpu_in_tdata = '0;
    cpu_in_tkeep = '0;
    cpu_in_tlast = 1'b0;
    cpu_in_tuser = '0;
    cpu_out_tready = 1'b0;
    axil_req = '0;
    pps_in = 1'b0;
    event_in = '0;
  end

  always @(posedge clk) begin
    if (env_running) begin
      fz_top_out_t outs;
      fz_top_in_t ins;
      for (int p = 0; p < NUM_PORTS; p++) begin
        outs.mac_rx[p] = mac_rx[p];
        outs.pcs_tx[p] = pcs_tx[p];
      end
      outs.cpu_in_ready = cpu_in_tready;
      outs.cpu_out.valid = cpu_out_tvalid;
      outs.cpu_out.data = cpu_out_tdata;
      outs.cpu_out.keep = cpu_out_tkeep;
      outs.cpu_out.last = cpu_out_tlast;
      outs.cpu_out.user = cpu_out_tuser;
      outs.axil.awready = axil_awready;
      outs.axil.wready = axil_wready;
      outs.axil.bvalid = axil_bvalid;
      outs.axil.bresp = axil_bresp;
      outs.axil.arready = axil_arready;
      outs.axil.rvalid = axil_rvalid;
      outs.axil.rdata = axil_rdata;
      outs.axil.rresp = axil_rresp;
      outs.irq = irq;
      outs.pps = pps_out;
      ins = env.tick(outs, time_bus_probe, 1'b1);
      rst_n <= ins.rst_n;
      for (int p = 0; p < NUM_PORTS; p++) begin
        pcs_rx[p] <= ins.pcs_rx[p];
        mac_tx[p] <= ins.mac_tx[p];
      end
      cpu_in_tvalid <= ins.cpu_in.valid;
      cpu_in_tdata <= ins.cpu_in.data;
      cpu_in_tkeep <= ins.cpu_in.keep;
      cpu_in_tlast <= ins.cpu_in.last;
      cpu_in_tuser <= ins.cpu_in.user;
      cpu_out_tready <= ins.cpu_out_ready;
      axil_req <= ins.axil;
      pps_in <= ins.pps;
      event_in <= ins.event_in;
    end
  end

  string outdir;
  int seed;

  function automatic void harness_setup(string name);
    string simulator = "sim";
`ifdef VERILATOR
    simulator = "verilator";
`endif
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("outdir=%s", outdir)) outdir = $sformatf("build/top/%s/%s.seed%0d", simulator, name, seed);
    if (harness_selected()) void'($system({"mkdir -p ", outdir}));
    void'($urandom(seed));
    if (!harness_selected()) begin
      // another module of a shared build runs; this one stops at its first wait
      process self = process::self();
      env = new(name, outdir, 1);
      self.kill();
      return;
    end
    fz_model_pkg::fz_build::num_ports = NUM_PORTS;
    fz_model_pkg::fz_build::use_tc = USE_TC;
    fz_model_pkg::fz_build::use_p2p = USE_P2P;
    fz_model_pkg::fz_build::use_ipv6 = USE_IPV6;
    env = new(name, outdir);
`ifndef FZ_NO_TIME_BUS
    env.check_time = 1;
`endif
    env_running = 1;
  endfunction

  // waits for a number of clock edges, with a watchdog on the total
  longint unsigned watchdog_edges = 2_000_000;

  task automatic run_edges(longint unsigned count);
    repeat (count) begin
      @(posedge clk);
      if (env.edge_count > watchdog_edges)
        $fatal(1, "%s: watchdog at edge %0d", env.name, env.edge_count);
    end
  endtask

  task automatic run_until_idle(longint unsigned limit);
    longint unsigned start = env.edge_count;
    while (!env.inputs_idle()) begin
      @(posedge clk);
      if (env.edge_count - start > limit || env.edge_count > watchdog_edges)
        $fatal(1, "%s: watchdog, inputs still busy at edge %0d", env.name, env.edge_count);
    end
  endtask
