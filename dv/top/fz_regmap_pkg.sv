package fz_regmap_pkg;

  import fz_pkg::*;
  import fz_env_pkg::*;

  // global registers
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_CONTROL = 16'h0008;
  localparam logic [15:0] REG_DRAIN_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_CLOCK_ID_HI = 16'h0020;
  localparam logic [15:0] REG_CLOCK_ID_LO = 16'h0024;
  localparam logic [15:0] REG_AGE = 16'h0028;
  localparam logic [15:0] REG_DRAIN_CYCLES = 16'h002C;
  localparam logic [15:0] REG_FOLLOW_UP_TIMEOUT = 16'h0030;
  localparam logic [15:0] REG_TB_COMMAND = 16'h0040;
  localparam logic [15:0] REG_TB_STATUS = 16'h0044;
  localparam logic [15:0] REG_PPS_IN_CTRL = 16'h0034;
  localparam logic [15:0] REG_PPS_WINDOW = 16'h0038;
  localparam logic [15:0] REG_PPS_IN_DELAY = 16'h003C;
  localparam logic [15:0] REG_INPUT_TS = 16'h0140;
  localparam logic [15:0] REG_SWQ_DATA = 16'h0080;
  localparam logic [15:0] REG_SWQ_STATUS = 16'h0084;
  localparam logic [15:0] REG_SW_TS = 16'h0090;

  // last word of each timestamp record, whose read empties the buffer
  localparam int SW_TS_LAST = 10;
  localparam int INPUT_TS_LAST = 20;
  localparam int TB_EPOCH_LO = 16'h34;
  localparam int TB_EPOCH_HI = 16'h38;

  localparam int PORT_COUNTERS = 29;
  localparam int GLOBAL_COUNTERS = 11;

  // port counter indices after the drop reasons
  localparam int CNT_TS_DUPLICATE = 11;
  localparam int CNT_TS_OVERFLOW = 12;
  localparam int CNT_TS_AGED = 13;
  localparam int CNT_SW_RATE_DROP = 14;
  localparam int CNT_SW_QUEUE_DROP = 15;
  localparam int CNT_CPU_MALFORMED = 16;
  localparam int CNT_TX_NO_TRAILER = 17;
  localparam int CNT_TX_DRAINED = 18;
  localparam int CNT_PDELAY_RESP_LOST = 19;
  localparam int CNT_PDELAY_RESP_LATE = 20;
  localparam int CNT_PDELAY_RESP_DUPLICATE = 21;
  localparam int CNT_PDELAY_FU_LOST = 22;
  localparam int CNT_PDELAY_FU_LATE = 23;
  localparam int CNT_PDELAY_FU_DUPLICATE = 24;
  localparam int CNT_PDELAY_FOREIGN = 25;
  localparam int CNT_PDELAY_BODY_DISCARD = 26;
  localparam int CNT_RX_EDIT_REFUSED = 27;
  localparam int CNT_TX_EDIT_REFUSED = 28;
  localparam int PORT_PEER_STATUS = 16'h78;
  localparam int PORT_LINK_DELAY = 16'h7C;

  localparam int GCNT_SERVO_CMD_DROPPED = 0;
  localparam int GCNT_EPOCH_DISCARD = 1;
  localparam int GCNT_IDENTITY_DISCARD = 2;
  localparam int GCNT_NS_RANGE_DISCARD = 3;
  localparam int GCNT_FOLLOW_UP_TIMEOUT = 4;
  localparam int GCNT_NOTE_OVERFLOW = 5;
  localparam int GCNT_SW_TS_OVERFLOW = 6;
  localparam int GCNT_PPS_REJECTED = 7;
  localparam int GCNT_EVENT_REJECTED = 8;
  localparam int GCNT_SYNC_NO_TS = 9;
  localparam int GCNT_DELAY_REQ_NO_TS = 10;

  function automatic logic [15:0] tb_reg(int tb, int offset);
    return 16'(16'h0400 + 16'h80 * tb + offset);
  endfunction

  function automatic logic [15:0] port_reg(int port, int offset);
    return 16'(16'h0800 + 16'h80 * port + offset);
  endfunction

  function automatic logic [15:0] ctx_reg(int port, int tb, int offset);
    return 16'(16'h0C00 + 16'h20 * (4 * port + tb) + offset);
  endfunction

  function automatic logic [15:0] port_counter(int port, int index);
    return 16'(16'h1000 + 16'h80 * port + 4 * index);
  endfunction

  function automatic logic [15:0] global_counter(int index);
    return 16'(16'h1400 + 4 * index);
  endfunction

  function automatic logic [15:0] sw_ts_reg(int word);
    return 16'(REG_SW_TS + 4 * word);
  endfunction

  function automatic logic [15:0] input_ts_reg(int word);
    return 16'(REG_INPUT_TS + 4 * word);
  endfunction

  // the two-bit epoch fields that earlier software reads
  function automatic logic [1:0] tb_status_epoch_bits(logic [31:0] status, int tb);
    return status[9+2*tb-:2];
  endfunction

  function automatic logic [1:0] swq_epoch_bits(logic [31:0] meta0);
    return meta0[27:26];
  endfunction

  function automatic logic [1:0] sw_ts_epoch_bits(logic [31:0] word0);
    return word0[22:21];
  endfunction

  // STORE_OCCUPANCY of bank p, bits 7:0
  function automatic logic [15:0] store_occupancy(int port);
    return 16'(16'h1480 + 4 * port);
  endfunction

  // writes the configuration that the tests use through the register map
  class fz_config_writer;
    fz_axil_host host;

    function new(fz_axil_host host);
      this.host = host;
    endfunction

    function void clock_id(logic [63:0] value);
      host.write(REG_CLOCK_ID_HI, value[63:32]);
      host.write(REG_CLOCK_ID_LO, value[31:0]);
    endfunction

    function void time_base(int tb, fz_tb_cfg_t cfg);
      host.write(tb_reg(tb, 16'h00), {23'd0, cfg.map_valid, cfg.domain});
      host.write(tb_reg(tb, 16'h04), {30'd0, cfg.tc_mode});
    endfunction

    // servo control and limits, which all() leaves at their reset values
    function void servo(int tb, fz_tb_cfg_t cfg);
      host.write(tb_reg(tb, 16'h08), {
                 11'd0,
                 cfg.servo.interval_log2,
                 1'b0,
                 cfg.servo.window,
                 1'b0,
                 cfg.source_port,
                 2'd0,
                 cfg.source_pps,
                 cfg.servo_enable
                 });
      host.write(tb_reg(tb, 16'h0C), {cfg.servo.ki, cfg.servo.kp});
      host.write(tb_reg(tb, 16'h10), cfg.servo.gate);
      host.write(tb_reg(tb, 16'h14), cfg.servo.step_threshold);
      host.write(tb_reg(tb, 16'h18), cfg.servo.slew_threshold);
      host.write(tb_reg(tb, 16'h1C), {16'd0, cfg.servo.lock_threshold});
      host.write(tb_reg(tb, 16'h20), cfg.servo.holdover_timeout);
      host.write(tb_reg(tb, 16'h24), {1'b0, cfg.slew_bound});
    endfunction

    function void port(int port, fz_port_cfg_t cfg);
      fz_template_t tpl = cfg.template_hdr;
      host.write(port_reg(port, 16'h00), {28'd0, cfg.peer_two_step, cfg.peer_enable, cfg.sw_timestamps, cfg.enable});
      host.write(port_reg(port, 16'h04), cfg.pdelay_interval);
      host.write(port_reg(port, 16'h08), cfg.rx_latency);
      host.write(port_reg(port, 16'h0C), cfg.tx_latency);
      host.write(port_reg(port, 16'h10), cfg.asymmetry);
      host.write(port_reg(port, 16'h14), {cfg.rate_burst, cfg.rate_period});
      host.write(port_reg(port, 16'h18), {8'd0, tpl.ttl, 6'd0, tpl.dscp, tpl.vlans, tpl.encap});
      host.write(port_reg(port, 16'h1C), {tpl.outer_tpid, tpl.outer_tci});
      host.write(port_reg(port, 16'h20), {16'd0, tpl.inner_tci});
      host.write(port_reg(port, 16'h24), {16'd0, tpl.src_mac[47:32]});
      host.write(port_reg(port, 16'h28), tpl.src_mac[31:0]);
      host.write(port_reg(port, 16'h2C), {16'd0, tpl.dst_mac[47:32]});
      host.write(port_reg(port, 16'h30), tpl.dst_mac[31:0]);
      host.write(port_reg(port, 16'h34), {16'd0, tpl.dst_mac_peer[47:32]});
      host.write(port_reg(port, 16'h38), tpl.dst_mac_peer[31:0]);
      host.write(port_reg(port, 16'h3C), tpl.ipv4_src);
      host.write(port_reg(port, 16'h40), tpl.ipv4_dst);
      host.write(port_reg(port, 16'h44), tpl.ipv4_dst_peer);
      for (int k = 0; k < 4; k++) begin
        host.write(port_reg(port, 16'h48 + 4 * k), tpl.ipv6_src[127-32*k-:32]);
        host.write(port_reg(port, 16'h58 + 4 * k), tpl.ipv6_dst[127-32*k-:32]);
        host.write(port_reg(port, 16'h68 + 4 * k), tpl.ipv6_dst_peer[127-32*k-:32]);
      end
    endfunction

    function void port_context(int port, int tb, fz_ctx_cfg_t cfg);
      host.write(ctx_reg(port, tb, 16'h04), {
                 4'd0, cfg.pending_limit, cfg.log_delay_req_interval, cfg.log_sync_interval, 7'd0, cfg.two_step});
      host.write(ctx_reg(port, tb, 16'h08), cfg.sync_interval);
      host.write(ctx_reg(port, tb, 16'h0C), cfg.sync_phase);
      host.write(ctx_reg(port, tb, 16'h10), cfg.delay_req_interval);
      host.write(ctx_reg(port, tb, 16'h14), cfg.parent.clock_id[63:32]);
      host.write(ctx_reg(port, tb, 16'h18), cfg.parent.clock_id[31:0]);
      host.write(ctx_reg(port, tb, 16'h1C), {16'd0, cfg.parent.port_num});
      host.write(ctx_reg(port, tb, 16'h00), {30'd0, cfg.role});
    endfunction

    function void all(const ref fz_cfg_t cfg, input int ports);
      host.write(REG_DRAIN_CYCLES, cfg.global_cfg.drain_cycles);
      host.write(REG_AGE, {12'd0, cfg.global_cfg.age_limit, cfg.global_cfg.age_tick});
      host.write(REG_FOLLOW_UP_TIMEOUT, cfg.global_cfg.follow_up_timeout);
      clock_id(cfg.global_cfg.clock_id);
      for (int t = 0; t < NUM_DOMAINS; t++) time_base(t, cfg.tb[t]);
      for (int p = 0; p < ports; p++) begin
        port(p, cfg.port[p]);
        for (int t = 0; t < NUM_DOMAINS; t++) port_context(p, t, cfg.ctx[p][t]);
      end
    endfunction

    // queues reads of every counter, tagged with their index
    function void read_counters(int ports);
      for (int p = 0; p < ports; p++)
      for (int k = 0; k < PORT_COUNTERS; k++) host.read(port_counter(p, k), 1000 + 100 * p + k);
      for (int k = 0; k < GLOBAL_COUNTERS; k++) host.read(global_counter(k), 2000 + k);
    endfunction
  endclass

  // configuration as it stands after reset, from the register tables
  function automatic fz_cfg_t reset_config();
    fz_cfg_t cfg = '0;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].domain = 8'(t);
      cfg.tb[t].map_valid = 0;
      cfg.tb[t].slew_bound = 31'h1000_0000;
      cfg.tb[t].servo.window = 7'd32;
      cfg.tb[t].servo.interval_log2 = 5'd12;
      cfg.tb[t].servo.kp = 16'd2294;
      cfg.tb[t].servo.ki = 16'd10276;
      cfg.tb[t].servo.gate = 1000;
      cfg.tb[t].servo.step_threshold = 5000;
      cfg.tb[t].servo.slew_threshold = 1000;
      cfg.tb[t].servo.lock_threshold = 50;
      cfg.tb[t].servo.holdover_timeout = 65536;
      cfg.tb[t].pps_width = 31_250_000;
    end
    for (int p = 0; p < MAX_PORTS; p++) begin
      cfg.port[p].pdelay_interval = 312_500_000;
      cfg.port[p].rate_period = 24'd3125;
      cfg.port[p].rate_burst = 8'd16;
      cfg.port[p].template_hdr.encap = ENCAP_L2;
      cfg.port[p].template_hdr.ttl = 8'd1;
      cfg.port[p].template_hdr.outer_tpid = 16'h8100;
      cfg.port[p].template_hdr.dst_mac = 48'h011B_1900_0000;
      cfg.port[p].template_hdr.dst_mac_peer = 48'h0180_C200_000E;
      cfg.port[p].template_hdr.ipv4_dst = 32'hE000_0181;
      cfg.port[p].template_hdr.ipv4_dst_peer = 32'hE000_006B;
      cfg.port[p].template_hdr.ipv6_dst = 128'hFF0E_0000_0000_0000_0000_0000_0000_0181;
      cfg.port[p].template_hdr.ipv6_dst_peer = 128'hFF02_0000_0000_0000_0000_0000_0000_006B;
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.ctx[p][t].log_sync_interval = 8'hFD;
        cfg.ctx[p][t].log_delay_req_interval = 8'h00;
        cfg.ctx[p][t].pending_limit = 4'd4;
        cfg.ctx[p][t].sync_interval = 39_062_500;
        cfg.ctx[p][t].delay_req_interval = 312_500_000;
      end
    end
    cfg.global_cfg.age_tick = 16'd31250;
    cfg.global_cfg.age_limit = 4'd10;
    cfg.global_cfg.drain_cycles = 32'h0008_0000;
    cfg.global_cfg.follow_up_timeout = 32'h0008_0000;
    return cfg;
  endfunction

endpackage
