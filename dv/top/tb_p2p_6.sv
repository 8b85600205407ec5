module tb_p2p_6;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

  localparam int TB_PEER = 0;
  localparam int TB_TRANSIT = 1;
  localparam logic [7:0] DOMAIN_PEER = 8'd20;
  localparam logic [7:0] DOMAIN_TRANSIT = 8'd21;
  // longer than the round trip of the longest link and the transit Syncs after it, so the one exchange
  // of each port completes and is used before the next launch
  localparam int INTERVAL = 700_000;
  localparam real TRUE_DELAY_LIMIT_NS = 0.01;
  localparam int RESULT_MARGIN = 2_000;
  localparam int SYNC_GAP = 3_000;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;
  fz_peer peers[NUM_PORTS];
  fz_peer_requester_model requesters[NUM_PORTS];
  fz_master masters[NUM_PORTS];

  // traffic seen on every port
  int tx_seen[NUM_PORTS];
  int rx_seen[NUM_PORTS];
  int launches[NUM_PORTS];
  fz_bytes_t sync_in[int];
  fz_rx_result sync_rx[int];
  longint unsigned sync_edge[int];
  fz_bytes_t follow_up_in[int];
  int copies_checked;
  int follow_ups_checked;

  // link delays each way in ns, the same four links one-step on ports 0 to 3 and two-step on 4 to 7
  real delay_in_ns[4] = '{999_990.0, 1_000_000.0, 1_000_400.0, 999_200.0};
  real delay_out_ns[4] = '{999_990.0, 999_999.9, 1_000_400.0, 1_000_700.0};

  `include "fz_tb_tasks.svh"
  `include "fz_tb_peer.svh"

  // true mean link delay in 2^-16 ns, limited as the requester limits it
  function automatic real true_units(int port);
    real value = (peers[port].from_block.delay_ns + peers[port].to_block.delay_ns) / 2.0 * 65536.0;
    if (value > real'(LINK_DELAY_LIMIT)) value = real'(LINK_DELAY_LIMIT);
    return value;
  endfunction

  // the link delay registers of every port against the model
  task automatic check_registers(string when);
    int tag[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) begin
      tag[p] = 10_000 + 10 * p;
      env.host.read(port_reg(p, PORT_PEER_STATUS), tag[p]);
      env.host.read(port_reg(p, PORT_LINK_DELAY), tag[p] + 1);
    end
    run_until_idle(20_000);
    run_edges(100);
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [31:0] status = read_result(tag[p]);
      logic [31:0] low = read_result(tag[p] + 1);
      fz_link_delay_t seen = {status[31:24], low};
      env.checks.check(
          status[0] == requesters[p].link_valid && status[1] == requesters[p].link_saturated
                       && status[15:8] == 8'(requesters[p].results)
                       && (!requesters[p].link_valid || seen == requesters[p].link_delay),
          $sformatf(
          "%s: port %0d registers %08h %08h, model valid %0d saturated %0d count %0d delay %0d",
          when,
          p,
          status,
          low,
          requesters[p].link_valid,
          requesters[p].link_saturated,
          requesters[p].results,
          requesters[p].link_delay
          ));
    end
  endtask

  // one edge of traffic: own Pdelay_Req to the model and its peer, peer answers to the model, transit
  // Syncs and Follow_Ups of the P2P time base against the models
  task automatic watch_ports();
    run_edges(1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (rx_seen[p] < env.rx_in_mon[p].frames.size()) begin
        fz_xgmii_frame arrived = env.rx_in_mon[p].frames[rx_seen[p]];
        fz_bytes_t data = arrived.data;
        fz_rx_result rx = rx_model.predict(
            p, data, 0, cfg, arrived.capture, requesters[p].link_delay
        );
        rx_seen[p]++;
        if (!rx.is_ptp || rx.drop != DROP_NONE) continue;
        case (rx.ptp.msg_type)
          MSG_PDELAY_RESP: void'(requesters[p].on_resp(rx.ptp, rx.tb, rx.insert, rx.entry.count));
          MSG_PDELAY_RESP_FU: void'(requesters[p].on_follow_up(rx.ptp, rx.tb));
          MSG_SYNC: begin
            env.checks.check(
                requesters[p].link_valid && rx.tb == TB_TRANSIT, $sformatf(
                "port %0d transit Sync %0d with a valid link delay", p, rx.ptp.sequence_id));
            sync_in[rx.ptp.sequence_id]   = data;
            sync_rx[rx.ptp.sequence_id]   = rx;
            sync_edge[rx.ptp.sequence_id] = arrived.start_cycle;
          end
          MSG_FOLLOW_UP: follow_up_in[rx.ptp.sequence_id] = data;
          default: ;
        endcase
      end

      while (tx_seen[p] < env.pcs_tx_mon[p].frames.size()) begin
        fz_xgmii_frame left = env.pcs_tx_mon[p].frames[tx_seen[p]];
        fz_bytes_t data = left.data;
        fz_parsed parsed = parse_with_fcs(data);
        tx_seen[p]++;
        if (!parsed.is_ptp) continue;
        if (parsed.ptp.msg_type == MSG_PDELAY_REQ) begin
          fz_tx_result  tx = tx_model.predict(p, data, 0, cfg, left.capture, '0);
          fz_gen_desc_t desc = '0;
          desc.kind = GEN_PDELAY_REQ;
          desc.port = fz_port_t'(p);
          desc.tb = fz_tb_t'(TB_PEER);
          desc.sequence_id = 16'(launches[p]);
          desc.log_interval = 8'h7F;
          env.checks.check(data == with_fcs(gen_frame(cfg, desc)), $sformatf(
                           "port %0d Pdelay_Req %0d equals the generator's frame", p, launches[p]));
          env.checks.check(tx.insert && tx.consumer == CONS_P2P, $sformatf(
                           "port %0d Pdelay_Req inserted for the peer-delay unit", p));
          launches[p]++;
          requesters[p].on_launch(parsed.ptp.sequence_id);
          requesters[p].on_t1(parsed.ptp.sequence_id, 1, tx.entry.count);
          if (launches[p] == 1) begin
            env.checks.check(peers[p].respond(env.rx_gen[p], data, left.start_cycle, tx.entry.count
                             ), $sformatf("port %0d Pdelay_Req taken by its peer", p));
          end
        end else if (parsed.ptp.msg_type == MSG_SYNC && parsed.ptp.domain == DOMAIN_TRANSIT) begin
          int sequence_id = parsed.ptp.sequence_id;
          int ingress = sequence_id;
          fz_rx_result rx;
          fz_tx_result tx;
          fz_corr_t expected;
          fz_bytes_t entered;
          if (!sync_rx.exists(sequence_id)) begin
            env.checks.check(0, $sformatf(
                             "port %0d: transit Sync %0d that never entered", p, sequence_id));
            continue;
          end
          rx = sync_rx[sequence_id];
          tx = tx_model.predict(p, rx.out, 0, cfg, left.capture, '0);
          env.checks.check(data == tx.out, $sformatf(
                           "port %0d transit Sync from port %0d equals the model", p, ingress));
          entered = sync_in[sequence_id];
          expected = fz_corr_t'(get64(entered, rx.ptp_off + 8)) +
              expected_residence(ingress, sync_edge[sequence_id], p, left.start_cycle) + fz_corr_t
              '(signed'(cfg.port[ingress].asymmetry)) + fz_corr_t'(requesters[ingress].link_delay);
          env.checks.check(fz_corr_t'(parsed.ptp.correction) == expected, $sformatf(
                           "port %0d transit Sync from port %0d: correctionField %0d, expected %0d",
                           p,
                           ingress,
                           parsed.ptp.correction,
                           expected
                           ));
          copies_checked++;
        end else if (parsed.ptp.msg_type == MSG_FOLLOW_UP && parsed.ptp.domain == DOMAIN_TRANSIT) begin
          env.checks.check(follow_up_in.exists(parsed.ptp.sequence_id
                           ) && data == follow_up_in[parsed.ptp.sequence_id], $sformatf(
                           "port %0d Follow_Up %0d passes unchanged", p, parsed.ptp.sequence_id));
          follow_ups_checked++;
        end
      end
    end
  endtask

  task automatic run_test();
    longint unsigned stop_edge;
    longint unsigned done_edge = 0;

    start_block("tb_p2p_6");
    watchdog_edges = RESET_DRAIN_CYCLES + 3 * INTERVAL;

    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    map_time_base(TB_PEER, DOMAIN_PEER);
    map_time_base(TB_TRANSIT, DOMAIN_TRANSIT);
    cfg.tb[TB_TRANSIT].tc_mode = TC_P2P;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].asymmetry = 32'($urandom_range(0, 1 << 24)) - 32'(1 << 23);
      cfg.port[p].peer_enable = 0;
      cfg.port[p].pdelay_interval = INTERVAL;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | p;
    end

    foreach (peers[p]) begin
      peers[p] = new();
      peers[p].domain = DOMAIN_PEER;
      peers[p].clock_id = 64'h0050_C2FF_FE99_0000 | p;
      peers[p].clock.offset_ns = 1.0e9 * (p + 1) + 123_456.0 * p;
      peers[p].two_step = p >= 4;
      peers[p].from_block.delay_ns = delay_in_ns[p%4];
      peers[p].to_block.delay_ns = delay_out_ns[p%4];
      peers[p].tx_latency_ns = real'(cfg.port[p].tx_latency) / 65536.0;
      peers[p].rx_latency_ns = real'(cfg.port[p].rx_latency) / 65536.0;
      requesters[p] = new({cfg.global_cfg.clock_id, 16'(p + 1)});
      masters[p] = new();
      masters[p].clock_id = 64'h0050_C2FF_FE12_3400 | p;
      masters[p].clock.offset_ns = 1.3e9 + 1_000.0 * p;
      masters[p].two_step = p % 2;
      masters[p].domain = DOMAIN_TRANSIT;
      masters[p].sync_sequence = 16'(p);
    end

    // the first launch falls an interval after peer_enable, past the post-reset drain window
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    env.switch_model.flood_domain[DOMAIN_TRANSIT] = 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].peer_enable = 1;
      writer.port(p, cfg.port[p]);
    end
    run_until_idle(20_000);
    env.checks.check(env.cycle_of(env.edge_count) + INTERVAL > RESET_DRAIN_CYCLES + 1_000, $sformatf(
                     "peers enabled at cycle %0d, the first launch after the drain window",
                     env.cycle_of(
                         env.edge_count
                     )
                     ));
    foreach (tx_seen[p]) begin
      tx_seen[p] = env.pcs_tx_mon[p].frames.size();
      rx_seen[p] = env.rx_in_mon[p].frames.size();
    end
    check_registers("before the first exchange");
    stop_edge = env.edge_count + 2 * INTERVAL;

    // one exchange per port: the launch, the peer's answer a round trip later, and the result
    while (env.edge_count < stop_edge && (done_edge == 0 || env.edge_count < done_edge + RESULT_MARGIN)) begin
      watch_ports();
      if (done_edge == 0) begin
        bit all_done = 1;
        foreach (requesters[p]) if (requesters[p].computed == 0) all_done = 0;
        if (all_done) done_edge = env.edge_count;
      end
    end

    foreach (requesters[p]) begin
      env.checks.check(requesters[p].computed == 1, $sformatf(
                       "port %0d: %0d exchanges computed", p, requesters[p].computed));
    end
    check_registers("after the exchange");

    // a transit Sync into each port in turn, flooded to the seven others with its ingress link delay
    foreach (masters[p]) masters[p].send_sync(env.rx_gen[p], env.edge_count + SYNC_GAP * (p + 1));
    stop_edge = env.edge_count + SYNC_GAP * (NUM_PORTS + 2);
    while (env.edge_count < stop_edge) watch_ports();
    env.checks.check(copies_checked == NUM_PORTS * (NUM_PORTS - 1), $sformatf(
                     "%0d transit Sync copies checked", copies_checked));
    env.checks.check(follow_ups_checked == NUM_PORTS / 2 * (NUM_PORTS - 1), $sformatf(
                     "%0d transit Follow_Ups checked", follow_ups_checked));
    foreach (launches[p]) begin
      env.checks.check(launches[p] == 1, $sformatf("port %0d: %0d launches", p, launches[p]));
    end

    // the model against the true links, so the test runs at the delays it names
    foreach (requesters[p]) begin
      real model_units = real'(requesters[p].link_delay);
      real expected = true_units(p);
      env.checks.check(
          model_units - expected < TRUE_DELAY_LIMIT_NS * 65536.0
                       && expected - model_units < TRUE_DELAY_LIMIT_NS * 65536.0,
          $sformatf(
          "port %0d: model link delay %0.4f ns, true link %0.4f ns",
          p,
          model_units / 65536.0,
          expected / 65536.0
          ));
      env.checks.note($sformatf(
                      "port %0d: %0s peer, links %0.1f and %0.1f ns, link delay %0d (%0.4f ns), saturated %0d",
                      p,
                      peers[p].two_step ? "two-step" : "one-step",
                      peers[p].from_block.delay_ns,
                      peers[p].to_block.delay_ns,
                      requesters[p].link_delay,
                      real'(requesters[p].link_delay) / 65536.0,
                      requesters[p].link_saturated
                      ));
    end
    env.checks.check(
        requesters[2].link_saturated && requesters[6].link_saturated
                     && !requesters[0].link_saturated && !requesters[4].link_saturated,
        "the links past 1 ms saturate, those below do not");

    // no discard on any port
    stop_requesters_and_read_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int model_counts[8];
      check_peer_discards(p, model_counts);
    end
    check_registers("after peer_enable is cleared");

    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
