`ifndef P2P_TOP
`define P2P_TOP tb_p2p
`endif

module `P2P_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

`ifndef P2P_CASE
  `define P2P_CASE 1
`endif

  localparam int CASE = `P2P_CASE;
  localparam int TB_PEER = 0;
  localparam logic [7:0] DOMAIN_PEER = 8'd20;
  localparam int INTERVAL = 6_000;
  localparam int SYNC_AFTER = 4_000;
  localparam int LAUNCHES = 14;
  localparam real TRUE_DELAY_LIMIT_NS = 0.01;
  localparam int FOLLOW_UP_LIMIT = 312;
  localparam real DRIFT_PPM_PER_MS = 20.0;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;
  fz_peer peers[NUM_PORTS];
  fz_peer_requester_model requesters[NUM_PORTS];

  fz_master masters[NUM_PORTS];
  fz_meas_t seen_meas[NUM_DOMAINS][$];

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running && rst_n && dut.u_servo.i_meas_valid && dut.u_servo.o_meas_ready)
      seen_meas[dut.u_servo.i_meas.tb].push_back(dut.u_servo.i_meas);
  end
`endif

  `include "fz_tb_tasks.svh"
  `include "fz_tb_peer.svh"

  function automatic void base_config();
    common_config();
    random_latencies(1 << 16, 1 << 22);
    port_source_macs();
    map_time_base(TB_PEER, DOMAIN_PEER);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].peer_enable = 0;
      cfg.port[p].pdelay_interval = INTERVAL;
    end
  endfunction

  task automatic start(string name);
    start_block(name);
    foreach (peers[p]) begin
      peers[p] = new();
      peers[p].domain = DOMAIN_PEER;
      peers[p].clock_id = 64'h0050_C2FF_FE99_0000 | p;
      peers[p].clock.offset_ns = 1.0e9 * (p + 1) + 123_456.0 * p;
      requesters[p] = new({64'h00AA_BBFF_FECC_DD00, 16'(p + 1)});
      masters[p] = new();
      masters[p].clock_id = 64'h0050_C2FF_FE12_3400 | p;
      masters[p].clock.offset_ns = 1.3e9 + 1_000.0 * p;
      masters[p].two_step = p % 2;
    end
  endtask

  // the peers take the port latencies just written
  task automatic configure_with_peers();
    configure_and_wait_drain();
    foreach (peers[p]) begin
      peers[p].tx_latency_ns = real'(cfg.port[p].tx_latency) / 65536.0;
      peers[p].rx_latency_ns = real'(cfg.port[p].rx_latency) / 65536.0;
      peers[p].rx_latency_units = {32'd0, cfg.port[p].rx_latency};
      peers[p].cycle_base = env.edge_count - env.cycle_of(env.edge_count);
    end
  endtask

  // own Pdelay_Req and the responder's answer as the generator builds them
  function automatic fz_gen_desc_t request_desc(int port, int sequence_number);
    fz_gen_desc_t desc = '0;
    desc.kind = GEN_PDELAY_REQ;
    desc.port = fz_port_t'(port);
    desc.tb = fz_tb_t'(TB_PEER);
    desc.sequence_id = 16'(sequence_number);
    desc.log_interval = 8'h7F;
    return desc;
  endfunction

  function automatic fz_gen_desc_t answer_desc(int port, fz_rx_result request, bit two_step);
    fz_gen_desc_t desc = '0;
    desc.kind = GEN_PDELAY_RESP;
    desc.port = fz_port_t'(port);
    desc.tb = fz_tb_t'(TB_PEER);
    desc.sequence_id = request.ptp.sequence_id;
    desc.two_step = two_step;
    desc.log_interval = 8'h7F;
    desc.correction = two_step ? 0 : fz_corr_t'(request.ptp.correction);
    desc.count = two_step ? 0 : request.entry.count;
    desc.requesting = {request.ptp.clock_id, request.ptp.port_num};
    return desc;
  endfunction

  task automatic enable_peers(bit two_step[NUM_PORTS]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].peer_enable   = 1;
      cfg.port[p].peer_two_step = two_step[p];
      writer.port(p, cfg.port[p]);
    end
    run_until_idle(20_000);
  endtask

  // requester against peer link partners on all eight ports. The link delay has no observation point of
  // its own, so the four observed ports are slave contexts of the four time bases, and every
  // measurement they form carries the port's link delay (delay = 2L) and the offset built with it
  task automatic case_requester(int observed_base, bit drift = 0);
    int tx_seen[NUM_PORTS];
    int rx_seen[NUM_PORTS];
    int launches[NUM_PORTS];
    int syncs_seen[NUM_PORTS];
    int follow_ups_seen[NUM_PORTS];
    fz_rx_result sync_rx[NUM_PORTS];
    int true_checked = 0;
    bit two_step[NUM_PORTS];
    longint target_plan[$];
    fz_meas_t expected_meas[NUM_DOMAINS][$];
    longint unsigned stop_edge;
    longint unsigned last_launch[NUM_PORTS];
    int exercised[8];
    longint unsigned status_edge[NUM_PORTS];
    int status_port[$];
    int status_tag[$];
    bit status_valid[$];
    bit status_saturated[$];
    int status_count[$];
    fz_link_delay_t status_delay[$];
    int next_tag = 10_000;
    bit saw_max = 0;
    bit saw_min = 0;

    base_config();
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      int p = observed_base + t;
      map_time_base(t, DOMAIN_PEER + 8'(t), p);
      cfg.port[p].asymmetry = 32'($urandom_range(0, 1 << 24)) - 32'(1 << 23);
      masters[p].domain = DOMAIN_PEER + 8'(t);
      cfg.ctx[p][t].role = ROLE_SLAVE;
      cfg.ctx[p][t].sync_interval = 200_000;
      cfg.ctx[p][t].parent = {masters[p].clock_id, masters[p].port_num};
    end
    configure_with_peers();
    for (int t = 0; t < NUM_DOMAINS; t++) writer.servo(t, cfg.tb[t]);
    run_until_idle(5_000);

    // peers: one-step on ports 0 to 3, two-step on 4 to 7
    foreach (peers[p]) peers[p].two_step = p >= 4;
    peers[0].from_block.delay_ns = 500.0;
    peers[0].to_block.delay_ns = 500.0;
    peers[1].from_block.delay_ns = 2_100.0;
    peers[1].to_block.delay_ns = 1_900.0;
    peers[1].from_block.mean_variation_ns = 50.0;
    peers[1].to_block.mean_variation_ns = 50.0;
    peers[2].from_block.delay_ns = 300.0;
    peers[2].to_block.delay_ns = 350.0;
    peers[2].from_block.mean_variation_ns = 100.0;
    peers[2].from_block.loss_prob = 0.1;
    peers[2].to_block.loss_prob = 0.1;
    peers[2].to_block.dup_prob = 0.2;
    peers[2].late_prob = 0.3;
    peers[2].foreign_prob = 0.3;
    peers[2].duplicate_every = 5;
    peers[3].from_block.delay_ns = 1_000.0;
    peers[3].to_block.delay_ns = 1_000.0;
    peers[3].use_target = 1;
    peers[4].from_block.delay_ns = 800.0;
    peers[4].to_block.delay_ns = 800.0;
    peers[4].clock.ppm = 40.0;
    peers[5].from_block.delay_ns = 30.0;
    peers[5].to_block.delay_ns = 10.0;
    peers[5].zero_bodies = 1;
    peers[5].follow_up_duplicate_every = 5;
    peers[5].from_block.mean_variation_ns = 20.0;
    peers[5].to_block.loss_prob = 0.15;
    peers[5].to_block.dup_prob = 0.15;
    peers[6].from_block.delay_ns = 1_500.0;
    peers[6].to_block.delay_ns = 1_700.0;
    peers[6].late_prob = 0.3;
    peers[6].foreign_follow_up_prob = 0.3;
    peers[6].swap_prob = 0.15;
    peers[6].swap_every = 4;
    peers[7].follow_up_loss_every = 6;
    peers[6].foreign_prob = 0.2;
    peers[7].from_block.delay_ns = 150.0;
    peers[7].to_block.delay_ns = 150.0;
    peers[7].bad_body_prob = 0.3;

    // drifting peer clocks, one-step on port 0 and two-step on ports 4 and 5
    if (drift) begin
      peers[0].clock.drift_ppm_per_ms = DRIFT_PPM_PER_MS;
      peers[4].clock.drift_ppm_per_ms = DRIFT_PPM_PER_MS;
      peers[5].clock.ppm = -25.0;
      peers[5].clock.drift_ppm_per_ms = -DRIFT_PPM_PER_MS;
    end

    // doubled delays at both ends of the range and past them, the old 32-bit ends, a negative and an
    // ordinary one
    target_plan = '{
        2 * longint'(LINK_DELAY_LIMIT),
        2 * longint'(LINK_DELAY_LIMIT) + 1,
        2 * longint'(LINK_DELAY_LIMIT) + 2,
        64'sd1 <<< 50,
        -2 * longint'(LINK_DELAY_LIMIT),
        -2 * longint'(LINK_DELAY_LIMIT) - 1,
        -(64'sd1 <<< 50),
        64'sd4294967296,
        -64'sd4294967297,
        -64'sd2000,
        64'sd131072000
    };

    foreach (tx_seen[p]) begin
      tx_seen[p]  = env.pcs_tx_mon[p].frames.size();
      rx_seen[p]  = env.rx_in_mon[p].frames.size();
      two_step[p] = 0;
    end
    enable_peers(two_step);
    stop_edge = env.edge_count + INTERVAL * LAUNCHES + INTERVAL / 2;

    // run on until every port launched a little while ago, then stop the requesters between launches
    while (env.edge_count < stop_edge + INTERVAL || !all_launched_recently(
        last_launch
    )) begin
      run_edges(1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit observed = p >= observed_base && p < observed_base + NUM_DOMAINS;
        bit answering = env.edge_count < stop_edge;

        // the link delay registers in the middle of each interval, against the model at that moment
        if (status_edge[p] != 0 && env.edge_count == status_edge[p]) begin
          status_port.push_back(p);
          status_tag.push_back(next_tag);
          status_valid.push_back(requesters[p].link_valid);
          status_saturated.push_back(requesters[p].link_saturated);
          status_count.push_back(requesters[p].results % 256);
          status_delay.push_back(requesters[p].link_delay);
          env.host.read(port_reg(p, PORT_PEER_STATUS), next_tag);
          env.host.read(port_reg(p, PORT_LINK_DELAY), next_tag + 1);
          env.host.read(port_reg(p, PORT_PEER_STATUS), next_tag + 2);
          next_tag += 3;
        end

        // answers, strays, Syncs and Follow_Ups in wire order
        while (rx_seen[p] < env.rx_in_mon[p].frames.size()) begin
          fz_xgmii_frame arrived = env.rx_in_mon[p].frames[rx_seen[p]];
          fz_bytes_t data = arrived.data;
          fz_rx_result rx = rx_model.predict(p, data, 0, cfg, arrived.capture, 0);
          rx_seen[p]++;
          if (!rx.is_ptp || rx.drop != DROP_NONE) continue;
          case (rx.ptp.msg_type)
            MSG_PDELAY_RESP: void'(requesters[p].on_resp(rx.ptp, rx.tb, rx.insert, rx.entry.count));
            MSG_PDELAY_RESP_FU: void'(requesters[p].on_follow_up(rx.ptp, rx.tb));
            MSG_SYNC: begin
              sync_rx[p] = rx;
              syncs_seen[p]++;
            end
            default: ;
          endcase

          // the Sync half completes with the one-step Sync or the Follow_Up
          if (observed && ((rx.ptp.msg_type == MSG_SYNC && !masters[p].two_step) ||
                           (rx.ptp.msg_type == MSG_FOLLOW_UP && masters[p].two_step))) begin
            fz_exchange exchange = new();
            int k = syncs_seen[p] - 1;
            fz_ptp_msg precise = masters[p].two_step ? masters[p].sent_follow_ups[k].ptp : masters[p].sent_syncs[k].ptp;
            if (rx.ptp.msg_type == MSG_FOLLOW_UP) follow_ups_seen[p]++;
            env.checks.check(sync_rx[p] != null && sync_rx[p].insert, $sformatf(
                             "port %0d Sync %0d timestamped for its slave context", p, k));
            exchange.t1.sec = precise.ts_sec;
            exchange.t1.ns = 30'(precise.ts_ns);
            exchange.t1.frac = 0;
            exchange.t2 = sync_rx[p].entry.ts;
            exchange.c_sync = masters[p].sent_syncs[k].ptp.correction;
            exchange.c_follow_up = masters[p].two_step ? masters[p].sent_follow_ups[k].ptp.correction : 0;
            exchange.asymmetry = cfg.port[p].asymmetry;
            exchange.epoch = sync_rx[p].entry.epoch;
            exchange.tb = fz_tb_t'(p - observed_base);
            env.checks.check(requesters[p].link_valid, $sformatf(
                             "port %0d link delay valid at Sync %0d", p, k));
            expected_meas[p-observed_base].push_back(exchange.p2p(requesters[p].link_delay));
          end
        end

        // launches against the generator's rules, each answered by the peer, and a Sync later in the
        // interval on an observed port once the model holds a valid link delay
        while (tx_seen[p] < env.pcs_tx_mon[p].frames.size()) begin
          fz_xgmii_frame left = env.pcs_tx_mon[p].frames[tx_seen[p]];
          fz_bytes_t data = left.data;
          fz_parsed parsed = parse_with_fcs(data);
          fz_tx_result tx;
          tx_seen[p]++;
          if (!parsed.is_ptp || parsed.ptp.msg_type != MSG_PDELAY_REQ) continue;
          env.checks.check(data == with_fcs(gen_frame(cfg, request_desc(p, launches[p]))),
                           $sformatf(
                           "port %0d Pdelay_Req %0d equals the generator's frame", p, launches[p]));
          launches[p]++;
          last_launch[p] = left.start_cycle;
          tx = tx_model.predict(p, data, 0, cfg, left.capture, '0);
          env.checks.check(tx.insert && tx.consumer == CONS_P2P, $sformatf(
                           "port %0d Pdelay_Req inserted for the peer-delay unit", p));
          if (observed && answering && requesters[p].link_valid)
            masters[p].send_sync(env.rx_gen[p], left.start_cycle + SYNC_AFTER);
          requesters[p].on_launch(parsed.ptp.sequence_id);
          requesters[p].on_t1(parsed.ptp.sequence_id, 1, tx.entry.count);
          if (peers[p].use_target) begin
            if (target_plan.size() == 0) peers[p].use_target = 0;
            else peers[p].target_doubled = target_plan.pop_front();
          end
          if (answering) begin
            void'(peers[p].respond(env.rx_gen[p], left.data, left.start_cycle, tx.entry.count));
            status_edge[p] = left.start_cycle + 3_000;
          end
        end
      end
    end

    run_until_idle(20_000);
    foreach (status_port[i]) begin
      logic [31:0] first = read_result(status_tag[i]);
      logic [31:0] low = read_result(status_tag[i] + 1);
      logic [31:0] second = read_result(status_tag[i] + 2);
      fz_link_delay_t seen = {first[31:24], low};
      env.checks.check(
          first == second && first[0] == status_valid[i] && first[1] == status_saturated[i] &&
                       first[15:8] == 8'(status_count[i]) && (!status_valid[i] || seen == status_delay[i]),
          $sformatf(
          "port %0d link delay registers %08h %08h %08h, model valid %0d saturated %0d count %0d delay %0d",
          status_port[i],
          first,
          low,
          second,
          status_valid[i],
          status_saturated[i],
          status_count[i],
          status_delay[i]
          ));
    end
    env.checks.check(status_port.size() >= NUM_PORTS * (LAUNCHES - 2), $sformatf(
                     "%0d link delay register reads checked", status_port.size()));

    stop_requesters_and_read_counters();

    // discard counters of every port against the model
    for (int p = 0; p < NUM_PORTS; p++) begin
      int model_counts[8];
      check_peer_discards(p, model_counts);
      for (int k = 0; k < 8; k++) exercised[k] += model_counts[k];
    end
    for (int k = 0; k < 8; k++)
      env.checks.check(
          exercised[k] > 0, $sformatf(
          "peer-delay counter %0d exercised %0d times", CNT_PDELAY_RESP_LOST + k, exercised[k]));

    // every measurement of the observed ports against the model
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      int p = observed_base + t;
      env.checks.check(
          seen_meas[t].size() == expected_meas[t].size() && expected_meas[t].size() >= LAUNCHES / 2,
          $sformatf(
          "port %0d: %0d measurements taken, model %0d",
          p,
          seen_meas[t].size(),
          expected_meas[t].size()
          ));
      if (seen_meas[t].size() != expected_meas[t].size()) begin
        for (int i = 0; i < seen_meas[t].size(); i++)
        env.checks.note($sformatf("port %0d seen delay %0d", p, seen_meas[t][i].delay));
        for (int i = 0; i < expected_meas[t].size(); i++)
        env.checks.note($sformatf("port %0d model delay %0d", p, expected_meas[t][i].delay));
      end
      for (int i = 0; i < expected_meas[t].size() && i < seen_meas[t].size(); i++) begin
        env.checks.check(
            seen_meas[t][i] == expected_meas[t][i], $sformatf(
            "port %0d measurement %0d: seen %p model %p", p, i, seen_meas[t][i], expected_meas[t][i]
            ));
        if (seen_meas[t][i] == expected_meas[t][i] && expected_meas[t][i].delay == 2 * longint'(LINK_DELAY_LIMIT))
          saw_max = 1;
        if (seen_meas[t][i] == expected_meas[t][i] && expected_meas[t][i].delay == -2 * longint'(LINK_DELAY_LIMIT))
          saw_min = 1;
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      env.checks.check(launches[p] >= LAUNCHES - 1, $sformatf(
                       "port %0d launched %0d times", p, launches[p]));
      env.checks.check(requesters[p].computed > 0, $sformatf(
                       "port %0d: %0d exchanges computed", p, requesters[p].computed));
      env.checks.note($sformatf(
                      "port %0d: %0d launches, %0d computed, %0d saturated; peer lost %0d+%0d, late %0d, foreign %0d+%0d, swapped %0d",
                      p,
                      launches[p],
                      requesters[p].computed,
                      requesters[p].saturated,
                      peers[p].from_block.losses,
                      peers[p].to_block.losses,
                      peers[p].late_sent,
                      peers[p].foreign_sent,
                      peers[p].foreign_follow_ups_sent,
                      peers[p].swapped
                      ));
    end

    // the model against the true link on the plain ports: the measured delays near the sampled ones
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      int p = observed_base + t;
      if (peers[p].clock.ppm != 0.0 || peers[p].clock.drift_ppm_per_ms != 0.0 || p == 3) continue;
      for (int i = 0; i < seen_meas[t].size(); i++) begin
        real seen_ns = real'(seen_meas[t][i].delay) / 131072.0;
        foreach (peers[p].records[k]) begin
          real true_ns = (peers[p].records[k].delay_in_ns + peers[p].records[k].delay_out_ns) / 2.0;
          if (seen_ns - true_ns < TRUE_DELAY_LIMIT_NS && true_ns - seen_ns < TRUE_DELAY_LIMIT_NS) begin
            true_checked++;
            break;
          end
        end
      end
    end
    env.checks.check(true_checked > 0, $sformatf(
                     "%0d measured link delays match a sampled true delay", true_checked));

    // the range ends reach the servo on the targeted port, and the values past them are discarded
    if (observed_base == 0) begin
      env.checks.check(saw_max && saw_min, $sformatf(
                       "range ends seen on port 3: largest %0d, smallest %0d", saw_max, saw_min));
      env.checks.check(requesters[3].saturated >= 4, $sformatf(
                       "port 3: %0d exchanges past the range saturated", requesters[3].saturated));
    end
  endtask

  function automatic bit all_launched_recently(longint unsigned last_launch[NUM_PORTS]);
    foreach (last_launch[p])
    if (env.edge_count < last_launch[p] + 200 || env.edge_count > last_launch[p] + 2_000) return 0;
    return 1;
  endfunction

  // a peer clock off the nominal rate scales the round trip it measures
  function automatic real rate_limit(int port, longint unsigned request_edge,
                                     longint unsigned response_edge);
    real round_trip_ns = real'(response_edge - request_edge) * 3.2 + 2.0 * peers[port].from_block.delay_ns +
        2.0 * peers[port].to_block.delay_ns;
    return TRUE_DELAY_LIMIT_NS + peers[port].clock.ppm * 1.0e-6 * round_trip_ns;
  endfunction

  // responder on all eight ports against requester peers, one-step on 0 to 3 and two-step on 4 to 7
  task automatic case_responder();
    int rx_seen[NUM_PORTS];
    int tx_seen[NUM_PORTS];
    int requests_sent[NUM_PORTS];
    int answered[NUM_PORTS];
    int follow_ups[NUM_PORTS];
    int latency_checked = 0;
    int worst_latency = 0;
    bit two_step[NUM_PORTS];
    fz_rx_result request_rx[NUM_PORTS][$];
    longint unsigned request_edge[NUM_PORTS][$];
    fz_tx_result response_tx[NUM_PORTS][$];
    longint unsigned response_edge[NUM_PORTS][$];
    longint unsigned next_request[NUM_PORTS];
    longint unsigned stop_edge;
    int cpu_seen;

    base_config();
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].pdelay_interval = 32'hFFFF_FFFF;
    configure_with_peers();
    foreach (peers[p]) begin
      peers[p].from_block.delay_ns = 200.0 + 700.0 * p;
      peers[p].to_block.delay_ns = 200.0 + 650.0 * p;
      peers[p].clock.ppm = (p % 3 == 0) ? 0.0 : 10.0 * p;
      two_step[p] = p >= 4;
      rx_seen[p] = env.rx_in_mon[p].frames.size();
      tx_seen[p] = env.pcs_tx_mon[p].frames.size();
      next_request[p] = env.edge_count + 2_000 + 37 * p;
    end
    cpu_seen = env.cpu_out.frames.size();
    enable_peers(two_step);
    foreach (next_request[p]) next_request[p] = env.edge_count + 500 + 37 * p;
    stop_edge = env.edge_count + 3_000 * LAUNCHES;

    while (env.edge_count < stop_edge + 4_000) begin
      run_edges(1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (env.edge_count >= next_request[p] && env.edge_count < stop_edge) begin
          peers[p].request(env.rx_gen[p], env.edge_count + 20);
          requests_sent[p]++;
          next_request[p] = env.edge_count + 3_000;
        end
        while (rx_seen[p] < env.rx_in_mon[p].frames.size()) begin
          fz_xgmii_frame arrived = env.rx_in_mon[p].frames[rx_seen[p]];
          fz_bytes_t data = arrived.data;
          fz_rx_result rx = rx_model.predict(p, data, 0, cfg, arrived.capture, 0);
          rx_seen[p]++;
          if (rx.is_ptp && rx.ptp.msg_type == MSG_PDELAY_REQ) begin
            request_rx[p].push_back(rx);
            request_edge[p].push_back(arrived.start_cycle);
          end
        end
        while (tx_seen[p] < env.pcs_tx_mon[p].frames.size()) begin
          fz_xgmii_frame left = env.pcs_tx_mon[p].frames[tx_seen[p]];
          fz_bytes_t data = left.data;
          fz_parsed parsed = parse_with_fcs(data);
          tx_seen[p]++;
          if (!parsed.is_ptp) continue;
          if (parsed.ptp.msg_type == MSG_PDELAY_RESP) begin
            int k = answered[p];
            fz_bytes_t expected;
            fz_tx_result tx;
            answered[p]++;
            if (k >= request_rx[p].size()) begin
              env.checks.check(0, $sformatf("port %0d: Pdelay_Resp %0d with no request", p, k));
              continue;
            end
            expected = with_fcs(gen_frame(cfg, answer_desc(p, request_rx[p][k], two_step[p])));
            tx = tx_model.predict(p, expected, 0, cfg, left.capture, '0);
            env.checks.check(data == tx.out, $sformatf(
                             "port %0d Pdelay_Resp %0d equals the model", p, k));
            env.checks.check(request_rx[p][k].insert, $sformatf(
                             "port %0d Pdelay_Req %0d timestamped", p, k));
            response_tx[p].push_back(tx);
            response_edge[p].push_back(left.start_cycle);
            if (!two_step[p]) begin
              real measured = peers[p].measured_ns(
                  k,
                  request_edge[p][k],
                  left.start_cycle,
                  parsed.ptp.correction,
                  0,
                  0,
                  peers[p].from_block.delay_ns
              );
              real true_ns = (peers[p].from_block.delay_ns + peers[p].to_block.delay_ns) / 2.0;
              real limit = rate_limit(p, request_edge[p][k], left.start_cycle);
              env.checks.check(measured - true_ns < limit && true_ns - measured < limit, $sformatf(
                               "port %0d one-step requester measures %0.4f ns, link %0.4f ns",
                               p,
                               measured,
                               true_ns
                               ));
            end
          end
        end
      end

      // follow-ups on the generated stream, against the model and the latency bound
      while (cpu_seen < env.cpu_out.frames.size()) begin
        fz_stream_frame generated = env.cpu_out.frames[cpu_seen];
        fz_bytes_t body = generated.data;
        fz_parsed parsed = parse_frame(body);
        int p = generated.port;
        int k = follow_ups[p];
        cpu_seen++;
        if (!parsed.is_ptp || parsed.ptp.msg_type != MSG_PDELAY_RESP_FU) continue;
        follow_ups[p]++;
        if (k >= response_tx[p].size()) begin
          env.checks.check(0, $sformatf("port %0d: follow-up %0d before its Pdelay_Resp left", p, k
                           ));
          continue;
        end
        begin
          fz_gen_desc_t desc = answer_desc(p, request_rx[p][k], 0);
          int latency = int'(generated.last_cycle - response_edge[p][k]);
          real measured;
          real true_ns = (peers[p].from_block.delay_ns + peers[p].to_block.delay_ns) / 2.0;
          real limit;
          desc.kind = GEN_PDELAY_RESP_FU;
          desc.correction = fz_corr_t'(request_rx[p][k].ptp.correction) + response_tx[p][k].entry.count;
          env.checks.check(generated.data == gen_frame(cfg, desc), $sformatf(
                           "port %0d Pdelay_Resp_Follow_Up %0d equals the model", p, k));
          env.checks.check(latency <= FOLLOW_UP_LIMIT, $sformatf(
                           "port %0d follow-up %0d: last beat %0d cycles after the Pdelay_Resp left",
                           p,
                           k,
                           latency
                           ));
          if (latency > worst_latency) worst_latency = latency;
          latency_checked++;
          measured = peers[p].measured_ns(
              k,
              request_edge[p][k],
              response_edge[p][k],
              0,
              1,
              parsed.ptp.correction,
              peers[p].from_block.delay_ns
          );
          limit = rate_limit(p, request_edge[p][k], response_edge[p][k]);
          env.checks.check(
              measured - true_ns < limit && true_ns - measured < limit, $sformatf(
              "port %0d two-step requester measures %0.4f ns, link %0.4f ns", p, measured, true_ns
              ));
        end
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      env.checks.check(
          requests_sent[p] > 0 && answered[p] == requests_sent[p], $sformatf(
          "port %0d: %0d Pdelay_Resp for %0d requests", p, answered[p], requests_sent[p]));
      if (two_step[p])
        env.checks.check(
            follow_ups[p] == requests_sent[p], $sformatf(
            "port %0d: %0d follow-ups for %0d requests", p, follow_ups[p], requests_sent[p]));
    end
    env.checks.check(latency_checked > 0, $sformatf(
                     "%0d follow-up latencies checked", latency_checked));
    env.checks.note($sformatf(
                    "worst follow-up latency %0d cycles over %0d", worst_latency, latency_checked));
  endtask

  // P2P transparent time bases: transit Syncs gain residence, asymmetry and the ingress link delay, and
  // peer-delay frames of a P2P time base pass as link-local messages
  task automatic case_transparent();
    localparam logic [7:0] DOMAIN_TRANSIT = DOMAIN_PEER + 8'd1;
    localparam int TB_TRANSIT = 1;
    int tx_seen[NUM_PORTS];
    int rx_seen[NUM_PORTS];
    int mac_seen[NUM_PORTS];
    int launches[NUM_PORTS];
    int copies_checked = 0;
    int follow_ups_checked = 0;
    int peer_frames_checked = 0;
    int responses_checked = 0;
    int syncs_sent = 0;
    bit two_step[NUM_PORTS];
    fz_bytes_t sync_in[int];
    fz_rx_result sync_rx[int];
    longint unsigned sync_edge[int];
    int sync_port[int];
    fz_bytes_t follow_up_in[int];
    fz_rx_result request_rx[NUM_PORTS][$];
    int answered[NUM_PORTS];
    longint unsigned stop_edge;

    base_config();
    cfg.tb[TB_PEER].tc_mode = TC_P2P;
    map_time_base(TB_TRANSIT, DOMAIN_TRANSIT);
    cfg.tb[TB_TRANSIT].tc_mode = TC_P2P;
    for (int p = 0; p < NUM_PORTS; p++)
      cfg.port[p].asymmetry = 32'($urandom_range(0, 1 << 24)) - 32'(1 << 23);
    configure_with_peers();
    env.switch_model.flood_domain[DOMAIN_TRANSIT] = 1;

    foreach (peers[p]) begin
      peers[p].two_step = p % 2;
      peers[p].from_block.delay_ns = 400.0 + 90.0 * p;
      peers[p].to_block.delay_ns = 380.0 + 110.0 * p;
      peers[p].from_block.mean_variation_ns = 30.0;
      peers[p].to_block.mean_variation_ns = 30.0;
      tx_seen[p] = env.pcs_tx_mon[p].frames.size();
      rx_seen[p] = env.rx_in_mon[p].frames.size();
      mac_seen[p] = env.mac_rx_mon[p].frames.size();
      two_step[p] = p >= 4;
    end
    enable_peers(two_step);
    stop_edge = env.edge_count + INTERVAL * LAUNCHES;

    while (env.edge_count < stop_edge + INTERVAL) begin
      bit answering = env.edge_count < stop_edge;
      run_edges(1);
      for (int p = 0; p < NUM_PORTS; p++) begin

        // arrivals: peer answers and requests to the model, transit Syncs with the link delay in force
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
            MSG_PDELAY_REQ: request_rx[p].push_back(rx);
            MSG_SYNC: begin
              env.checks.check(
                  requesters[p].link_valid, $sformatf(
                  "port %0d link delay valid at transit Sync %0d", p, rx.ptp.sequence_id));
              sync_in[rx.ptp.sequence_id]   = data;
              sync_rx[rx.ptp.sequence_id]   = rx;
              sync_edge[rx.ptp.sequence_id] = arrived.start_cycle;
            end
            MSG_FOLLOW_UP: follow_up_in[rx.ptp.sequence_id] = data;
            default: ;
          endcase
        end

        // peer-delay frames reach the MAC as they arrived
        while (mac_seen[p] < env.mac_rx_mon[p].frames.size()) begin
          fz_xgmii_frame passed = env.mac_rx_mon[p].frames[mac_seen[p]];
          fz_parsed parsed = parse_with_fcs(passed.data);
          mac_seen[p]++;
          if (!parsed.is_ptp || !(parsed.ptp.msg_type inside {MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FU}))
            continue;
          begin
            bit found = 0;
            for (int i = rx_seen[p] - 1; i >= 0 && !found; i--)
            if (env.rx_in_mon[p].frames[i].data == passed.data) found = 1;
            env.checks.check(found, $sformatf(
                             "port %0d peer-delay message type %0h passes the receive shim unchanged",
                             p,
                             parsed.ptp.msg_type
                             ));
            peer_frames_checked++;
          end
        end

        // departures: own Pdelay_Req as generated, responder answers against the model, transit copies
        while (tx_seen[p] < env.pcs_tx_mon[p].frames.size()) begin
          fz_xgmii_frame left = env.pcs_tx_mon[p].frames[tx_seen[p]];
          fz_bytes_t data = left.data;
          fz_parsed parsed = parse_with_fcs(data);
          tx_seen[p]++;
          if (!parsed.is_ptp) continue;
          if (parsed.ptp.msg_type == MSG_PDELAY_REQ) begin
            fz_tx_result tx = tx_model.predict(p, data, 0, cfg, left.capture, '0);
            env.checks.check(
                data == with_fcs(gen_frame(cfg, request_desc(p, launches[p]))), $sformatf(
                "port %0d Pdelay_Req %0d leaves as generated in a P2P time base", p, launches[p]));
            launches[p]++;
            requesters[p].on_launch(parsed.ptp.sequence_id);
            requesters[p].on_t1(parsed.ptp.sequence_id, 1, tx.entry.count);
            if (answering) begin
              void'(peers[p].respond(env.rx_gen[p], data, left.start_cycle, tx.entry.count));
              peers[p].request(env.rx_gen[p], left.start_cycle + 1_500);

              // a Sync into one port per launch of port 0, once every port has a link delay
              if (p == 0 && launches[0] > 2) begin
                int ingress = syncs_sent % NUM_PORTS;
                masters[ingress].domain = DOMAIN_TRANSIT;
                masters[ingress].sync_sequence = 16'(syncs_sent);
                masters[ingress].send_sync(env.rx_gen[ingress], left.start_cycle + SYNC_AFTER);
                sync_port[syncs_sent] = ingress;
                syncs_sent++;
              end
            end
          end else if (parsed.ptp.msg_type == MSG_PDELAY_RESP) begin
            int k = answered[p]++;
            fz_bytes_t expected;
            fz_tx_result tx;
            if (k >= request_rx[p].size()) begin
              env.checks.check(0, $sformatf("port %0d: Pdelay_Resp %0d with no request", p, k));
              continue;
            end
            expected = with_fcs(gen_frame(cfg, answer_desc(p, request_rx[p][k], two_step[p])));
            tx = tx_model.predict(p, expected, 0, cfg, left.capture, '0);
            env.checks.check(
                data == tx.out && !tx.transparent, $sformatf(
                "port %0d Pdelay_Resp %0d in a P2P time base equals the own-message model", p, k));
            responses_checked++;
          end else if (parsed.ptp.msg_type == MSG_SYNC && parsed.ptp.domain == DOMAIN_TRANSIT) begin
            int seq_number = parsed.ptp.sequence_id;
            int ingress;
            fz_rx_result rx;
            fz_tx_result tx;
            fz_corr_t expected;
            fz_bytes_t entered;
            if (!sync_rx.exists(seq_number)) begin
              env.checks.check(0, $sformatf(
                               "port %0d: transit Sync %0d that never entered", p, seq_number));
              continue;
            end
            ingress = sync_port[seq_number];
            rx = sync_rx[seq_number];
            tx = tx_model.predict(p, rx.out, 0, cfg, left.capture, '0);
            env.checks.check(
                data == tx.out, $sformatf(
                "port %0d transit Sync %0d from port %0d equals the model", p, seq_number, ingress
                ));
            entered = sync_in[seq_number];
            expected = fz_corr_t'(get64(entered, rx.ptp_off + 8)) +
                expected_residence(ingress, sync_edge[seq_number], p, left.start_cycle) + fz_corr_t'
                (signed'(cfg.port[ingress].asymmetry)) + fz_corr_t'(requesters[ingress].link_delay);
            env.checks.check(fz_corr_t'(parsed.ptp.correction) == expected, $sformatf(
                             "port %0d transit Sync %0d from port %0d: correctionField %0d, expected %0d",
                             p,
                             seq_number,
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
    end

    env.checks.check(copies_checked == syncs_sent * (NUM_PORTS - 1) && syncs_sent > 0, $sformatf(
                     "%0d transit copies checked for %0d Syncs", copies_checked, syncs_sent));
    env.checks.check(follow_ups_checked > 0, $sformatf(
                     "%0d transit Follow_Ups checked", follow_ups_checked));
    env.checks.check(peer_frames_checked > 0, $sformatf(
                     "%0d peer-delay frames checked at the MAC", peer_frames_checked));
    env.checks.check(responses_checked > 0, $sformatf(
                     "%0d responder answers checked", responses_checked));
    env.checks.note($sformatf(
                    "%0d transit Syncs, %0d copies, %0d Follow_Ups, %0d peer-delay frames at the MAC, %0d answers",
                    syncs_sent,
                    copies_checked,
                    follow_ups_checked,
                    peer_frames_checked,
                    responses_checked
                    ));
    for (int p = 0; p < NUM_PORTS; p++)
      env.checks.check(requesters[p].computed > LAUNCHES / 2, $sformatf(
                       "port %0d: %0d peer-delay exchanges computed in a P2P time base",
                       p,
                       requesters[p].computed
                       ));
  endtask

  task automatic run_test();
    start($sformatf("tb_p2p_%0d", CASE));
    case (CASE)
      1: case_requester(0);
      2: case_responder();
      3: case_requester(4);
      4: case_transparent();
      5: case_requester(0, 1);
      default: $fatal(1, "tb_p2p: no case %0d", CASE);
    endcase
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
