module tb_burst;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd44;
  localparam int SOURCES = 32;
  localparam int RESPONSE_LIMIT = 6250;
  localparam logic [15:0] SEQUENCE = 16'd4321;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_config_writer writer;

  // the link partners behind each port: clock identities that differ in one bit or in the port number only
  function automatic fz_port_id_t source_of(int index);
    fz_port_id_t id;
    id.clock_id = 64'h0011_22FF_FE33_4400 ^ (64'd1 << (index % 16)) ^ (64'(index / 16) << 40);
    id.port_num = 16'(1 + (index % 3));
    return id;
  endfunction

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) begin
      fz_template_t tpl = cfg.port[p].template_hdr;
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(0, 1 << 20));
      tpl.encap = ENCAP_IPV6;
      tpl.vlans = 2'd2;
      tpl.outer_tpid = 16'h88A8;
      tpl.outer_tci = 16'(16'h0100 + p);
      tpl.inner_tci = 16'(16'h0200 + p);
      tpl.src_mac = 48'h0200_00AA_BB00 + 48'(p);
      tpl.ipv6_src = 128'hFE80_0000_0000_0000_0000_0000_00AA_BB00 + 128'(p);
      tpl.dscp = 6'd46;
      tpl.ttl = 8'd64;
      cfg.port[p].template_hdr = tpl;
      cfg.ctx[p][TB].role = ROLE_MASTER;
      cfg.ctx[p][TB].log_delay_req_interval = 8'(p - 2);
      // no Sync launches during the test
      cfg.ctx[p][TB].sync_interval = 32'h7FFF_FFFF;
      cfg.ctx[p][TB].sync_phase = 32'h7FFF_FFFF;
    end
  endfunction

  function automatic fz_bytes_t delay_req(int port, int index);
    fz_frame frame = new();
    fz_port_id_t id = source_of(index);
    frame.enc = ENC_IPV6;
    frame.vlans = 2;
    frame.tci = '{16'h0100 + 16'(port), 16'h0200 + 16'(port)};
    frame.src_mac = 48'h0250_C200_0000 + 48'(index);
    frame.dst_mac = 48'h011B_1900_0000;
    frame.ipv6_src = 128'hFE80_0000_0000_0000_0000_0000_0050_0000 + 128'(index);
    frame.ipv6_dst = 128'hFF0E_0000_0000_0000_0000_0000_0000_0181;
    frame.ipv6_trailer = 1;
    frame.udp_src = 16'd319;
    frame.udp_dst = 16'd319;
    frame.ptp = new(4'h1);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = id.clock_id;
    frame.ptp.port_num = id.port_num;
    frame.ptp.sequence_id = SEQUENCE;
    frame.ptp.log_interval = 8'h7F;
    frame.ptp.correction = {$urandom, $urandom} >>> 20;
    return frame.build_with_fcs();
  endfunction

  task automatic run_test();
    int expected_total = NUM_PORTS * SOURCES;
    int matched = 0;
    int late = 0;
    longint unsigned worst = 0;
    longint unsigned worst_egress = 0;
    bit used[int];
    int delay_resps = 0;
    harness_setup("tb_burst");
    watchdog_edges = 400_000;
    rx_model = new();
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    env.cpu_out.ready_percent = 100;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    run_edges(1_000);

    // 32 Delay_Req from different sources with one sequenceId, on every port at once
    for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < SOURCES; k++) env.queue_rx(p, delay_req(p, k), 0, 100 * p + k, env.edge_count + 20);
    run_until_idle(60_000);
    run_edges(4 * RESPONSE_LIMIT);

    // every request against its response on the generated stream
    foreach (env.cpu_out.frames[i]) begin
      fz_bytes_t body = env.cpu_out.frames[i].data;
      fz_parsed  parsed = parse_frame(body);
      if (parsed.is_ptp && parsed.ptp.msg_type == 4'h9) delay_resps++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      int requests = 0;
      foreach (env.rx_in_mon[p].frames[i]) begin
        fz_xgmii_frame request = env.rx_in_mon[p].frames[i];
        fz_rx_result predicted = rx_model.predict(p, request.data, 0, cfg, request.capture, 0);
        fz_gen_desc_t desc = '0;
        fz_bytes_t expected;
        int found = -1;
        if (!predicted.is_ptp || predicted.ptp.msg_type != 4'h1) continue;
        requests++;
        env.checks.check(request.has_capture && predicted.insert, $sformatf(
                         "port %0d request %0d: timestamped for the responder", p, requests));
        desc.kind = GEN_DELAY_RESP;
        desc.port = fz_port_t'(p);
        desc.tb = TB;
        desc.sequence_id = predicted.ptp.sequence_id;
        desc.log_interval = cfg.ctx[p][TB].log_delay_req_interval;
        desc.correction = predicted.ptp.correction;
        desc.timestamp = predicted.entry.ts;
        desc.requesting = {predicted.ptp.clock_id, predicted.ptp.port_num};
        expected = gen_frame(cfg, desc);
        foreach (env.cpu_out.frames[j])
        if (!used.exists(j) && env.cpu_out.frames[j].port == p && env.cpu_out.frames[j].data == expected) begin
          found = j;
          break;
        end
        env.checks.check(found >= 0, $sformatf(
                         "port %0d request %0d (source %p): Delay_Resp equal to the model", p, requests, desc.requesting
                         ));
        if (found >= 0) begin
          longint unsigned latency = env.cpu_out.frames[found].last_cycle - request.start_cycle;
          used[found] = 1;
          matched++;
          if (latency > worst) worst = latency;
          if (latency > RESPONSE_LIMIT) late++;
        end
      end
      env.checks.check(requests == SOURCES, $sformatf("port %0d: %0d requests sent", p, requests));

      // egress through the switch model, reported only
      foreach (env.pcs_tx_mon[p].frames[i]) begin
        fz_bytes_t body = env.pcs_tx_mon[p].frames[i].data;
        fz_parsed  parsed;
        repeat (4) void'(body.pop_back());
        parsed = parse_frame(body);
        if (parsed.is_ptp && parsed.ptp.msg_type == 4'h9 &&
            env.pcs_tx_mon[p].frames[i].start_cycle - env.rx_in_mon[p].frames[0].start_cycle > worst_egress)
          worst_egress = env.pcs_tx_mon[p].frames[i].start_cycle - env.rx_in_mon[p].frames[0].start_cycle;
      end
    end
    env.checks.check(
        matched == expected_total && delay_resps == expected_total, $sformatf(
        "%0d of %0d Delay_Req answered, %0d Delay_Resp on the generated stream", matched, expected_total, delay_resps));
    env.checks.check(late == 0, $sformatf(
                     "%0d Delay_Resp later than %0d cycles after the request's start", late, RESPONSE_LIMIT));
    env.checks.note($sformatf(
                    "worst request start to last Delay_Resp beat on the generated stream: %0d cycles (%0.2f us), limit %0d",
                    worst,
                    worst * 3.2e-3,
                    RESPONSE_LIMIT
                    ));
    env.checks.note(
        $sformatf("first request to last Delay_Resp start on a port through the switch model: %0d cycles", worst_egress
        ));

    // no insert refused for equal sequenceIds
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host.read(port_counter(p, CNT_TS_DUPLICATE), 10 + p);
      env.host.read(port_counter(p, CNT_TS_OVERFLOW), 20 + p);
    end
    run_until_idle(10_000);
    foreach (env.host.done[i])
      if (!env.host.done[i].op.write && env.host.done[i].op.tag >= 10 && env.host.done[i].op.tag < 30)
        env.checks.check(env.host.done[i].rdata == 0, $sformatf(
                         "%s counter of port %0d reads %0d, 0 expected",
                         env.host.done[i].op.tag < 20 ? "TS_DUPLICATE" : "TS_OVERFLOW",
                         env.host.done[i].op.tag % 10,
                         env.host.done[i].rdata
                         ));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
