module tb_slaves;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd4;
  localparam int SYNC_INTERVAL = 8192;
  localparam int ROUNDS = 8;
  localparam int CROWD_PORT = 0;
  localparam int CROWD = 32;
  localparam int REQUEST_AFTER = 2_000;
  localparam int RESPONSE_LIMIT = 6_250;
  localparam real DELAY_LIMIT_NS = 0.01;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;
  fz_slave slaves[NUM_PORTS][$];

  `include "fz_tb_tasks.svh"

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | p;
      cfg.ctx[p][TB].role = ROLE_DISABLED;
      cfg.ctx[p][TB].two_step = p % 2 == 0;
      cfg.ctx[p][TB].sync_interval = SYNC_INTERVAL;
      cfg.ctx[p][TB].sync_phase = 300 + 400 * p;
      cfg.ctx[p][TB].log_sync_interval = 8'hFD;
      cfg.ctx[p][TB].log_delay_req_interval = 8'h00;
    end
  endfunction

  task automatic run_test();
    int tx_seen[NUM_PORTS];
    int rx_seen[NUM_PORTS];
    int requests = 0;
    int answered = 0;
    int invariant_checked = 0;
    int one_step_checked = 0;
    int delays_checked = 0;
    longint unsigned worst = 0;
    fz_ts_t sync_egress[NUM_PORTS][int];
    longint unsigned end_edge;

    harness_setup("tb_slaves");
    watchdog_edges = RESET_DRAIN_CYCLES + 64'(ROUNDS + 10) * SYNC_INTERVAL;
    rx_model = new();
    tx_model = new();
    writer = new(env.host);
    env.use_switch = 1;
    env.cpu_out.ready_percent = 100;
    setup_config();
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    wait_reset_drain();

    // 32 slaves behind one port, one behind each of the others, each with its own clock and path
    for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < (p == CROWD_PORT ? CROWD : 1); k++) begin
        fz_slave slave = new();
        slave.domain = DOMAIN;
        slave.clock_id = 64'h0011_22FF_FE00_0000 | (64'(p) << 8) | 64'(k);
        slave.clock.offset_ns = 2.0e9 + 1.0e6 * p + 1_000.0 * k;
        slave.delay_ms_ns = 300.0 + 37.0 * k + 100.0 * p;
        slave.delay_sm_ns = 280.0 + 41.0 * k + 90.0 * p;
        slave.tx_latency_ns = real'(cfg.port[p].tx_latency) / 65536.0;
        slave.rx_latency_ns = real'(cfg.port[p].rx_latency) / 65536.0;
        slaves[p].push_back(slave);
      end
    for (int p = 0; p < NUM_PORTS; p++) begin
      tx_seen[p] = env.pcs_tx_mon[p].frames.size();
      rx_seen[p] = env.rx_in_mon[p].frames.size();
      cfg.ctx[p][TB].role = ROLE_MASTER;
      env.host.write(ctx_reg(p, TB, 16'h00), ROLE_MASTER);
    end

    // every Sync on the link reaches the port's slaves, which all send a Delay_Req a while later
    end_edge = env.edge_count + 64'(ROUNDS) * SYNC_INTERVAL;
    while (env.edge_count < end_edge + SYNC_INTERVAL) begin
      run_edges(1);
      for (int p = 0; p < NUM_PORTS; p++)
      while (rx_seen[p] < env.rx_in_mon[p].frames.size()) begin
        fz_xgmii_frame arrived = env.rx_in_mon[p].frames[rx_seen[p]];
        fz_bytes_t body = strip_fcs(arrived.data);
        fz_parsed parsed = parse_frame(body);
        rx_seen[p]++;
        if (parsed.is_ptp && parsed.ptp.msg_type == MSG_DELAY_REQ)
          foreach (slaves[p][k])
          if (slaves[p][k].clock_id == parsed.ptp.clock_id) slaves[p][k].sent_at(arrived.start_cycle);
      end
      for (int p = 0; p < NUM_PORTS; p++)
      while (tx_seen[p] < env.pcs_tx_mon[p].frames.size()) begin
        fz_xgmii_frame left = env.pcs_tx_mon[p].frames[tx_seen[p]];
        fz_bytes_t data = left.data;
        fz_tx_result tx = tx_model.predict(p, data, 0, cfg, left.capture, '0);
        fz_parsed parsed;
        fz_bytes_t body = strip_fcs(data);
        tx_seen[p]++;
        parsed = parse_frame(body);
        if (!parsed.is_ptp || parsed.ptp.domain != DOMAIN) continue;
        case (parsed.ptp.msg_type)
          MSG_SYNC: begin
            sync_egress[p][parsed.ptp.sequence_id] = tx.egress;
            if (!parsed.ptp.two_step()) begin
              s128_t total = (s128_t'(parsed.ptp.ts_sec) * 1_000_000_000 + s128_t'(parsed.ptp.ts_ns)) * 65536 +
                  s128_t'(parsed.ptp.correction);
              env.checks.check(total == ts_units(tx.egress), $sformatf(
                               "port %0d one-step Sync %0d carries its egress time", p, parsed.ptp.sequence_id));
              one_step_checked++;
            end
            foreach (slaves[p][k]) slaves[p][k].on_event_message(parsed.ptp, left.start_cycle);
            if (env.edge_count < end_edge)
              foreach (slaves[p][k])
              push_in_order(env.rx_gen[p], slaves[p][k].delay_req(left.start_cycle + REQUEST_AFTER));
          end
          MSG_FOLLOW_UP: begin
            s128_t total = (s128_t'(parsed.ptp.ts_sec) * 1_000_000_000 + s128_t'(parsed.ptp.ts_ns)) * 65536 +
                s128_t'(parsed.ptp.correction);
            env.checks.check(sync_egress[p].exists(parsed.ptp.sequence_id) && total == ts_units(
                             sync_egress[p][parsed.ptp.sequence_id]), $sformatf(
                             "port %0d Follow_Up %0d: preciseOriginTimestamp plus correctionField is the Sync egress time",
                             p,
                             parsed.ptp.sequence_id
                             ));
            invariant_checked++;
            foreach (slaves[p][k]) slaves[p][k].on_event_message(parsed.ptp, left.start_cycle);
          end
          MSG_DELAY_RESP: begin
            int takers = 0;
            foreach (slaves[p][k]) if (slaves[p][k].on_delay_resp(parsed.ptp)) takers++;
            env.checks.check(takers == 1, $sformatf(
                             "port %0d Delay_Resp %0d for %016h taken by %0d slaves",
                             p,
                             parsed.ptp.sequence_id,
                             parsed.ptp.req_clock_id,
                             takers
                             ));
          end
          default: ;
        endcase
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) env.host.write(ctx_reg(p, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);

    // each Delay_Req answered once on the generated stream, with its own identity and t4, in time
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit used[int];
      foreach (env.rx_in_mon[p].frames[i]) begin
        fz_xgmii_frame arrived = env.rx_in_mon[p].frames[i];
        fz_bytes_t data = arrived.data;
        fz_rx_result rx = rx_model.predict(p, data, 0, cfg, arrived.capture, 0);
        fz_gen_desc_t desc = '0;
        fz_bytes_t expected;
        int found = 0;
        if (!rx.is_ptp || rx.ptp.msg_type != MSG_DELAY_REQ) continue;
        requests++;
        env.checks.check(rx.insert, $sformatf("port %0d Delay_Req inserted for the responder", p));
        desc.kind = GEN_DELAY_RESP;
        desc.port = fz_port_t'(p);
        desc.tb = fz_tb_t'(TB);
        desc.sequence_id = rx.ptp.sequence_id;
        desc.log_interval = cfg.ctx[p][TB].log_delay_req_interval;
        desc.correction = fz_corr_t'(rx.ptp.correction);
        desc.timestamp = rx.entry.ts;
        desc.requesting = {rx.ptp.clock_id, rx.ptp.port_num};
        expected = gen_frame(cfg, desc);
        foreach (env.cpu_out.frames[j])
        if (env.cpu_out.frames[j].port == p && env.cpu_out.frames[j].data == expected) begin
          longint unsigned latency = env.cpu_out.frames[j].last_cycle - arrived.start_cycle;
          found++;
          env.checks.check(!used.exists(j), $sformatf("port %0d Delay_Resp %0d used once", p, j));
          used[j] = 1;
          env.checks.check(latency <= RESPONSE_LIMIT, $sformatf(
                           "port %0d Delay_Req %0d from %016h answered %0d cycles after it arrived",
                           p,
                           rx.ptp.sequence_id,
                           rx.ptp.clock_id,
                           latency
                           ));
          if (latency > worst) worst = latency;
        end
        env.checks.check(found == 1, $sformatf(
                         "port %0d Delay_Req %0d from %016h answered %0d times, model frame",
                         p,
                         rx.ptp.sequence_id,
                         rx.ptp.clock_id,
                         found
                         ));
        if (found == 1) answered++;
      end
    end

    // every slave's path delay from the block's timestamps
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (slaves[p][k]) begin
        real true_ns = (slaves[p][k].delay_ms_ns + slaves[p][k].delay_sm_ns) / 2.0;
        env.checks.check(slaves[p][k].responses >= ROUNDS - 1, $sformatf(
                         "port %0d slave %0d took %0d responses", p, k, slaves[p][k].responses));
        foreach (slaves[p][k].measured_ns[i]) begin
          real error = slaves[p][k].measured_ns[i] - true_ns;
          env.checks.check(error < DELAY_LIMIT_NS && error > -DELAY_LIMIT_NS, $sformatf(
                           "port %0d slave %0d exchange %0d: path delay %0.4f ns, link %0.4f ns",
                           p,
                           k,
                           i,
                           slaves[p][k].measured_ns[i],
                           true_ns
                           ));
          delays_checked++;
        end
      end

    env.checks.check(requests >= (CROWD + NUM_PORTS - 1) * (ROUNDS - 1) && answered == requests, $sformatf(
                     "%0d of %0d Delay_Req answered", answered, requests));
    env.checks.check(
        invariant_checked >= (NUM_PORTS / 2) * (ROUNDS - 1) && one_step_checked >= (NUM_PORTS / 2) * (ROUNDS - 1),
        $sformatf("%0d Follow_Ups and %0d one-step Syncs checked", invariant_checked, one_step_checked));
    env.checks.check(delays_checked > 0, $sformatf("%0d slave path delays checked", delays_checked));
    env.checks.note($sformatf(
                    "%0d Delay_Req answered, worst %0d cycles from arrival to the last beat, limit %0d",
                    answered,
                    worst,
                    RESPONSE_LIMIT
                    ));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
