  import fz_pkg::*;
  import fz_frame_pkg::*;
  import fz_env_pkg::*;
  import fz_tb_util_pkg::*;
  import fz_top_env_pkg::*;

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

  // Post-reset drain window in cycles. A test of the window defines FZ_DEFAULT_DRAIN, so that a build
  // of its own leaves the block at its default length and the testbench expects the registers
  // chapter's 2^19. The shared build holds one block, with the short window.
`ifdef FZ_SHARED_DUT
  parameter int RESET_DRAIN_CYCLES = SHORT_RESET_DRAIN;
`elsif FZ_DEFAULT_DRAIN
  localparam int RESET_DRAIN_CYCLES = DEFAULT_RESET_DRAIN;
`else
  parameter int RESET_DRAIN_CYCLES = SHORT_RESET_DRAIN;
`endif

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

  `include "fz_tb_signals.svh"

`ifndef FZ_SHARED_DUT
  `include "fz_tb_block.svh"
`else
  // a shared build holds one block, in tb_shared, which takes its inputs from the test module that runs
  assign mac_rx = tb_shared.mac_rx;
  assign pcs_tx = tb_shared.pcs_tx;
  assign cpu_in_tready = tb_shared.cpu_in_tready;
  assign cpu_out_tvalid = tb_shared.cpu_out_tvalid;
  assign cpu_out_tdata = tb_shared.cpu_out_tdata;
  assign cpu_out_tkeep = tb_shared.cpu_out_tkeep;
  assign cpu_out_tlast = tb_shared.cpu_out_tlast;
  assign cpu_out_tuser = tb_shared.cpu_out_tuser;
  assign axil_awready = tb_shared.axil_awready;
  assign axil_wready = tb_shared.axil_wready;
  assign axil_bvalid = tb_shared.axil_bvalid;
  assign axil_bresp = tb_shared.axil_bresp;
  assign axil_arready = tb_shared.axil_arready;
  assign axil_rvalid = tb_shared.axil_rvalid;
  assign axil_rdata = tb_shared.axil_rdata;
  assign axil_rresp = tb_shared.axil_rresp;
  assign irq = tb_shared.irq;
  assign pps_out = tb_shared.pps_out;
`endif

  // The register port is held to the AXI4-Lite rules on both sides from the first edge. The
  // simulator takes an unknown valid as low without a word, so a request left unset is caught here.
  fz_axil_checker axil_checker = new("register port");

  always @(posedge clk) begin
    fz_axil_rsp_t axil_rsp;
    axil_rsp.awready = axil_awready;
    axil_rsp.wready = axil_wready;
    axil_rsp.bvalid = axil_bvalid;
    axil_rsp.bresp = axil_bresp;
    axil_rsp.arready = axil_arready;
    axil_rsp.rvalid = axil_rvalid;
    axil_rsp.rdata = axil_rdata;
    axil_rsp.rresp = axil_rresp;
    axil_checker.sample(rst_n, axil_req, axil_rsp);
  end

  final if (axil_checker.edges != 0) axil_checker.report();

  fz_top_env env;
  fz_cover_pkg::fz_cover cover_points;
  bit env_running;
  fz_time_bus_t time_bus_probe;
  logic [NUM_DOMAINS-1:0] phase_change_probe;

  // the time bus and the phase change pulses are read where the time unit drives them
`ifndef FZ_NO_TIME_BUS
  assign time_bus_probe = dut.u_phc.o_time_bus;
  assign phase_change_probe = dut.u_phc.o_phase_change;
`else
  assign time_bus_probe = '0;
  assign phase_change_probe = '0;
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
      ins = env.tick(outs, time_bus_probe, 1'b1, phase_change_probe);
      if (cover_points != null)
        cover_points.step(outs, time_bus_probe, rst_n, cpu_in_tvalid && cpu_in_tready, cpu_in_tlast, cpu_in_tuser,
                          cpu_out_tvalid, cpu_out_tready, cpu_out_tlast, pps_in);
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
  event harness_never;

  // the cover points are made in a process of their own, which leaves the random draws of the
  // test's processes as they were
  initial begin
    wait (env_running);
    cover_points = new(env, outdir);
  end

  final if (cover_points != null) cover_points.close();

  // a task, so that a module of a shared build that does not run can stop here for good
  task automatic harness_setup(string name);
    string simulator = "sim";
`ifdef VERILATOR
    simulator = "verilator";
`endif
    seed = 1;
    axil_checker.name = name;
    void'($value$plusargs("seed=%d", seed));
    // a build other than the default one writes to a folder of its own, so one test on two builds
    // never shares its output files
    if (NUM_PORTS != 8) simulator = $sformatf("%s/ports%0d", simulator, NUM_PORTS);
    if (!USE_TC || !USE_P2P || !USE_IPV6)
      simulator = $sformatf("%s/options%0d%0d%0d", simulator, USE_TC, USE_P2P, USE_IPV6);
    if (!$value$plusargs("outdir=%s", outdir)) outdir = $sformatf("build/top/%s/%s.seed%0d", simulator, name, seed);
    if (harness_selected()) void'($system({"mkdir -p ", outdir}));
    void'($urandom(seed));
    if (!harness_selected()) begin
      env = new(name, outdir, 1);
      @(harness_never);
    end
`ifdef FZ_SHARED_DUT
    if (NUM_PORTS != tb_shared.NUM_PORTS || USE_TC != tb_shared.USE_TC || USE_P2P != tb_shared.USE_P2P ||
        USE_IPV6 != tb_shared.USE_IPV6 || RESET_DRAIN_CYCLES != tb_shared.RESET_DRAIN_CYCLES)
      $fatal(1, "%s: build options differ from those of the shared build", name);
`endif
    fz_model_pkg::fz_build::num_ports = NUM_PORTS;
    fz_model_pkg::fz_build::use_tc = USE_TC;
    fz_model_pkg::fz_build::use_p2p = USE_P2P;
    fz_model_pkg::fz_build::use_ipv6 = USE_IPV6;
    env = new(name, outdir);
    env.reset_drain_cycles = RESET_DRAIN_CYCLES;
`ifndef FZ_NO_TIME_BUS
    env.check_time = 1;
`endif
    env_running = 1;
  endtask

  // waits for a number of clock edges, with a watchdog on the total
  longint unsigned watchdog_edges = 2_000_000;

  task automatic run_edges(longint unsigned count);
    repeat (count) begin
      @(posedge clk);
      if (env.edge_count > watchdog_edges)
        $fatal(1, "%s: watchdog at edge %0d", env.name, env.edge_count);
    end
  endtask

  // runs on to 1,000 cycles past the post-reset drain window, or not at all once that is behind
  task automatic wait_reset_drain();
    longint signed cycle = env.cycle_of(env.edge_count);
    if (cycle < RESET_DRAIN_CYCLES + 1_000) run_edges(RESET_DRAIN_CYCLES + 1_000 - cycle);
  endtask

  // Cycles from a frame's start on the shim's input to the cycle in which the shim reads the drain
  // windows for it. That is when its walker pulses o_type_valid, in the cycle after the word that
  // completes PTP octets 4 to 7. Octet 7 lies ptp_offset + 7 octets past the destination address,
  // behind eight octets of start and preamble.
  function automatic int drain_read_delay(int ptp_offset);
    return (8 + ptp_offset + 7) / 4 + 1;
  endfunction

  // whether the post-reset window spoils a frame whose start entered the shim at start_edge
  function automatic bit reset_drain_for(longint unsigned start_edge, int ptp_offset);
    return env.cycle_of(start_edge) + drain_read_delay(ptp_offset) < RESET_DRAIN_CYCLES;
  endfunction

  task automatic run_until_idle(longint unsigned limit);
    longint unsigned start = env.edge_count;
    while (!env.inputs_idle()) begin
      @(posedge clk);
      if (env.edge_count - start > limit || env.edge_count > watchdog_edges)
        $fatal(1, "%s: watchdog, inputs still busy at edge %0d", env.name, env.edge_count);
    end
  endtask
