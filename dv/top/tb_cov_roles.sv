module tb_cov_roles;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int TB_MASTER = 0;
  localparam int TB_SLAVE = 1;
  localparam int TB_E2E = 2;
  localparam int TB_P2P = 3;
  localparam logic [7:0] DOMAINS[NUM_DOMAINS] = '{8'd4, 8'd5, 8'd6, 8'd7};
  localparam int INTERVAL = 4096;
  localparam int ROUNDS = 5;
  localparam int LAUNCHES_MIN = 3;

  fz_cfg_t cfg;
  fz_tx_model tx_model;
  int sequence_next;

  // every port a master of one time base, one-step on even ports and two-step on odd ones, a slave
  // of another, and a transit port of an end-to-end and a peer-to-peer transparent time base
  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].map_valid = 1;
      cfg.tb[t].domain = DOMAINS[t];
    end
    cfg.tb[TB_E2E].tc_mode = TC_E2E;
    cfg.tb[TB_P2P].tc_mode = TC_P2P;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 20));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 20));
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | p;
      cfg.port[p].template_hdr.encap = fz_encap_e'(USE_IPV6 ? 1 + p % 3 : 1 + p % 2);
      cfg.port[p].template_hdr.vlans = 2'(p % 3);
      cfg.port[p].template_hdr.ipv4_src = 32'hC0A8_0010 + p;
      cfg.port[p].template_hdr.ipv6_src = 128'hFE80_0000_0000_0000_0000_0000_0000_0010 + p;
      cfg.ctx[p][TB_MASTER].role = ROLE_MASTER;
      cfg.ctx[p][TB_MASTER].two_step = p % 2 == 1;
      cfg.ctx[p][TB_MASTER].sync_interval = INTERVAL;
      cfg.ctx[p][TB_MASTER].sync_phase = 300 + 400 * p;
      cfg.ctx[p][TB_SLAVE].role = ROLE_SLAVE;
      cfg.ctx[p][TB_SLAVE].sync_interval = INTERVAL;
      cfg.ctx[p][TB_SLAVE].delay_req_interval = INTERVAL;
      cfg.ctx[p][TB_SLAVE].sync_phase = 2_000 + 200 * p;
      cfg.ctx[p][TB_SLAVE].parent = {64'h0011_22FF_FE33_4400, 16'd1};
    end
  endfunction

  function automatic fz_xgmii_frame transit_frame(int port, int tb, logic [3:0] msg_type);
    fz_frame frame = new();
    fz_xgmii_frame word_frame = new();
    frame.enc = fz_enc_e'((!USE_IPV6) ? $urandom_range(1) : $urandom_range(2));
    frame.vlans = $urandom_range(2);
    frame.tci[0] = 16'($urandom);
    frame.tci[1] = 16'($urandom);
    frame.src_mac = {16'h0200, 16'(port), 16'h0077};
    frame.ipv6_trailer = frame.enc == ENC_IPV6;
    frame.udp_csum_zero = frame.enc == ENC_IPV4 && $urandom_range(1);
    frame.ptp = new(msg_type);
    frame.ptp.domain = DOMAINS[tb];
    frame.ptp.clock_id = 64'h0011_22FF_FE55_6600 | port;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(sequence_next++);
    frame.ptp.correction = {$urandom, $urandom};
    word_frame.data = frame.build_with_fcs();
    return word_frame;
  endfunction

  // one-step Syncs of the port's own master context from the switch side: over UDP/IPv6 without
  // compensation octets, and over UDP/IPv4 with a checksum that the shim must zero
  function automatic fz_xgmii_frame own_sync(int port, fz_enc_e enc);
    fz_frame frame = new();
    fz_xgmii_frame word_frame = new();
    frame.enc = enc;
    frame.src_mac = 48'h0200_00AA_BB00 | port;
    frame.ipv6_trailer = 0;
    frame.udp_csum_zero = 0;
    frame.ptp = new(4'h0);
    frame.ptp.domain = DOMAINS[TB_MASTER];
    frame.ptp.clock_id = cfg.global_cfg.clock_id;
    frame.ptp.port_num = 16'(port + 1);
    frame.ptp.sequence_id = 16'(40_000 + sequence_next++);
    word_frame.data = frame.build_with_fcs();
    return word_frame;
  endfunction

  function automatic s128_t carried_time(fz_parsed parsed);
    return (s128_t'(parsed.ptp.ts_sec) * 1_000_000_000 + s128_t'(parsed.ptp.ts_ns)) * 65536 +
        s128_t'(parsed.ptp.correction);
  endfunction

  task automatic run_test();
    fz_config_writer writer;
    fz_ts_t sync_egress[NUM_PORTS][int];
    int one_step[NUM_PORTS];
    int follow_ups[NUM_PORTS];
    int delay_reqs[NUM_PORTS];
    int copies[NUM_DOMAINS];
    int transit_sent[NUM_DOMAINS];
    int spoiled = 0;
    int event_frames = 0;
    int first_read;
    int no_trailer_sent[NUM_PORTS];
    longint unsigned switch_edge;
    logic [31:0] drain_status;

    harness_setup("tb_cov_roles");
    tx_model = new();
    writer = new(env.host);
    env.use_switch = 1;
    env.switch_model.flood_domain[DOMAINS[TB_E2E]] = 1;
    env.switch_model.flood_domain[DOMAINS[TB_P2P]] = 1;
    setup_config();
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);

    // transit Syncs and Delay_Reqs enter every port in turn and are flooded to the others, and the
    // masters change between one-step and two-step halfway
    for (int round = 0; round < 2 * ROUNDS; round++) begin
      if (round == ROUNDS) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          cfg.ctx[p][TB_MASTER].two_step = p % 2 == 0;
          writer.port_context(p, TB_MASTER, cfg.ctx[p][TB_MASTER]);
        end
        switch_edge = env.edge_count;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.rx_gen[p].push(transit_frame(p, TB_E2E, (round % 2 == 0) ? 4'h0 : 4'h1));
        env.rx_gen[p].push(transit_frame(p, TB_P2P, 4'h0));
        transit_sent[TB_E2E]++;
        transit_sent[TB_P2P]++;
        if (USE_IPV6 && round == 1 && p % 4 == 0) begin
          env.tx_gen[p].push(own_sync(p, ENC_IPV6));
          no_trailer_sent[p]++;
        end
        if (round == 2 && p % 4 == 1) env.tx_gen[p].push(own_sync(p, ENC_IPV4));
      end
      run_edges(INTERVAL);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host.write(ctx_reg(p, TB_MASTER, 16'h00), ROLE_DISABLED);
      env.host.write(ctx_reg(p, TB_SLAVE, 16'h00), ROLE_DISABLED);
    end
    run_until_idle(100_000);
    run_edges(3_000);

    // the role writes keep every time base's window open, and with the block's own post-reset window
    // the whole run lies inside that one too
    first_read = env.host.done.size();
    env.host.read(REG_DRAIN_STATUS);
    run_until_idle(1_000);
    drain_status = env.host.done[first_read].rdata;
    env.checks.check(drain_status[0] === (env.cycle_of(env.host.done[first_read].cycle) < RESET_DRAIN_CYCLES),
                     $sformatf("post-reset drain window %s (%08h)", drain_status[0] ? "open" : "closed", drain_status));

    for (int p = 0; p < NUM_PORTS; p++)
    foreach (env.pcs_tx_mon[p].frames[i]) begin
      fz_xgmii_frame left = env.pcs_tx_mon[p].frames[i];
      fz_bytes_t body = left.data;
      fz_tx_result tx = tx_model.predict(p, left.data, 0, cfg, left.capture, '0);
      fz_parsed parsed;
      bit own;
      int tb = -1;
      repeat (4) void'(body.pop_back());
      parsed = parse_frame(body);
      if (!parsed.is_ptp) continue;
      foreach (DOMAINS[t]) if (DOMAINS[t] == parsed.ptp.domain) tb = t;
      own = {parsed.ptp.clock_id, parsed.ptp.port_num} == {cfg.global_cfg.clock_id, 16'(p + 1)};
      if (fz_is_event(parsed.ptp.msg_type) && tb >= 0) begin
        event_frames++;
        if (!fcs_ok(left.data)) begin
          spoiled++;
          env.mark_bad_xgmii(left.tag, "FCS spoiled in a drain window");
        end
      end
      if (tb == TB_MASTER && own && parsed.ptp.msg_type == MSG_SYNC) begin
        sync_egress[p][parsed.ptp.sequence_id] = tx.egress;
        // a Sync launched just before the change may leave after it
        if (left.start_cycle < switch_edge || left.start_cycle > switch_edge + 2_000)
          env.checks.check(parsed.ptp.sequence_id >= 40_000 || parsed.ptp.two_step() == ((p % 2 == 1) ^ (left.start_cycle > switch_edge)),
                           $sformatf("port %0d Sync %0d two-step flag as configured", p, parsed.ptp.sequence_id));
        if (!parsed.ptp.two_step() && parsed.ptp.sequence_id < 40_000) begin
          env.checks.check(carried_time(parsed) == ts_units(tx.egress), $sformatf(
                           "port %0d one-step Sync %0d carries its egress time", p, parsed.ptp.sequence_id));
          one_step[p]++;
        end
      end
      if (tb == TB_MASTER && own && parsed.ptp.msg_type == MSG_FOLLOW_UP) begin
        env.checks.check(sync_egress[p].exists(parsed.ptp.sequence_id) && carried_time(parsed) == ts_units(
                         sync_egress[p][parsed.ptp.sequence_id]), $sformatf(
                         "port %0d Follow_Up %0d carries the egress time of its Sync", p, parsed.ptp.sequence_id));
        follow_ups[p]++;
      end
      if (tb == TB_SLAVE && parsed.ptp.msg_type == MSG_DELAY_REQ) begin
        env.checks.check(own, $sformatf("port %0d Delay_Req %0d from the port's own identity", p,
                                        parsed.ptp.sequence_id));
        delay_reqs[p]++;
      end
      if (tb inside {TB_E2E, TB_P2P} && !own) copies[tb]++;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      env.checks.check(one_step[p] >= LAUNCHES_MIN, $sformatf("port %0d sent %0d one-step Syncs", p, one_step[p]));
      env.checks.check(follow_ups[p] >= LAUNCHES_MIN, $sformatf("port %0d sent %0d Follow_Ups", p, follow_ups[p]));
      env.checks.check(delay_reqs[p] >= LAUNCHES_MIN, $sformatf("port %0d sent %0d Delay_Reqs", p, delay_reqs[p]));
    end

    // TX_NO_TRAILER counts each own one-step Sync over IPv6 that has no compensation octets
    first_read = env.host.done.size();
    for (int p = 0; p < NUM_PORTS; p++) env.host.read(port_counter(p, CNT_TX_NO_TRAILER));
    run_until_idle(5_000);
    for (int p = 0; p < NUM_PORTS; p++) begin
      fz_axil_done_t done = env.host.done[first_read+p];
      env.checks.check(done.resp === 2'b00 && done.rdata === 32'(no_trailer_sent[p]), $sformatf(
                       "port %0d TX_NO_TRAILER reads %0d, %0d sent", p, done.rdata, no_trailer_sent[p]));
    end
    env.checks.check(copies[TB_E2E] == (NUM_PORTS - 1) * transit_sent[TB_E2E], $sformatf(
                     "%0d end-to-end copies left the ports, %0d flooded", copies[TB_E2E],
                     (NUM_PORTS - 1) * transit_sent[TB_E2E]));
    env.checks.check(copies[TB_P2P] == (NUM_PORTS - 1) * transit_sent[TB_P2P], $sformatf(
                     "%0d peer-to-peer copies left the ports, %0d flooded", copies[TB_P2P],
                     (NUM_PORTS - 1) * transit_sent[TB_P2P]));
    env.checks.check(event_frames > 0 && spoiled == event_frames, $sformatf(
                     "%0d of %0d event messages of mapped domains spoiled in a drain window", spoiled, event_frames));
    env.close(outdir);
    env.checks.check(env.follow_ups_checked > 0 && env.transparent_checked > 0, $sformatf(
                     "%0d Follow_Ups and %0d transparent frames checked by the invariants", env.follow_ups_checked,
                     env.transparent_checked));
    env.checks.finish();
  endtask

  initial run_test();

endmodule
