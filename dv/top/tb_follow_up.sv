`ifndef FOLLOW_UP_TOP
`define FOLLOW_UP_TOP tb_follow_up
`endif

module `FOLLOW_UP_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
`ifdef FOLLOW_UP_PEERS
  import fz_partner_pkg::*;
`endif

  localparam int SYNC_INTERVAL = 4096;
  localparam int ROUNDS = 12;
  localparam int LATENCY_LIMIT = 312;
  localparam int SOFTWARE_LEN = 512;
  localparam int SOFTWARE_EVERY = 1500;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;
`ifdef FOLLOW_UP_PEERS
  fz_peer peers[NUM_PORTS];
`endif

  `include "fz_tb_tasks.svh"

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].map_valid = 1;
      cfg.tb[t].domain = 8'(10 + t);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      fz_template_t tpl = cfg.port[p].template_hdr;
      cfg.port[p].enable = 1;
      cfg.port[p].tx_latency = 32'($urandom_range(0, 1 << 20));
      tpl.encap = ENCAP_IPV6;
      tpl.vlans = 2'd2;
      tpl.outer_tpid = 16'h88A8;
      tpl.outer_tci = 16'(16'h0100 + p);
      tpl.inner_tci = 16'(16'h0200 + p);
      tpl.src_mac = 48'h0200_00AA_BB00 + 48'(p);
      tpl.ipv6_src = 128'hFE80_0000_0000_0000_0000_0000_00AA_BB00 + 128'(p);
      tpl.ttl = 8'd64;
      cfg.port[p].template_hdr = tpl;
`ifdef FOLLOW_UP_PEERS
      // two-step responders only, so every answer owes a follow-up
      cfg.port[p].peer_enable = 1;
      cfg.port[p].peer_two_step = 1;
      cfg.port[p].pdelay_interval = 32'hFFFF_FFFF;
`endif
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.ctx[p][t].role = ROLE_DISABLED;
        cfg.ctx[p][t].two_step = 1;
        cfg.ctx[p][t].log_sync_interval = 8'hF7;
        cfg.ctx[p][t].sync_interval = SYNC_INTERVAL;
        // every context due at once, so the launch spacing alone separates them
        cfg.ctx[p][t].sync_phase = 0;
      end
    end
  endfunction

  // a frame that software sends through the transmit buffer, of no protocol the block parses
  function automatic fz_bytes_t software_frame();
    fz_bytes_t data;
    push_be(data, 48'h0200_0000_00EE, 6);
    push_be(data, 48'h0200_00AA_BB00, 6);
    push_be(data, 16'h88B5, 2);
    while (data.size() < SOFTWARE_LEN) data.push_back(8'(data.size()));
    return data;
  endfunction

  function automatic int map_tb(logic [7:0] domain);
    for (int t = 0; t < NUM_DOMAINS; t++)
    if (cfg.tb[t].map_valid && cfg.tb[t].domain == domain) return t;
    return -1;
  endfunction

  task automatic run_test();
    fz_bytes_t buffer = software_frame();
    longint unsigned worst = 0;
    longint unsigned next_software;
    longint unsigned end_edge;
    int syncs = 0;
    int matched = 0;
    int late = 0;
    int sums_ok = 0;
    int software_sent = 0;
    int follow_ups = 0;
    bit used[int];
`ifdef FOLLOW_UP_PEERS
    harness_setup("tb_follow_up_peer");
`else
    harness_setup("tb_follow_up");
`endif
    watchdog_edges = RESET_DRAIN_CYCLES + 64'(ROUNDS + 20) * SYNC_INTERVAL;
    tx_model = new();
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    env.cpu_out.ready_percent = 100;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    for (int k = 0; k < SOFTWARE_LEN / 4; k++)
      env.host.write(16'(16'h8000 + 4 * k), {
                     buffer[4*k+3], buffer[4*k+2], buffer[4*k+1], buffer[4*k]});
    run_until_idle(40_000);

    // Sync leaves with a spoiled FCS until the post-reset drain window ends
    wait_reset_drain();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.ctx[p][t].role = ROLE_MASTER;
        env.host.write(ctx_reg(p, t, 16'h00), ROLE_MASTER);
      end

    // software frames keep the lowest class busy; a refused request is answered SLVERR and retried later
    next_software = env.edge_count + 200;
    end_edge = env.edge_count + 64'(ROUNDS) * SYNC_INTERVAL;
`ifdef FOLLOW_UP_PEERS
    // a Pdelay_Req on every port each interval, timed so the answers meet the Sync burst
    rx_model = new();
    foreach (peers[p]) begin
      peers[p] = new();
      peers[p].domain = cfg.tb[0].domain;
      peers[p].clock_id = 64'h0050_C2FF_FE99_0000 | p;
      for (int k = 0; k < ROUNDS; k++)
      peers[p].request(env.rx_gen[p], env.edge_count + 64'(k) * SYNC_INTERVAL + 64'($urandom_range(
                       0, 400)));
    end
`endif
    while (env.edge_count < end_edge) begin
      run_edges(1);
      if (env.edge_count >= next_software) begin
        env.host.write(16'h0100, {
                       13'd0, 3'(software_sent % NUM_PORTS), 3'd0, 1'b0, 2'd0, 10'(SOFTWARE_LEN)});
        software_sent++;
        next_software += SOFTWARE_EVERY;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int t = 0; t < NUM_DOMAINS; t++) env.host.write(ctx_reg(p, t, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(4_000);

    // each two-step Sync on the wire against its Follow_Up on the generated stream
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.pcs_tx_mon[p].frames[i]) begin
        fz_xgmii_frame sync = env.pcs_tx_mon[p].frames[i];
        fz_drain_t drain = '0;
        fz_tx_result predicted;
        fz_gen_desc_t desc = '0;
        fz_bytes_t expected;
        int tb;
        int found = -1;
        predicted = tx_model.predict(p, sync.data, 0, cfg, sync.capture, drain);
        if (!predicted.parsed.is_ptp || predicted.parsed.ptp.msg_type != 4'h0) continue;
        syncs++;
        tb = map_tb(predicted.parsed.ptp.domain);
        env.checks.check(
            tb >= 0 && predicted.insert && predicted.parsed.ptp.two_step() && sync.has_capture,
            $sformatf(
            "port %0d Sync %0d: own two-step Sync timestamped for its Follow_Up",
            p,
            predicted.parsed.ptp.sequence_id
            ));
        if (tb < 0) continue;
        desc = follow_up_desc(p, tb, predicted);
        expected = gen_frame(cfg, desc);
        foreach (env.cpu_out.frames[j])
        if (!used.exists(
                j
            ) && env.cpu_out.frames[j].port == p && env.cpu_out.frames[j].data == expected) begin
          found = j;
          break;
        end
        env.checks.check(
            found >= 0, $sformatf(
            "port %0d tb %0d Sync %0d: Follow_Up equal to the model", p, tb, desc.sequence_id));
        if (found >= 0) begin
          longint unsigned latency = env.cpu_out.frames[found].last_cycle - sync.start_cycle;
          fz_bytes_t body = env.cpu_out.frames[found].data;
          fz_parsed parsed = parse_frame(body);
          s128_t origin = s128_t'((u128_t'(parsed.ptp.ts_sec) * NS_SEC + u128_t'(parsed.ptp.ts_ns)) * 65536);
          used[found] = 1;
          matched++;
          if (latency > worst) worst = latency;
          if (latency > LATENCY_LIMIT) late++;
          if (origin + s128_t'(parsed.ptp.correction) == ts_units(predicted.egress)) sums_ok++;
        end
      end
    foreach (env.cpu_out.frames[j]) begin
      fz_bytes_t body = env.cpu_out.frames[j].data;
      fz_parsed  parsed = parse_frame(body);
      if (parsed.is_ptp && parsed.ptp.msg_type == 4'h8) follow_ups++;
    end
    env.checks.check(syncs >= NUM_PORTS * NUM_DOMAINS * (ROUNDS - 2), $sformatf(
                     "%0d two-step Syncs left the ports, at least %0d expected",
                     syncs,
                     NUM_PORTS * NUM_DOMAINS * (ROUNDS - 2)
                     ));
    env.checks.check(matched == syncs && follow_ups == syncs, $sformatf(
                     "%0d of %0d Syncs have their Follow_Up, %0d Follow_Ups on the generated stream",
                     matched,
                     syncs,
                     follow_ups
                     ));
    env.checks.check(sums_ok == matched, $sformatf(
                     "preciseOriginTimestamp plus correctionField equals the egress time in %0d of %0d",
                     sums_ok,
                     matched
                     ));
    env.checks.check(
        late == 0, $sformatf(
        "%0d Follow_Ups later than %0d cycles after their Sync's egress start", late, LATENCY_LIMIT
        ));
    env.checks.note($sformatf(
                    "worst Sync egress start to last Follow_Up beat: %0d cycles, limit %0d, %0d software requests written",
                    worst,
                    LATENCY_LIMIT,
                    software_sent
                    ));
`ifdef FOLLOW_UP_PEERS
    check_peer_follow_ups();
`endif
    env.close(outdir);
    env.checks.finish();
  endtask

`ifdef FOLLOW_UP_PEERS
  // each two-step Pdelay_Resp on the wire against its follow-up on the generated stream
  function automatic void check_peer_follow_ups();
    int responses = 0;
    int matched = 0;
    int late = 0;
    longint unsigned worst = 0;
    bit used[int];
    for (int p = 0; p < NUM_PORTS; p++) begin
      fz_rx_result requests[int];
      foreach (env.rx_in_mon[p].frames[i]) begin
        fz_bytes_t   data = env.rx_in_mon[p].frames[i].data;
        fz_rx_result rx = rx_model.predict(p, data, 0, cfg, env.rx_in_mon[p].frames[i].capture, 0);
        if (rx.is_ptp && rx.ptp.msg_type == MSG_PDELAY_REQ && rx.insert)
          requests[rx.ptp.sequence_id] = rx;
      end
      foreach (env.pcs_tx_mon[p].frames[i]) begin
        fz_xgmii_frame response = env.pcs_tx_mon[p].frames[i];
        fz_tx_result predicted = tx_model.predict(p, response.data, 0, cfg, response.capture, '0);
        fz_gen_desc_t desc = '0;
        fz_bytes_t expected;
        int found = -1;
        int seq_number;
        if (!predicted.parsed.is_ptp || predicted.parsed.ptp.msg_type != MSG_PDELAY_RESP) continue;
        responses++;
        seq_number = predicted.parsed.ptp.sequence_id;
        env.checks.check(
            requests.exists(seq_number) && predicted.insert && predicted.consumer == CONS_P2P,
            $sformatf("port %0d Pdelay_Resp %0d answers a request and is timestamped", p, seq_number
            ));
        if (!requests.exists(seq_number)) continue;
        desc.kind = GEN_PDELAY_RESP_FU;
        desc.port = fz_port_t'(p);
        desc.tb = '0;
        desc.sequence_id = 16'(seq_number);
        desc.log_interval = 8'h7F;
        desc.correction = fz_corr_t'(requests[seq_number].ptp.correction) + predicted.entry.count;
        desc.count = requests[seq_number].entry.count;
        desc.requesting = {requests[seq_number].ptp.clock_id, requests[seq_number].ptp.port_num};
        expected = gen_frame(cfg, desc);
        foreach (env.cpu_out.frames[j])
        if (!used.exists(
                j
            ) && env.cpu_out.frames[j].port == p && env.cpu_out.frames[j].data == expected) begin
          found = j;
          break;
        end
        env.checks.check(found >= 0, $sformatf(
                         "port %0d Pdelay_Resp %0d: follow-up equal to the model", p, seq_number));
        if (found >= 0) begin
          longint unsigned latency = env.cpu_out.frames[found].last_cycle - response.start_cycle;
          used[found] = 1;
          matched++;
          if (latency > worst) worst = latency;
          if (latency > LATENCY_LIMIT) late++;
        end
      end
    end
    env.checks.check(responses >= NUM_PORTS * (ROUNDS - 1) && matched == responses, $sformatf(
                     "%0d of %0d two-step Pdelay_Resp have their follow-up", matched, responses));
    env.checks.check(late == 0, $sformatf(
                     "%0d follow-ups later than %0d cycles after their Pdelay_Resp's egress start",
                     late,
                     LATENCY_LIMIT
                     ));
    env.checks.note(
        $sformatf(
        "worst Pdelay_Resp egress start to last follow-up beat: %0d cycles over %0d", worst, matched
        ));
  endfunction
`endif

  initial run_test();

endmodule
