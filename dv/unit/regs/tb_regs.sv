module tb_regs;
  import fz_pkg::*;

  parameter int NUM_PORTS = 8;
  parameter bit USE_TC = 1'b1;
  parameter bit USE_P2P = 1'b1;
  parameter bit USE_IPV6 = 1'b1;

  localparam int WATCHDOG = 2_000_000;
  localparam int POST_RESET_DRAIN = 1 << 19;
  localparam int PORT_COUNT = 29;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // addresses as the register chapter gives them
  localparam int A_ID = 'h0000;
  localparam int A_BUILD = 'h0004;
  localparam int A_CONTROL = 'h0008;
  localparam int A_DRAIN_STATUS = 'h000C;
  localparam int A_IRQ_STATUS = 'h0010;
  localparam int A_IRQ_ENABLE = 'h0014;
  localparam int A_IRQ_PENDING = 'h0018;
  localparam int A_DRAIN_CYCLES = 'h002C;
  localparam int A_TB_COMMAND = 'h0040;
  localparam int A_TB_STATUS = 'h0044;
  localparam int A_SNAP_FREE = 'h0050;
  localparam int A_SNAP_COUNT = 'h0060;
  localparam int A_SWQ_DATA = 'h0080;
  localparam int A_SWQ_STATUS = 'h0084;
  localparam int A_SW_TS = 'h0090;
  localparam int A_INPUT_TS = 'h0140;
  localparam int SW_TS_LAST = 10;
  localparam int INPUT_TS_LAST = 20;
  localparam int TB_EPOCH_LO = 'h34;
  localparam int TB_EPOCH_HI = 'h38;
  localparam int A_SWTX_SEND = 'h0100;
  localparam int A_SWTX_STATUS = 'h0104;
  localparam int A_TB = 'h0400;
  localparam int A_PORT = 'h0800;
  localparam int A_CTX = 'h0C00;
  localparam int A_PORT_COUNTER = 'h1000;
  localparam int A_GLOBAL_COUNTER = 'h1400;
  localparam int A_STORE_STATUS = 'h1480;
  localparam int A_SWTX = 'h8000;

  logic clk;
  logic rst_n;
  int seed;
  int cycle;
  int checks;

  // bus
  logic awvalid;
  logic awready;
  logic [15:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // unit side
  fz_cfg_t cfg;
  fz_drain_t drain;
  fz_tb_cmd_t sw_cmd;
  fz_tb_shadow_t [NUM_DOMAINS-1:0] shadow;
  fz_snapshot_t snapshot;
  fz_time_bus_t time_bus;
  fz_servo_status_t servo_status;
  fz_port_events_t [NUM_PORTS-1:0] port_events;
  logic [NUM_PORTS-1:0] link_delay_valid;
  logic [NUM_PORTS-1:0] link_delay_saturated;
  fz_link_delay_t [NUM_PORTS-1:0] link_delay;
  fz_result_count_t [NUM_PORTS-1:0] link_count;
  fz_global_events_t global_events;
  fz_ts_occupancy_t [NUM_PORTS-1:0] store_occupancy;
  logic swq_valid;
  logic swq_ready;
  logic [31:0] swq_data;
  logic sw_ts_valid;
  logic sw_ts_ready;
  fz_ts_sw_t sw_ts;
  logic input_ts_valid;
  logic input_ts_ready;
  fz_input_ts_t input_ts;
  logic swtx_write;
  logic [7:0] swtx_addr;
  logic [31:0] swtx_data;
  logic swtx_send_valid;
  logic swtx_send_ready;
  logic swtx_send_buffer;
  logic [9:0] swtx_send_length;
  fz_port_t swtx_send_port;
  logic [1:0] swtx_busy;

  fz_regs #(
      .NUM_PORTS(NUM_PORTS),
      .USE_TC   (USE_TC),
      .USE_P2P  (USE_P2P),
      .USE_IPV6 (USE_IPV6)
  ) u_regs (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_axil_awvalid    (awvalid),
      .o_axil_awready    (awready),
      .i_axil_awaddr     (awaddr),
      .i_axil_awprot     (3'b000),
      .i_axil_wvalid     (wvalid),
      .o_axil_wready     (wready),
      .i_axil_wdata      (wdata),
      .i_axil_wstrb      (wstrb),
      .o_axil_bvalid     (bvalid),
      .i_axil_bready     (bready),
      .o_axil_bresp      (bresp),
      .i_axil_arvalid    (arvalid),
      .o_axil_arready    (arready),
      .i_axil_araddr     (araddr),
      .i_axil_arprot     (3'b000),
      .o_axil_rvalid     (rvalid),
      .i_axil_rready     (rready),
      .o_axil_rdata      (rdata),
      .o_axil_rresp      (rresp),
      .o_irq             (irq),
      .o_cfg             (cfg),
      .o_drain           (drain),
      .o_sw_cmd          (sw_cmd),
      .o_shadow          (shadow),
      .i_snapshot        (snapshot),
      .i_time_bus        (time_bus),
      .i_servo_status    (servo_status),
      .i_port_events     (port_events),
      .i_link_delay_valid(link_delay_valid),
      .i_link_saturated  (link_delay_saturated),
      .i_link_delay      (link_delay),
      .i_link_count      (link_count),
      .i_global_events   (global_events),
      .i_store_occupancy (store_occupancy),
      .i_swq_valid       (swq_valid),
      .o_swq_ready       (swq_ready),
      .i_swq_data        (swq_data),
      .i_sw_ts_valid     (sw_ts_valid),
      .o_sw_ts_ready     (sw_ts_ready),
      .i_sw_ts           (sw_ts),
      .i_input_ts_valid  (input_ts_valid),
      .o_input_ts_ready  (input_ts_ready),
      .i_input_ts        (input_ts),
      .o_swtx_write      (swtx_write),
      .o_swtx_addr       (swtx_addr),
      .o_swtx_data       (swtx_data),
      .o_swtx_send_valid (swtx_send_valid),
      .i_swtx_send_ready (swtx_send_ready),
      .o_swtx_send_buffer(swtx_send_buffer),
      .o_swtx_send_length(swtx_send_length),
      .o_swtx_send_port  (swtx_send_port),
      .i_swtx_busy       (swtx_busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_regs: watchdog expired");
  end

  int errors;

  function automatic void fail(input string message);
    $error("tb_regs: %s", message);
    errors++;
    if (errors >= 20) $fatal(1, "tb_regs: too many errors");
  endfunction

  function automatic void check32(input string what, input logic [31:0] actual,
                                  input logic [31:0] expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s: read %h, expected %h", what, actual, expected));
  endfunction

  // register model: value and writable bits of every read-write register
  int unsigned model[int];
  int unsigned writable[int];

  function automatic void add_rw(input int address, input int unsigned reset_value,
                                 input int unsigned mask);
    model[address] = reset_value;
    writable[address] = mask;
  endfunction

  function automatic void build_model();
    model.delete();
    writable.delete();
    add_rw('h20, 0, 32'hFFFF_FFFF);
    add_rw('h24, 0, 32'hFFFF_FFFF);
    add_rw('h28, 32'h000A_7A12, 32'h000F_FFFF);
    add_rw('h2C, 32'h0008_0000, 32'hFFFF_FFFF);
    add_rw('h30, 32'h0008_0000, 32'hFFFF_FFFF);
    add_rw('h34, 32'h0000_0400, 32'h0000_FF07);
    add_rw('h38, 100_000, 32'h3FFF_FFFF);
    add_rw('h3C, 0, 32'hFFFF_FFFF);
    add_rw(A_IRQ_ENABLE, 0, 32'h0FFF_FFFF);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      int base = A_TB + 'h80 * tb;
      add_rw(base + 'h00, tb, 32'h0000_01FF);
      add_rw(base + 'h04, 0, USE_TC ? 32'h3 : 32'h0);
      add_rw(base + 'h08, 32'h000C_2000, 32'h001F_7F73);
      add_rw(base + 'h0C, 32'h2824_08F6, 32'hFFFF_FFFF);
      add_rw(base + 'h10, 1000, 32'hFFFF_FFFF);
      add_rw(base + 'h14, 5000, 32'hFFFF_FFFF);
      add_rw(base + 'h18, 1000, 32'hFFFF_FFFF);
      add_rw(base + 'h1C, 50, 32'h0000_FFFF);
      add_rw(base + 'h20, 65536, 32'hFFFF_FFFF);
      add_rw(base + 'h24, 32'h1000_0000, 32'h7FFF_FFFF);
      add_rw(base + 'h28, 0, 32'h1);
      add_rw(base + 'h2C, 0, 32'h3FFF_FFFF);
      add_rw(base + 'h30, 31_250_000, 32'hFFFF_FFFF);
      add_rw(base + 'h40, 0, 32'h0000_FFFF);
      add_rw(base + 'h44, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h48, 0, 32'h3FFF_FFFF);
      add_rw(base + 'h4C, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h50, 0, 32'h8000_FFFF);
      add_rw(base + 'h54, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h58, 0, 32'h3FFF_FFFF);
      add_rw(base + 'h5C, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h60, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h64, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h68, 0, 32'hFFFF_FFFF);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      int base = A_PORT + 'h80 * port;
      int unsigned ipv6 = USE_IPV6 ? 32'hFFFF_FFFF : 32'h0;
      add_rw(base + 'h00, 0, USE_P2P ? 32'hF : 32'h3);
      add_rw(base + 'h04, 312_500_000, 32'hFFFF_FFFF);
      add_rw(base + 'h08, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h0C, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h10, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h14, 32'h1000_0C35, 32'hFFFF_FFFF);
      add_rw(base + 'h18, 32'h0001_0001, 32'h00FF_03FF);
      add_rw(base + 'h1C, 32'h8100_0000, 32'hFFFF_FFFF);
      add_rw(base + 'h20, 0, 32'h0000_FFFF);
      add_rw(base + 'h24, 0, 32'h0000_FFFF);
      add_rw(base + 'h28, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h2C, 32'h0000_011B, 32'h0000_FFFF);
      add_rw(base + 'h30, 32'h1900_0000, 32'hFFFF_FFFF);
      add_rw(base + 'h34, 32'h0000_0180, 32'h0000_FFFF);
      add_rw(base + 'h38, 32'hC200_000E, 32'hFFFF_FFFF);
      add_rw(base + 'h3C, 0, 32'hFFFF_FFFF);
      add_rw(base + 'h40, 32'hE000_0181, 32'hFFFF_FFFF);
      add_rw(base + 'h44, 32'hE000_006B, 32'hFFFF_FFFF);
      for (int word = 0; word < 4; word++) add_rw(base + 'h48 + 4 * word, 0, ipv6);
      add_rw(base + 'h58, USE_IPV6 ? 32'hFF0E_0000 : 0, ipv6);
      add_rw(base + 'h5C, 0, ipv6);
      add_rw(base + 'h60, 0, ipv6);
      add_rw(base + 'h64, USE_IPV6 ? 32'h0000_0181 : 0, ipv6);
      add_rw(base + 'h68, USE_IPV6 ? 32'hFF02_0000 : 0, ipv6);
      add_rw(base + 'h6C, 0, ipv6);
      add_rw(base + 'h70, 0, ipv6);
      add_rw(base + 'h74, USE_IPV6 ? 32'h0000_006B : 0, ipv6);
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        int ctx = A_CTX + 'h20 * (4 * port + tb);
        add_rw(ctx + 'h00, 0, 32'h3);
        add_rw(ctx + 'h04, 32'h0400_FD00, 32'h0FFF_FF01);
        add_rw(ctx + 'h08, 39_062_500, 32'hFFFF_FFFF);
        add_rw(ctx + 'h0C, 0, 32'hFFFF_FFFF);
        add_rw(ctx + 'h10, 312_500_000, 32'hFFFF_FFFF);
        add_rw(ctx + 'h14, 0, 32'hFFFF_FFFF);
        add_rw(ctx + 'h18, 0, 32'hFFFF_FFFF);
        add_rw(ctx + 'h1C, 0, 32'h0000_FFFF);
      end
    end
  endfunction

  function automatic int unsigned m(input int address);
    return model[address];
  endfunction

  // configuration as the register chapter places the fields
  function automatic fz_cfg_t expected_cfg();
    fz_cfg_t value;
    value = fz_cfg_t'(0);
    value.global_cfg.clock_id = {m('h20), m('h24)};
    value.global_cfg.age_tick = m('h28) & 16'hFFFF;
    value.global_cfg.age_limit = 4'(m('h28) >> 16);
    value.global_cfg.drain_cycles = m('h2C);
    value.global_cfg.follow_up_timeout = m('h30);
    value.global_cfg.pps_in_enable = m('h34) & 1;
    value.global_cfg.event_enable = 2'(m('h34) >> 1);
    value.global_cfg.pps_filter = 8'(m('h34) >> 8);
    value.global_cfg.pps_window = 30'(m('h38));
    value.global_cfg.pps_in_delay = m('h3C);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      int base = A_TB + 'h80 * tb;
      value.tb[tb].domain = 8'(m(base));
      value.tb[tb].map_valid = (m(base) >> 8) & 1;
      value.tb[tb].tc_mode = fz_tc_mode_e'(m(base + 'h04) & 3);
      value.tb[tb].servo_enable = m(base + 'h08) & 1;
      value.tb[tb].source_pps = (m(base + 'h08) >> 1) & 1;
      value.tb[tb].source_port = 3'(m(base + 'h08) >> 4);
      value.tb[tb].servo.window = 7'(m(base + 'h08) >> 8);
      value.tb[tb].servo.interval_log2 = 5'(m(base + 'h08) >> 16);
      value.tb[tb].servo.kp = 16'(m(base + 'h0C));
      value.tb[tb].servo.ki = 16'(m(base + 'h0C) >> 16);
      value.tb[tb].servo.gate = m(base + 'h10);
      value.tb[tb].servo.step_threshold = m(base + 'h14);
      value.tb[tb].servo.slew_threshold = m(base + 'h18);
      value.tb[tb].servo.lock_threshold = 16'(m(base + 'h1C));
      value.tb[tb].servo.holdover_timeout = m(base + 'h20);
      value.tb[tb].slew_bound = 31'(m(base + 'h24));
      value.tb[tb].pps_enable = m(base + 'h28) & 1;
      value.tb[tb].pps_compensation = 30'(m(base + 'h2C));
      value.tb[tb].pps_width = m(base + 'h30);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      int base = A_PORT + 'h80 * port;
      value.port[port].enable = m(base) & 1;
      value.port[port].sw_timestamps = (m(base) >> 1) & 1;
      value.port[port].peer_enable = (m(base) >> 2) & 1;
      value.port[port].peer_two_step = (m(base) >> 3) & 1;
      value.port[port].pdelay_interval = m(base + 'h04);
      value.port[port].rx_latency = m(base + 'h08);
      value.port[port].tx_latency = m(base + 'h0C);
      value.port[port].asymmetry = m(base + 'h10);
      value.port[port].rate_period = 24'(m(base + 'h14));
      value.port[port].rate_burst = 8'(m(base + 'h14) >> 24);
      value.port[port].template_hdr.encap = fz_encap_e'(m(base + 'h18) & 3);
      value.port[port].template_hdr.vlans = 2'(m(base + 'h18) >> 2);
      value.port[port].template_hdr.dscp = 6'(m(base + 'h18) >> 4);
      value.port[port].template_hdr.ttl = 8'(m(base + 'h18) >> 16);
      value.port[port].template_hdr.outer_tci = 16'(m(base + 'h1C));
      value.port[port].template_hdr.outer_tpid = 16'(m(base + 'h1C) >> 16);
      value.port[port].template_hdr.inner_tci = 16'(m(base + 'h20));
      value.port[port].template_hdr.src_mac = {16'(m(base + 'h24)), m(base + 'h28)};
      value.port[port].template_hdr.dst_mac = {16'(m(base + 'h2C)), m(base + 'h30)};
      value.port[port].template_hdr.dst_mac_peer = {16'(m(base + 'h34)), m(base + 'h38)};
      value.port[port].template_hdr.ipv4_src = m(base + 'h3C);
      value.port[port].template_hdr.ipv4_dst = m(base + 'h40);
      value.port[port].template_hdr.ipv4_dst_peer = m(base + 'h44);
      value.port[port].template_hdr.ipv6_src = {
        m(base + 'h48), m(base + 'h4C), m(base + 'h50), m(base + 'h54)
      };
      value.port[port].template_hdr.ipv6_dst = {
        m(base + 'h58), m(base + 'h5C), m(base + 'h60), m(base + 'h64)
      };
      value.port[port].template_hdr.ipv6_dst_peer = {
        m(base + 'h68), m(base + 'h6C), m(base + 'h70), m(base + 'h74)
      };
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        int ctx = A_CTX + 'h20 * (4 * port + tb);
        value.ctx[port][tb].role = fz_role_e'(m(ctx) & 3);
        value.ctx[port][tb].two_step = m(ctx + 'h04) & 1;
        value.ctx[port][tb].log_sync_interval = 8'(m(ctx + 'h04) >> 8);
        value.ctx[port][tb].log_delay_req_interval = 8'(m(ctx + 'h04) >> 16);
        value.ctx[port][tb].pending_limit = 4'(m(ctx + 'h04) >> 24);
        value.ctx[port][tb].sync_interval = m(ctx + 'h08);
        value.ctx[port][tb].sync_phase = m(ctx + 'h0C);
        value.ctx[port][tb].delay_req_interval = m(ctx + 'h10);
        value.ctx[port][tb].parent.clock_id = {m(ctx + 'h14), m(ctx + 'h18)};
        value.ctx[port][tb].parent.port_num = 16'(m(ctx + 'h1C));
      end
    end
    return value;
  endfunction

  function automatic fz_tb_shadow_t expected_shadow(input int tb);
    fz_tb_shadow_t value;
    int base = A_TB + 'h80 * tb;
    value.set_value.sec = {16'(m(base + 'h40)), m(base + 'h44)};
    value.set_value.ns = 30'(m(base + 'h48));
    value.set_value.frac = m(base + 'h4C);
    value.step_value.neg = m(base + 'h50) >> 31;
    value.step_value.sec = {16'(m(base + 'h50)), m(base + 'h54)};
    value.step_value.ns = 30'(m(base + 'h58));
    value.step_value.frac = m(base + 'h5C);
    value.rate_word = m(base + 'h60);
    value.slew_value = {m(base + 'h64), m(base + 'h68)};
    return value;
  endfunction

  task automatic check_cfg();
    fz_cfg_t expected;
    expected = expected_cfg();
    checks++;
    if (cfg.global_cfg !== expected.global_cfg) fail("global configuration differs from the map");
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      checks += 2;
      if (cfg.tb[tb] !== expected.tb[tb])
        fail($sformatf("time base %0d configuration differs", tb));
      if (shadow[tb] !== expected_shadow(tb)) fail($sformatf("time base %0d shadow differs", tb));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      checks++;
      if (cfg.port[port] !== expected.port[port])
        fail($sformatf("port %0d configuration differs", port));
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        checks++;
        if (cfg.ctx[port][tb] !== expected.ctx[port][tb]) begin
          fail($sformatf("context %0d.%0d configuration differs", port, tb));
        end
      end
    end
  endtask

  // bus tasks, address and data channels in random order
  int max_delay;
  int drain_tb_pending;
  int unsigned drain_length_pending;
  int drain_start[NUM_DOMAINS];
  longint drain_length[NUM_DOMAINS];
  logic counter_clear_pending;
  int unsigned counter_expected[$];
  logic [31:0] swq_expected[$];

  // valid is raised at a falling edge, and ready, which never depends on valid, is sampled there too,
  // so the handshake of the next rising edge is known without racing the design at that edge
  task automatic axi_write(input int address, input logic [31:0] data, input logic [3:0] strobe,
                           output logic [1:0] response);
    @(negedge clk);
    fork
      begin
        repeat ($urandom_range(0, max_delay)) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = 16'(address);
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 16'($urandom());
      end
      begin
        repeat ($urandom_range(0, max_delay)) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strobe;
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = $urandom();
      end
    join
    repeat ($urandom_range(0, max_delay)) @(negedge clk);
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    response = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input int address, output logic [31:0] data, output logic [1:0] response);
    @(negedge clk);
    repeat ($urandom_range(0, max_delay)) @(negedge clk);
    arvalid = 1'b1;
    araddr  = 16'(address);
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 16'($urandom());
    repeat ($urandom_range(0, max_delay)) @(negedge clk);
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    response = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_model(input int address, input logic [31:0] data, input logic [3:0] strobe);
    logic [ 1:0] response;
    logic [31:0] lanes;
    lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    // a write of a transparent mode or a role restarts the time base's drain window
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      if (USE_TC && address == A_TB + 'h80 * tb + 'h04) drain_tb_pending = tb;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (address == A_CTX + 'h20 * (4 * port + tb)) drain_tb_pending = tb;
      end
    end
    drain_length_pending = model['h2C];
    axi_write(address, data, strobe, response);
    checks++;
    if (response !== OKAY) fail($sformatf("write %h: response %b", address, response));
    if (model.exists(address)) begin
      model[address] = (model[address] & ~(lanes & writable[address]))
          | (data & lanes & writable[address]);
    end
  endtask

  task automatic read_expect(input int address, input logic [31:0] expected,
                             input logic [1:0] response_expected);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(address, data, response);
    checks++;
    if (response !== response_expected) fail($sformatf("read %h: response %b", address, response));
    check32($sformatf("read %h", address), data, expected);
  endtask

  task automatic check_all_rw();
    foreach (model[address]) read_expect(address, model[address], OKAY);
  endtask

  // sources and monitors
  logic rvalid_prev;
  logic bvalid_prev;
  int unsigned port_count[NUM_PORTS][PORT_COUNT];
  int unsigned global_count[11];
  int unsigned port_count_prev[NUM_PORTS][PORT_COUNT];
  int unsigned global_count_prev[11];
  int read_counter_index;
  int read_counter_port;
  int reset_release;
  logic events_on;

  function automatic logic [PORT_COUNT-1:0] port_pulses(input fz_port_events_t value);
    return {
      value.tx_edit_refused,
      value.rx_edit_refused,
      value.peer.body_discard,
      value.peer.foreign,
      value.peer.follow_up_duplicate,
      value.peer.follow_up_late,
      value.peer.follow_up_lost,
      value.peer.resp_duplicate,
      value.peer.resp_late,
      value.peer.resp_lost,
      value.tx_drained,
      value.tx_no_trailer,
      value.cpu_malformed,
      value.sw_queue_drop,
      value.sw_rate_drop,
      value.ts_aged,
      value.ts_overflow,
      value.ts_duplicate,
      value.rx_drop
    };
  endfunction

  function automatic logic [10:0] global_pulses(input fz_global_events_t value);
    return {
      value.delay_req_no_ts,
      value.sync_no_ts,
      value.event_rejected,
      value.pps_rejected,
      value.sw_ts_overflow,
      value.note_overflow,
      value.follow_up_timeout,
      value.ns_range_discard,
      value.identity_discard,
      value.epoch_discard,
      value.servo_cmd_dropped
    };
  endfunction

  // counter model: a read returns the count before the pulses of its execution cycle
  logic [PORT_COUNT-1:0] pulses;
  logic [10:0] global_pulse;
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (port_count[port, index]) port_count[port][index] = 0;
      foreach (global_count[index]) global_count[index] = 0;
      rvalid_prev <= 1'b0;
      bvalid_prev <= 1'b0;
    end else begin
      if (rvalid && !rvalid_prev && read_counter_index >= 0) begin
        counter_expected.push_back(
            read_counter_port >= 0 ?
            port_count_prev[read_counter_port][read_counter_index] : global_count_prev[read_counter_index]);
      end
      if (bvalid && !bvalid_prev && counter_clear_pending) begin
        foreach (port_count[port, index]) port_count[port][index] = 0;
        foreach (global_count[index]) global_count[index] = 0;
        counter_clear_pending = 1'b0;
      end
      port_count_prev   = port_count;
      global_count_prev = global_count;
      for (int port = 0; port < NUM_PORTS; port++) begin
        pulses = port_pulses(port_events[port]);
        for (int index = 0; index < PORT_COUNT; index++) port_count[port][index] += pulses[index];
      end
      global_pulse = global_pulses(global_events);
      for (int index = 0; index < 11; index++) global_count[index] += global_pulse[index];
      rvalid_prev <= rvalid;
      bvalid_prev <= bvalid;
    end
  end

  // drain windows
  logic drain_expected;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_release = -1;
      foreach (drain_start[tb]) drain_start[tb] = -1;
      checks++;
      if (drain.all !== 1'b1 && cycle > 1) fail("post-reset drain low in reset");
    end else begin
      if (reset_release < 0) reset_release = cycle;
      checks++;
      if (drain.all !== (cycle - reset_release < POST_RESET_DRAIN)) begin
        fail($sformatf(
             "post-reset drain %b, %0d cycles after reset", drain.all, cycle - reset_release));
      end
      if (bvalid && !bvalid_prev && drain_tb_pending >= 0) begin
        drain_start[drain_tb_pending] = cycle;
        drain_length[drain_tb_pending] = drain_length_pending;
        drain_tb_pending = -1;
      end
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        drain_expected = drain_start[tb] >= 0 && longint'(cycle - drain_start[tb]) < drain_length[tb];
        checks++;
        if (drain.tb[tb] !== drain_expected) begin
          fail($sformatf(
               "drain of time base %0d is %b, expected %b", tb, drain.tb[tb], drain_expected));
        end
      end
    end
  end

  // command strobe: one cycle, with the shadow values of the model
  fz_tb_cmd_t command_expected;
  int command_seen;
  always @(posedge clk) begin
    if (rst_n && sw_cmd !== '0) begin
      command_seen++;
      checks++;
      if (sw_cmd !== command_expected)
        fail($sformatf("command %h, expected %h", sw_cmd, command_expected));
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        checks++;
        if (shadow[tb] !== expected_shadow(tb)) fail($sformatf("shadow %0d at command", tb));
      end
    end
  end

  // software receive queue source
  logic [31:0] swq_source[$];
  always @(posedge clk) begin
    if (rst_n && swq_ready) begin
      swq_expected.push_back(swq_valid ? swq_data : 32'h0);
      if (swq_valid) void'(swq_source.pop_front());
    end
  end
  logic swq_gaps;
  always @(negedge clk) begin
    swq_valid = swq_source.size() != 0 && (!swq_gaps || $urandom_range(0, 3) != 0);
    swq_data  = swq_source.size() != 0 ? swq_source[0] : $urandom();
  end

  // timestamp record sources
  fz_ts_sw_t sw_ts_source[$];
  fz_ts_sw_t sw_ts_loaded[$];
  fz_input_ts_t input_ts_source[$];
  fz_input_ts_t input_ts_loaded[$];
  always @(posedge clk) begin
    if (rst_n && sw_ts_valid && sw_ts_ready) sw_ts_loaded.push_back(sw_ts_source.pop_front());
    if (rst_n && input_ts_valid && input_ts_ready)
      input_ts_loaded.push_back(input_ts_source.pop_front());
  end
  always @(negedge clk) begin
    sw_ts_valid = sw_ts_source.size() != 0;
    sw_ts = sw_ts_source.size() != 0 ? sw_ts_source[0] : fz_ts_sw_t'(0);
    input_ts_valid = input_ts_source.size() != 0;
    input_ts = input_ts_source.size() != 0 ? input_ts_source[0] : fz_input_ts_t'(0);
  end

  // transmit buffer writes and send requests
  logic [31:0] swtx_expected_data;
  int swtx_expected_addr;
  int swtx_writes;
  always @(posedge clk) begin
    if (rst_n && swtx_write) begin
      swtx_writes++;
      checks++;
      if (swtx_addr !== 8'(swtx_expected_addr) || swtx_data !== swtx_expected_data) begin
        fail($sformatf(
             "buffer write %h %h, expected %h %h",
             swtx_addr,
             swtx_data,
             swtx_expected_addr,
             swtx_expected_data
             ));
      end
    end
  end

  // event pulses, only while a phase turns them on
  always @(negedge clk) begin
    if (events_on) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_events[port] = fz_port_events_t'(PORT_COUNT'($urandom() & $urandom() & $urandom()));
      end
      global_events = fz_global_events_t'(11'($urandom() & $urandom() & $urandom()));
    end
  end

  // one $urandom per 32 bits from the bottom, the bits above the last word zero
  function automatic logic [383:0] random_words(input int words);
    logic [383:0] value = '0;
    for (int word = 0; word < words; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  function automatic fz_ts_sw_t random_sw_ts();
    fz_ts_sw_t value;
    value = random_words(9);
    value.entry.ts.ns = 30'($urandom_range(0, 999_999_999));
    return value;
  endfunction

  function automatic fz_input_ts_t random_input_ts();
    fz_input_ts_t value;
    value = random_words(12);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) value.epoch[tb] = {$urandom(), $urandom()};
    return value;
  endfunction

  function automatic logic [31:0] sw_ts_word(input fz_ts_sw_t value, input int word);
    case (word)
      0:
      return {
        1'b1,
        value.port,
        value.key.tx,
        value.key.event_type,
        value.key.tb,
        value.entry.epoch[1:0],
        value.entry.tc_edit,
        4'h0,
        value.key.sequence_id
      };
      1: return value.key.source.clock_id[63:32];
      2: return value.key.source.clock_id[31:0];
      3: return {value.key.source.port_num, value.entry.ts.sec[47:32]};
      4: return value.entry.ts.sec[31:0];
      5: return {2'b00, value.entry.ts.ns};
      6: return {16'h0, value.entry.ts.frac};
      7: return value.entry.epoch[63:32];
      8: return value.entry.epoch[31:0];
      9: return value.entry.count[63:32];
      default: return value.entry.count[31:0];
    endcase
  endfunction

  // the timestamps of the four time bases in words 1 to 12, their epochs in words 13 to 20
  function automatic logic [31:0] input_ts_word(input fz_input_ts_t value, input int word);
    int tb = (word - 1) / 3;
    if (word == 0) return {1'b1, 29'h0, value.source};
    if (word > 12) return (word - 13) % 2 ? value.epoch[(word-13)/2][31:0] :
        value.epoch[(word-13)/2][63:32];
    case ((word - 1) % 3)
      0: return {value.ts[tb].frac, value.ts[tb].sec[47:32]};
      1: return value.ts[tb].sec[31:0];
      default: return {2'b00, value.ts[tb].ns};
    endcase
  endfunction

  task automatic reset_block(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      checks++;
      if (awready || wready || arready || bvalid || rvalid || swq_ready || sw_ts_ready || input_ts_ready
          || swtx_send_valid || irq) begin
        fail("handshake open in reset");
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    build_model();
    sw_ts_loaded.delete();
    input_ts_loaded.delete();
    sw_ts_source.delete();
    input_ts_source.delete();
    swq_source.delete();
    swq_expected.delete();
    foreach (drain_length[tb]) drain_length[tb] = 0;
  endtask

  // test phases
  task automatic phase_reset_values();
    read_expect(A_ID, 32'h465A_0100, OKAY);
    read_expect(A_BUILD, {12'h0, 4'd4, 5'h0, USE_IPV6, USE_P2P, USE_TC, 8'(NUM_PORTS)}, OKAY);
    read_expect(A_CONTROL, 0, OKAY);
    read_expect(A_TB_COMMAND, 0, OKAY);
    read_expect(A_IRQ_STATUS, 0, OKAY);
    read_expect(A_SWTX_SEND, 0, OKAY);
    read_expect(A_SWTX_STATUS, 0, OKAY);
    read_expect(A_DRAIN_STATUS, 1, OKAY);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) read_expect(A_TB + 'h80 * tb + TB_EPOCH_HI, 0, OKAY);
    check_all_rw();
    check_cfg();
  endtask

  task automatic phase_unmapped();
    int addresses[$] = '{
        'h001C,
        'h004C,
        'h006C,
        'h0088,
        'h00BC,
        'h00F4,
        'h0108,
        'h0200,
        'h03FC,
        'h013C,
        'h0194,
        'h01FC,
        'h043C,
        'h046C,
        'h0600,
        'h07FC,
        'h1000 + 4 * PORT_COUNT,
        'h107C,
        'h142C,
        'h143C,
        'h2000,
        'h7FFC,
        'h8400,
        'hFFFC
    };
    logic [1:0] response;
    for (int address = 'h00C0; address <= 'h00F0; address += 4) addresses.push_back(address);
    if (NUM_PORTS < 8) begin
      addresses.push_back(A_PORT + 'h80 * NUM_PORTS);
      addresses.push_back(A_CTX + 'h80 * NUM_PORTS);
      addresses.push_back(A_PORT_COUNTER + 'h80 * NUM_PORTS);
    end
    foreach (addresses[index]) begin
      read_expect(addresses[index], 0, SLVERR);
      axi_write(addresses[index], $urandom(), 4'hF, response);
      checks++;
      if (response !== SLVERR) fail($sformatf("write %h: response %b", addresses[index], response));
    end
    check_all_rw();
  endtask

  // link delay flags of each port, zero without peer delay
  // link delay and its flags per port, zero without peer delay
  function automatic logic [31:0] peer_status(input int port);
    if (!USE_P2P) return 32'h0;
    return {
      link_delay[port][39:32],
      8'h0,
      link_count[port],
      6'h0,
      link_delay_saturated[port],
      link_delay_valid[port]
    };
  endfunction

  task automatic phase_peer_status();
    for (int round = 0; round < 6; round++) begin
      link_delay_valid = NUM_PORTS'($urandom());
      link_delay_saturated = NUM_PORTS'($urandom()) & link_delay_valid;
      if (round == 0) link_delay_saturated = link_delay_valid;
      for (int port = 0; port < NUM_PORTS; port++) begin
        link_delay[port] = {8'($urandom()), 32'($urandom())};
        link_count[port] = 8'($urandom());
      end
      if (round == 1) link_delay[0] = -LINK_DELAY_LIMIT;
      for (int port = 0; port < NUM_PORTS; port++) begin
        read_expect(A_PORT + 'h80 * port + 'h78, peer_status(port), OKAY);
        read_expect(A_PORT + 'h80 * port + 'h7C, USE_P2P ? link_delay[port][31:0] : 32'h0, OKAY);
      end
    end
    for (int offset = 'h78; offset <= 'h7C; offset += 4) begin
      logic [1:0] response;
      axi_write(A_PORT + offset, 32'hFFFF_FFFF, 4'hF, response);
      checks++;
      if (response !== OKAY)
        fail($sformatf("write to port offset %h: response %b", offset, response));
    end
    read_expect(A_PORT + 'h78, peer_status(0), OKAY);
    read_expect(A_PORT + 'h7C, USE_P2P ? link_delay[0][31:0] : 32'h0, OKAY);
    link_delay_valid = '0;
    link_delay_saturated = '0;
    link_delay = '0;
    link_count = '0;
  endtask

  // store occupancy per port, read-only, unmapped past the last port
  task automatic phase_store_status();
    logic [1:0] response;
    for (int round = 0; round < 4; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        store_occupancy[port] = (round == 0) ? 8'd64 : 8'($urandom_range(64, 0));
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        read_expect(A_STORE_STATUS + 4 * port, 32'(store_occupancy[port]), OKAY);
      end
    end
    axi_write(A_STORE_STATUS, 32'hFFFF_FFFF, 4'hF, response);
    checks++;
    if (response !== OKAY) fail($sformatf("write to STORE_OCCUPANCY: response %b", response));
    read_expect(A_STORE_STATUS, 32'(store_occupancy[0]), OKAY);
    for (
        int address = A_STORE_STATUS + 4 * NUM_PORTS; address <= A_STORE_STATUS + 'h3C; address += 4
    ) begin
      read_expect(address, 0, SLVERR);
      axi_write(address, $urandom(), 4'hF, response);
      checks++;
      if (response !== SLVERR) fail($sformatf("write %h: response %b", address, response));
    end
    store_occupancy = '0;
  endtask

  task automatic phase_random_access(input int count);
    int addresses[$];
    foreach (model[address]) addresses.push_back(address);
    repeat (count) begin
      int address = addresses[$urandom_range(0, addresses.size()-1)];
      logic [3:0] strobe = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hF;
      if ($urandom_range(0, 1)) begin
        write_model(address, $urandom(), strobe);
      end else begin
        read_expect(address, model[address], OKAY);
      end
    end
    check_cfg();
  endtask

  function automatic fz_tb_cmd_t command_of(input logic [31:0] bits);
    fz_tb_cmd_t value;
    value.set_time = bits[3:0];
    value.step = bits[7:4];
    value.rate = bits[11:8];
    value.slew = bits[15:12];
    value.snapshot = bits[16];
    return value;
  endfunction

  task automatic phase_commands();
    logic [1:0] response;
    for (int trial = 0; trial < 12; trial++) begin
      int tb = $urandom_range(0, NUM_DOMAINS - 1);
      logic [31:0] bits;
      for (int offset = 'h40; offset <= 'h68; offset += 4) begin
        if ($urandom_range(0, 1)) write_model(A_TB + 'h80 * tb + offset, $urandom(), 4'hF);
      end
      bits = $urandom() & 32'h0001_FFFF;
      if (trial == 0) bits = 32'h0001_FFFF;
      command_expected = command_of(bits);
      command_seen = 0;
      axi_write(A_TB_COMMAND, bits, 4'hF, response);
      repeat (3) @(posedge clk);
      checks++;
      if (command_seen != (bits[16:0] != 0))
        fail($sformatf("command seen %0d times", command_seen));
    end
    // only enabled lanes act
    command_expected = command_of(32'h0000_00F0);
    command_seen = 0;
    axi_write(A_TB_COMMAND, 32'h0001_FFF0, 4'b0001, response);
    repeat (3) @(posedge clk);
    checks++;
    if (command_seen != 1) fail("lane-masked command not seen once");
  endtask

  // TB_EPOCH_LO returns the low word and holds the high word of the same value for TB_EPOCH_HI, also
  // when the epoch carries into the high word between the two reads
  task automatic phase_epochs();
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      int base = A_TB + 'h80 * tb;
      fz_epoch_t earlier = {32'($urandom_range(0, 1 << 20)), 32'hFFFF_FFFF - 32'($urandom_range(0, 1))};
      fz_epoch_t later = earlier + 64'd2;
      read_expect(base + TB_EPOCH_HI, 0, OKAY);
      @(negedge clk);
      time_bus.epoch[tb] = earlier;
      read_expect(base + TB_EPOCH_LO, earlier[31:0], OKAY);
      @(negedge clk);
      time_bus.epoch[tb] = later;
      read_expect(base + TB_EPOCH_HI, earlier[63:32], OKAY);
      read_expect(base + TB_EPOCH_HI, earlier[63:32], OKAY);
      read_expect(base + TB_EPOCH_LO, later[31:0], OKAY);
      read_expect(base + TB_EPOCH_HI, later[63:32], OKAY);
      checks++;
      if (earlier[63:32] == later[63:32]) fail("epoch case without a carry");
    end
  endtask

  task automatic phase_snapshot();
    snapshot = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    time_bus = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    servo_status.locked = 4'($urandom());
    servo_status.holdover = 4'($urandom());
    @(negedge clk);
    read_expect(A_SNAP_FREE, {16'h0, snapshot.free_time.sec[47:32]}, OKAY);
    read_expect(A_SNAP_FREE + 4, snapshot.free_time.sec[31:0], OKAY);
    read_expect(A_SNAP_FREE + 8, {2'b00, snapshot.free_time.ns}, OKAY);
    read_expect(A_SNAP_FREE + 12, snapshot.free_time.frac, OKAY);
    read_expect(A_SNAP_COUNT, {16'h0, snapshot.count.ns[47:32]}, OKAY);
    read_expect(A_SNAP_COUNT + 4, snapshot.count.ns[31:0], OKAY);
    read_expect(A_SNAP_COUNT + 8, snapshot.count.frac, OKAY);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      int base = A_TB + 'h80 * tb;
      read_expect(base + 'h70, {16'h0, snapshot.dom[tb].sec[47:32]}, OKAY);
      read_expect(base + 'h74, snapshot.dom[tb].sec[31:0], OKAY);
      read_expect(base + 'h78, {2'b00, snapshot.dom[tb].ns}, OKAY);
      read_expect(base + 'h7C, snapshot.dom[tb].frac, OKAY);
    end
    read_expect(A_TB_STATUS, {
                16'h0,
                time_bus.epoch[3][1:0],
                time_bus.epoch[2][1:0],
                time_bus.epoch[1][1:0],
                time_bus.epoch[0][1:0],
                servo_status.holdover,
                servo_status.locked
                }, OKAY);
    phase_epochs();
    @(negedge clk);
    servo_status = '0;
    repeat (3) @(posedge clk);
  endtask

  task automatic read_counter(input int port, input int index);
    logic [31:0] data;
    logic [ 1:0] response;
    read_counter_port  = port;
    read_counter_index = index;
    axi_read(port >= 0 ? A_PORT_COUNTER + 'h80 * port + 4 * index : A_GLOBAL_COUNTER + 4 * index,
             data, response);
    read_counter_index = -1;
    checks++;
    if (response !== OKAY || counter_expected.size() != 1) fail("counter read");
    else check32($sformatf("counter %0d.%0d", port, index), data, counter_expected.pop_front());
    counter_expected.delete();
  endtask

  task automatic phase_counters();
    logic [1:0] response;
    events_on = 1'b1;
    repeat (300) @(posedge clk);
    // reads while counting
    repeat (60) begin
      if ($urandom_range(0, 3) == 0) read_counter(-1, $urandom_range(0, 10));
      else read_counter($urandom_range(0, NUM_PORTS - 1), $urandom_range(0, PORT_COUNT - 1));
    end
    // clear while counting
    counter_clear_pending = 1'b1;
    axi_write(A_CONTROL, 32'h1, 4'h1, response);
    repeat (20) begin
      if ($urandom_range(0, 3) == 0) read_counter(-1, $urandom_range(0, 10));
      else read_counter($urandom_range(0, NUM_PORTS - 1), $urandom_range(0, PORT_COUNT - 1));
    end
    events_on = 1'b0;
    @(negedge clk);
    port_events   = '0;
    global_events = '0;
    repeat (3) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < PORT_COUNT; index++) read_counter(port, index);
    end
    for (int index = 0; index < 11; index++) read_counter(-1, index);
  endtask

  task automatic phase_interrupts();
    logic [ 1:0] response;
    logic [31:0] expected;
    // every edge or event source once, then write one to clear
    write_model(A_IRQ_ENABLE, 32'h0FFF_FFFF, 4'hF);
    axi_write(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, response);
    read_expect(A_IRQ_STATUS, 0, OKAY);
    checks++;
    if (irq !== 1'b0) fail("interrupt without status");
    @(negedge clk);
    servo_status.locked = 4'b0101;
    servo_status.holdover = 4'b0011;
    servo_status.stepped = 4'b1000;
    global_events.servo_cmd_dropped = 1'b1;
    port_events[NUM_PORTS-1].ts_overflow = 1'b1;
    @(negedge clk);
    servo_status.stepped = 4'b0000;
    global_events = '0;
    port_events = '0;
    @(negedge clk);
    servo_status.locked = 4'b0100;
    repeat (3) @(posedge clk);
    expected = (32'b0101 << 12) | (32'b0001 << 16) | (32'b0011 << 20) | (32'b1000 << 24) | (1 << 6) | (1 << 4);
    read_expect(A_IRQ_STATUS, expected, OKAY);
    read_expect(A_IRQ_PENDING, expected, OKAY);
    checks++;
    if (irq !== 1'b1) fail("interrupt low with pending status");
    write_model(A_IRQ_ENABLE, 32'h0000_0010, 4'hF);
    repeat (2) @(posedge clk);
    checks++;
    if (irq !== 1'b1) fail("interrupt low with one enabled bit");
    axi_write(A_IRQ_STATUS, 32'h10, 4'h1, response);
    read_expect(A_IRQ_STATUS, expected & ~32'h10, OKAY);
    repeat (2) @(posedge clk);
    checks++;
    if (irq !== 1'b0) fail("interrupt high after clear");
    // lanes off clear nothing
    axi_write(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0000, response);
    read_expect(A_IRQ_STATUS, expected & ~32'h10, OKAY);
    axi_write(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, response);
    read_expect(A_IRQ_STATUS, 0, OKAY);
    // level source stays set while it holds
    swq_gaps = 1'b0;
    swq_source.push_back($urandom());
    repeat (4) @(posedge clk);
    axi_write(A_IRQ_STATUS, 32'h1, 4'hF, response);
    read_expect(A_IRQ_STATUS, 32'h1, OKAY);
    read_expect(A_SWQ_STATUS, 32'h1, OKAY);
    begin
      logic [31:0] data;
      axi_read(A_SWQ_DATA, data, response);
      check32("queue word", data, swq_expected.pop_front());
    end
    axi_write(A_IRQ_STATUS, 32'h1, 4'hF, response);
    read_expect(A_IRQ_STATUS, 0, OKAY);
    servo_status = '0;
    repeat (2) @(posedge clk);
    axi_write(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, response);
    write_model(A_IRQ_ENABLE, 0, 4'hF);
    swq_gaps = 1'b1;
  endtask

  task automatic phase_queue();
    logic [31:0] data;
    logic [ 1:0] response;
    repeat (40) swq_source.push_back($urandom());
    while (swq_source.size() != 0 || swq_expected.size() != 0) begin
      axi_read(A_SWQ_DATA, data, response);
      checks++;
      if (response !== OKAY || swq_expected.size() != 1) fail("queue read");
      else check32("queue word", data, swq_expected.pop_front());
      swq_expected.delete();
    end
    // empty queue
    axi_read(A_SWQ_DATA, data, response);
    check32("empty queue word", data, 32'h0);
    swq_expected.delete();
    read_expect(A_SWQ_STATUS, 0, OKAY);
  endtask

  function automatic int record_address(input bit input_record, input int word);
    return (input_record ? A_INPUT_TS : A_SW_TS) + 4 * word;
  endfunction

  // the record at the head of its queue: every word in address order, or words below the last in
  // random order and some twice, then the last word
  task automatic read_record(input bit input_record, input int reads, input bit in_order);
    int last_word = input_record ? INPUT_TS_LAST : SW_TS_LAST;
    if (in_order) begin
      for (int word = 0; word < last_word; word++)
        read_expect(record_address(input_record, word), record_word(input_record, word), OKAY);
    end else begin
      repeat (reads) begin
        int word = $urandom_range(0, last_word - 1);
        read_expect(record_address(input_record, word), record_word(input_record, word), OKAY);
      end
    end
    read_expect(record_address(input_record, last_word), record_word(input_record, last_word),
                OKAY);
  endtask

  // the release 1.0 1PPS and event record at 0x00C0 to 0x00F0 is unmapped and leaves a held record
  task automatic read_old_input_words();
    for (int address = 'h00C0; address <= 'h00F0; address += 4) read_expect(address, 0, SLVERR);
  endtask

  function automatic logic [31:0] record_word(input bit input_record, input int word);
    return input_record ? input_ts_word(input_ts_loaded[0], word) :
        sw_ts_word(sw_ts_loaded[0], word);
  endfunction

  task automatic phase_records();
    for (int trial = 0; trial < 6; trial++) begin
      sw_ts_source.push_back(random_sw_ts());
      input_ts_source.push_back(random_input_ts());
    end
    for (int record = 0; sw_ts_source.size() != 0 || sw_ts_loaded.size() != 0; record++) begin
      repeat (3) @(posedge clk);
      read_record(0, 16, record % 2 == 0);
      void'(sw_ts_loaded.pop_front());
    end
    for (int record = 0; input_ts_source.size() != 0 || input_ts_loaded.size() != 0; record++) begin
      repeat (3) @(posedge clk);
      if (record == 1) read_old_input_words();
      read_record(1, 30, record % 2 == 0);
      void'(input_ts_loaded.pop_front());
    end
    // nothing held: every word reads zero, the last words too
    repeat (3) @(posedge clk);
    for (int word = 0; word <= SW_TS_LAST; word++) read_expect(record_address(0, word), 0, OKAY);
    for (int word = 0; word <= INPUT_TS_LAST; word++) read_expect(record_address(1, word), 0, OKAY);
    read_expect(A_SW_TS, 0, OKAY);
    read_expect(A_INPUT_TS, 0, OKAY);
  endtask

  task automatic phase_transmit();
    logic [ 1:0] response;
    logic [31:0] data;
    repeat (20) begin
      int word = $urandom_range(0, 255);
      swtx_expected_addr = word;
      swtx_expected_data = $urandom();
      swtx_writes = 0;
      axi_write(A_SWTX + 4 * word, swtx_expected_data, 4'($urandom()), response);
      checks += 2;
      if (response !== OKAY) fail("buffer write response");
      if (swtx_writes != 1) fail("buffer write not seen once");
      read_expect(A_SWTX + 4 * word, 0, OKAY);
    end
    repeat (8) begin
      int length = $urandom_range(0, 1023);
      int buffer = $urandom_range(0, 1);
      int port = $urandom_range(0, 7);
      logic [31:0] value = 32'(length) | (32'(buffer) << 12) | (32'(port) << 16);
      swtx_send_ready = 1'b0;
      axi_write(A_SWTX_SEND, value, 4'hF, response);
      checks += 2;
      if (response !== OKAY) fail("send response");
      @(posedge clk);
      if (!swtx_send_valid || swtx_send_length !== 10'(length) || swtx_send_buffer !== 1'(buffer)
          || swtx_send_port !== 3'(port)) begin
        fail("send request fields");
      end
      read_expect(A_SWTX_SEND, value | 32'h8000_0000, OKAY);
      axi_write(A_SWTX_SEND, ~value, 4'hF, response);
      checks++;
      if (response !== SLVERR) fail("second send not refused");
      read_expect(A_SWTX_SEND, value | 32'h8000_0000, OKAY);
      repeat ($urandom_range(0, 5)) @(negedge clk);
      swtx_send_ready = 1'b1;
      @(negedge clk);
      swtx_send_ready = 1'b0;
      @(posedge clk);
      checks++;
      if (swtx_send_valid) fail("send request held after ready");
      read_expect(A_SWTX_SEND, value, OKAY);
    end
    axi_write(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, response);
    swtx_busy = 2'b10;
    read_expect(A_SWTX_STATUS, 2, OKAY);
    swtx_busy = 2'b00;
    repeat (3) @(posedge clk);
    read_expect(A_IRQ_STATUS, 32'h8, OKAY);
    axi_write(A_IRQ_STATUS, 32'h8, 4'hF, response);
  endtask

  task automatic phase_drain();
    // a short window on every time base first, because a mode write restarts nothing without
    // the transparent clock and a long window from the random phase would outlast the phase
    write_model(A_DRAIN_CYCLES, 8, 4'hF);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) write_model(A_CTX + 'h20 * tb, $urandom(), 4'hF);
    for (int trial = 0; trial < 10; trial++) begin
      int tb = trial < 4 ? trial : $urandom_range(0, NUM_DOMAINS - 1);
      write_model(A_DRAIN_CYCLES, $urandom_range(0, 40), 4'hF);
      if ($urandom_range(0, 1)) begin
        write_model(A_TB + 'h80 * tb + 'h04, $urandom(), 4'hF);
      end else begin
        write_model(A_CTX + 'h20 * (4 * $urandom_range(0, NUM_PORTS - 1) + tb), $urandom(), 4'hF);
      end
      repeat ($urandom_range(0, 50)) @(posedge clk);
    end
    repeat (50) @(posedge clk);
    read_expect(A_DRAIN_STATUS, 32'(cycle - reset_release < POST_RESET_DRAIN - 20), OKAY);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    checks = 0;
    errors = 0;
    swq_gaps = 1'b1;
    port_events = '0;
    link_delay_valid = '0;
    link_delay_saturated = '0;
    link_delay = '0;
    link_count = '0;
    global_events = '0;
    store_occupancy = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    snapshot = '0;
    time_bus = '0;
    servo_status = '0;
    events_on = 1'b0;
    swtx_send_ready = 1'b0;
    swtx_busy = '0;
    drain_tb_pending = -1;
    read_counter_index = -1;
    counter_clear_pending = 1'b0;
    max_delay = 3;
    reset_block(4);

    phase_reset_values();
    phase_unmapped();
    phase_peer_status();
    phase_store_status();
    phase_random_access(1500);
    phase_commands();
    phase_snapshot();
    $display("tb_regs: counters from cycle %0d", cycle);
    phase_counters();
    $display("tb_regs: interrupts from cycle %0d", cycle);
    phase_interrupts();
    $display("tb_regs: queues from cycle %0d", cycle);
    phase_queue();
    phase_records();
    $display("tb_regs: transmit buffer from cycle %0d", cycle);
    phase_transmit();
    phase_drain();
    $display("tb_regs: reset in traffic from cycle %0d", cycle);

    // post-reset drain window runs out, then reset in mid-traffic
    wait (cycle - reset_release > POST_RESET_DRAIN + 2);
    read_expect(A_IRQ_STATUS, 32'h800, OKAY);
    phase_random_access(200);
    fork
      begin
        logic [1:0] response;
        axi_write(A_PORT + 'h04, 32'h1234_5678, 4'hF, response);
      end
      begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
    join_any
    disable fork;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    reset_block(3);

    // an access in the first cycle after reset
    arvalid = 1'b1;
    araddr  = A_PORT + 'h04;
    #1;
    checks++;
    if (!arready) fail("read not taken in the first cycle after reset");
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    check32("first read after reset", rdata, 312_500_000);
    @(negedge clk);
    rready = 1'b0;
    phase_reset_values();
    max_delay = 0;
    phase_random_access(300);

    $display("tb_regs: %0d checks passed", checks);
    $finish;
  end

endmodule
