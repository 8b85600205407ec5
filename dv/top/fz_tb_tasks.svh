  // The including test declares cfg, writer, rx_model and tx_model ahead of this file, since the
  // tasks below use them.

  // environment and models
  task automatic start_block(string name);
    harness_setup(name);
    watchdog_edges = RESET_DRAIN_CYCLES + 1_000_000;
    rx_model = new();
    tx_model = new();
    writer = new(env.host);
    env.use_switch = 1;
  endtask

  // configuration
  function automatic void common_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      for (int t = 0; t < NUM_DOMAINS; t++) cfg.ctx[p][t].sync_phase = 32'h7FFF_FFFF;
    end
  endfunction

  function automatic void map_time_base(int tb, logic [7:0] domain, int source_port = 0);
    cfg.tb[tb].map_valid = 1;
    cfg.tb[tb].domain = domain;
    cfg.tb[tb].source_port = fz_port_t'(source_port);
  endfunction

  function automatic void port_source_macs();
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | p;
  endfunction

  // the bounds go to $urandom_range in the order given, so a test keeps its random sequence
  function automatic void random_latencies(int unsigned low, int unsigned high);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].rx_latency = 32'($urandom_range(low, high));
      cfg.port[p].tx_latency = 32'($urandom_range(low, high));
    end
  endfunction

  task automatic configure_and_wait_drain();
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    wait_reset_drain();
  endtask

  // time-base commands through the shadow registers
  function automatic void set_time(int tb, fz_time_t value);
    env.host.write(tb_reg(tb, 16'h40), {16'd0, value.sec[47:32]});
    env.host.write(tb_reg(tb, 16'h44), value.sec[31:0]);
    env.host.write(tb_reg(tb, 16'h48), {2'd0, value.ns});
    env.host.write(tb_reg(tb, 16'h4C), value.frac);
    env.host.write(REG_TB_COMMAND, 32'(1 << tb));
  endfunction

  function automatic void step_shadow(int tb, bit neg, logic [47:0] sec, int ns);
    env.host.write(tb_reg(tb, 16'h50), {neg, 15'd0, sec[47:32]});
    env.host.write(tb_reg(tb, 16'h54), sec[31:0]);
    env.host.write(tb_reg(tb, 16'h58), 32'(ns));
    env.host.write(tb_reg(tb, 16'h5C), 32'd0);
  endfunction

  function automatic void step_command(int tb);
    env.host.write(REG_TB_COMMAND, 32'(1 << (4 + tb)));
  endfunction

  // frame helpers
  function automatic fz_bytes_t strip_fcs(fz_bytes_t data);
    fz_bytes_t body = data;
    repeat (4) void'(body.pop_back());
    return body;
  endfunction

  function automatic fz_parsed parse_with_fcs(fz_bytes_t data);
    fz_bytes_t body = strip_fcs(data);
    return parse_frame(body);
  endfunction

  function automatic fz_bytes_t with_fcs(fz_bytes_t data);
    fz_bytes_t framed = data;
    append_fcs(framed);
    return framed;
  endfunction

  function automatic fz_ts_t body_time(fz_ptp_msg msg);
    fz_ts_t value;
    value.sec  = msg.ts_sec;
    value.ns   = 30'(msg.ts_ns);
    value.frac = 0;
    return value;
  endfunction

  // residence between the start characters on both sides, with the two ports' latencies
  function automatic fz_corr_t expected_residence(int ingress_port, longint unsigned ingress_edge,
                                                  int egress_port, longint unsigned egress_edge);
    u128_t ingress_count = free_total(env.cycle_of(ingress_edge - 1));
    u128_t egress_count = free_total(env.cycle_of(egress_edge - 1));
    return fz_corr_t'((egress_count >> 16) - (ingress_count >> 16)) +
        {32'd0, cfg.port[egress_port].tx_latency} + {32'd0, cfg.port[ingress_port].rx_latency};
  endfunction

  // the generator's Follow_Up for a Sync that left as the transmit model predicts
  function automatic fz_gen_desc_t follow_up_desc(int port, int tb, fz_tx_result predicted);
    fz_gen_desc_t desc = '0;
    desc.kind = GEN_FOLLOW_UP;
    desc.port = fz_port_t'(port);
    desc.tb = fz_tb_t'(tb);
    desc.sequence_id = predicted.parsed.ptp.sequence_id;
    desc.log_interval = cfg.ctx[port][tb].log_sync_interval;
    desc.correction = predicted.parsed.ptp.correction;
    desc.timestamp = predicted.egress;
    return desc;
  endfunction

  // register reads by tag, the last completed one counting; a tag never read fails a check
  function automatic logic [31:0] read_result(int tag);
    logic [31:0] value = 'x;
    bit found = 0;
    foreach (env.host.done[i])
    if (!env.host.done[i].op.write && env.host.done[i].op.tag == tag) begin
      value = env.host.done[i].rdata;
      found = 1;
    end
    if (!found) env.checks.check(0, $sformatf("read with tag %0d completed", tag));
    return value;
  endfunction

  // counter reads carry the tags that the configuration writer gives them
  function automatic logic [31:0] counter_value(int port, int index);
    return read_result(1000 + 100 * port + index);
  endfunction

  function automatic logic [31:0] global_value(int index);
    return read_result(2000 + index);
  endfunction

  task automatic read_all_counters(longint unsigned limit = 50_000);
    writer.read_counters(NUM_PORTS);
    run_until_idle(limit);
  endtask

  // one register read, waited for
  task automatic read_register(logic [15:0] address, output logic [31:0] value);
    int first = env.host.done.size();
    env.host.read(address, 7000);
    run_until_idle(5_000);
    value = env.host.done[first].rdata;
  endtask
