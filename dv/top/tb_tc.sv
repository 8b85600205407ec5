module tb_tc;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int LATENCY = SHIM_LATENCY;
  localparam logic [7:0] DOMAIN_TC = 8'd0;
  localparam int INGRESS = 0;
  localparam int SYNCS = 24;
  localparam int DRAIN_SYNCS = 2;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;

  // original frames by sequenceId, as the link partner sent them
  fz_bytes_t originals[int];
  int original_port[int];
  int zero_csum_kept;
  int forced_ffff;
  int residence_checked;
  int drained_expected[NUM_PORTS];

  function automatic fz_frame tc_frame(int seq_number, logic [3:0] msg_type, fz_enc_e enc, int vlans);
    fz_frame frame = new();
    frame.enc = enc;
    frame.vlans = vlans;
    frame.tci[0] = 16'($urandom);
    frame.tci[1] = 16'($urandom);
    frame.dst_mac = 48'h011B_1900_0000;
    frame.src_mac = 48'h0200_0000_0A00 | seq_number;
    frame.ipv6_trailer = enc == ENC_IPV6;
    frame.ptp = new(msg_type);
    frame.ptp.domain = DOMAIN_TC;
    frame.ptp.set_two_step($urandom_range(1));
    frame.ptp.clock_id = 64'h0050_C2FF_FE00_0001;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(seq_number);
    frame.ptp.correction = {$urandom, $urandom} >>> $urandom_range(0, 40);
    if ($urandom_range(3) == 0) frame.ptp.correction = -frame.ptp.correction;
    frame.ptp.ts_sec = 48'($urandom);
    frame.ptp.ts_ns  = $urandom_range(999_999_999);
    return frame;
  endfunction

  function automatic fz_time_bus_t planned_capture(longint unsigned edge_number);
    fz_time_bus_t bus = '0;
    u128_t total = free_total(env.cycle_of(edge_number));
    bus.count = {total[79:0]};
    bus.free_time = time_norm(total);
    for (int i = 0; i < NUM_DOMAINS; i++) bus.dom[i] = bus.free_time;
    return bus;
  endfunction

  // picks the original correctionField so that the egress copy's udp checksum computes to zero
  function automatic fz_frame plan_zero_checksum(int seq_number, fz_enc_e enc, longint unsigned start_edge, int delay,
                                                 int egress);
    fz_frame frame = tc_frame(seq_number, MSG_SYNC, enc, 0);
    frame.ptp.correction = 64'sh1000;
    for (int attempt = 0; attempt < 4; attempt++) begin
      fz_bytes_t data = frame.build_with_fcs();
      fz_bytes_t forwarded;
      fz_rx_result rx;
      fz_tx_result tx;
      fz_time_bus_t ingress = planned_capture(start_edge - 1);
      longint unsigned term_edge = start_edge + LATENCY + (8 + data.size()) / 4;
      fz_time_bus_t egress_bus = planned_capture(term_edge + delay + LATENCY - 1);
      fz_drain_t drain = '0;
      fz_parsed parsed;
      logic [15:0] csum;
      int residue;
      rx = rx_model.predict(INGRESS, data, 0, cfg, ingress, 0);
      forwarded = rx.out;
      repeat (4) void'(forwarded.pop_back());
      append_fcs(forwarded);
      tx = tx_model.predict(egress, forwarded, 0, cfg, egress_bus, drain);
      forwarded = tx.out;
      parsed = parse_frame(forwarded);
      csum = get16(forwarded, parsed.udp_off + 6);
      if (csum == 16'hFFFF) return frame;
      csum = ~csum;
      residue = int'(csum) % 65535;
      frame.ptp.correction += (65535 - residue) % 65535;
    end
    return frame;
  endfunction

  // every transparent copy differs from the sent frame only in correctionField, the udp
  // checksum and the fcs, and correctionField gained exactly the residence
  function automatic void check_residence(fz_bytes_t original, fz_xgmii_frame sent_rx, int egress,
                                          fz_xgmii_frame seen_tx);
    fz_bytes_t a = original;
    fz_bytes_t b = seen_tx.data;
    fz_parsed pa;
    fz_parsed pb;
    int differ = 0;
    u128_t ingress_count = free_total(env.cycle_of(sent_rx.start_cycle - 1));
    u128_t egress_count = free_total(env.cycle_of(seen_tx.start_cycle - 1));
    fz_corr_t gained;
    fz_corr_t expected;
    repeat (4) void'(a.pop_back());
    repeat (4) void'(b.pop_back());
    pa = parse_frame(a);
    pb = parse_frame(b);
    env.checks.check(a.size() == b.size(), "transparent copy keeps its length");
    if (a.size() != b.size() || !pa.is_ptp || !pb.is_ptp) return;
    foreach (a[i]) begin
      bit field = (i >= pa.ptp_off + 8 && i < pa.ptp_off + 16) ||
                  (pa.udp_off >= 0 && i >= pa.udp_off + 6 && i < pa.udp_off + 8);
      if (!field && a[i] != b[i]) differ++;
    end
    env.checks.check(differ == 0, $sformatf("transparent copy changed %0d other bytes", differ));
    gained = fz_corr_t'(pb.ptp.correction) - fz_corr_t'(pa.ptp.correction);
    expected = fz_corr_t'((egress_count >> 16) - (ingress_count >> 16)) +
               {32'd0, cfg.port[egress].tx_latency} + {32'd0, cfg.port[INGRESS].rx_latency};
    if (pa.ptp.msg_type == MSG_SYNC) expected += fz_corr_t'(signed'(cfg.port[INGRESS].asymmetry));
    else expected -= fz_corr_t'(signed'(cfg.port[egress].asymmetry));
    env.checks.check(
        gained == expected, $sformatf(
        "sequenceId %0d to port %0d gained %0d, residence %0d", pa.ptp.sequence_id, egress, gained, expected));
    if (pa.enc == ENC_IPV4 && pa.udp_csum_zero) begin
      env.checks.check(pb.udp_csum_zero, "ipv4 checksum that arrived zero stays zero");
      zero_csum_kept++;
    end else if (pa.enc != ENC_L2) begin
      env.checks.check(pb.udp_csum_ok, "udp checksum valid after the residence edit");
      if (get16(b, pb.udp_off + 6) == 16'hFFFF) forced_ffff++;
    end
    residence_checked++;
  endfunction

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[0].map_valid = 1;
    cfg.tb[0].domain = DOMAIN_TC;
    cfg.tb[0].tc_mode = TC_E2E;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = p != 3;
      cfg.port[p].rx_latency = 32'($urandom_range(0, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(0, 1 << 22));
      cfg.port[p].asymmetry = 32'($signed($urandom_range(0, 1 << 21)) - (1 << 20));
      cfg.ctx[p][0].role = fz_role_e'(p % 3);
      cfg.ctx[p][0].sync_phase = 32'h7FFF_FFFF;
    end
  endfunction

  task automatic inject(fz_frame frame, longint unsigned not_before);
    fz_xgmii_frame word_frame = new();
    word_frame.data = frame.build_with_fcs();
    word_frame.not_before = not_before;
    originals[frame.ptp.sequence_id] = word_frame.data;
    env.rx_gen[INGRESS].push(word_frame);
  endtask

  // compares every output frame with the model fed by the probed time bus
  function automatic void check_outputs();
    fz_drain_t drain = '0;
    foreach (env.mac_rx_mon[INGRESS].frames[i]) begin
      fz_xgmii_frame sent = env.rx_in_mon[INGRESS].frames[i];
      fz_xgmii_frame seen = env.mac_rx_mon[INGRESS].frames[i];
      fz_bytes_t data = sent.data;
      fz_rx_result rx = rx_model.predict(INGRESS, data, 0, cfg, sent.capture, 0);
      env.checks.check(seen.data == rx.out && seen.start_cycle == sent.start_cycle + LATENCY, $sformatf(
                       "mac_rx frame %0d equals the model", i));
    end
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == INGRESS) continue;
      env.checks.check(env.pcs_tx_mon[q].frames.size() == env.tx_in_mon[q].frames.size(), $sformatf(
                       "pcs_tx[%0d] frame count", q));
      foreach (env.pcs_tx_mon[q].frames[i]) begin
        fz_xgmii_frame sent = env.tx_in_mon[q].frames[i];
        fz_xgmii_frame seen = env.pcs_tx_mon[q].frames[i];
        fz_bytes_t data = sent.data;
        fz_tx_result tx;
        fz_parsed parsed;
        fz_bytes_t body = data;
        drain.all = reset_drain_for(sent.start_cycle, tx_model.parser.parse(data, 0, cfg).ptp_off);
        tx = tx_model.predict(q, data, 0, cfg, seen.capture, drain);
        env.checks.check(seen.has_capture, "time bus recorded at the egress start");
        env.checks.check(seen.data == tx.out && seen.start_cycle == sent.start_cycle + LATENCY, $sformatf(
                         "pcs_tx[%0d] frame %0d equals the model", q, i));
        if (tx.spoiled) begin
          drained_expected[q]++;
          env.mark_bad_xgmii(seen.tag, "fcs spoiled in the post-reset drain window");
          continue;
        end
        repeat (4) void'(body.pop_back());
        parsed = parse_frame(body);
        if (parsed.is_ptp && originals.exists(parsed.ptp.sequence_id)) begin
          // the ingress frame with this sequenceId
          foreach (env.rx_in_mon[INGRESS].frames[k]) begin
            fz_bytes_t candidate = env.rx_in_mon[INGRESS].frames[k].data;
            if (candidate == originals[parsed.ptp.sequence_id]) begin
              check_residence(candidate, env.rx_in_mon[INGRESS].frames[k], q, seen);
              break;
            end
          end
        end
      end
    end
  endfunction

  task automatic run_test();
    fz_config_writer writer;
    int seq_number = 0;
    harness_setup("tb_tc");
    watchdog_edges = RESET_DRAIN_CYCLES + 400_000;
    rx_model = new();
    tx_model = new();
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    env.switch_model.flood_domain[DOMAIN_TC] = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(20_000);

    // forwarded event messages that the shim reads inside the post-reset drain window leave spoiled
    for (int i = 0; i < DRAIN_SYNCS; i++) inject(tc_frame(seq_number++, MSG_SYNC, ENC_IPV4, 1), 0);
    run_edges(5_000);
    wait_reset_drain();
    run_edges(1_000);

    // flooded sync and delay_req in every encapsulation, some ipv4 with a zero checksum
    for (int i = 0; i < SYNCS; i++) begin
      fz_frame frame = tc_frame(seq_number++, (i % 4 == 3) ? MSG_DELAY_REQ : MSG_SYNC, fz_enc_e'(i % 3), (i / 3) % 3);
      frame.udp_csum_zero = frame.enc == ENC_IPV4 && (i % 2 == 0);
      inject(frame, 0);
      if (i == SYNCS / 2) begin
        // roles change while copies wait in the switch
        for (int p = 0; p < NUM_PORTS; p++) env.host.write(ctx_reg(p, 0, 16'h00), (p + 1) % 3);
        for (int p = 0; p < NUM_PORTS; p++) cfg.ctx[p][0].role = fz_role_e'((p + 1) % 3);
      end
    end
    run_until_idle(100_000);
    run_edges(3_000);

    // copies whose checksum computes to zero, one each over ipv4 and ipv6, on a quiet line
    env.switch_model.fixed_delay = 64;
    env.switch_model.flood_mask  = 8'b0000_0010;
    for (int i = 0; i < 2; i++) begin
      longint unsigned start_edge = env.edge_count + 40;
      fz_frame frame = plan_zero_checksum(seq_number++, i == 0 ? ENC_IPV4 : ENC_IPV6, start_edge, 64, 1);
      inject(frame, start_edge);
      run_edges(2_000);
    end
    run_until_idle(20_000);
    run_edges(500);

    check_outputs();
    writer.read_counters(NUM_PORTS);
    run_until_idle(50_000);
    foreach (env.host.done[i]) begin
      fz_axil_done_t done = env.host.done[i];
      int tag = done.op.tag;
      if (tag >= 1000 && tag < 2000 && (tag - 1000) % 100 == CNT_TX_DRAINED) begin
        int p = (tag - 1000) / 100;
        env.checks.check(done.rdata == drained_expected[p], $sformatf(
                         "port %0d TX_DRAINED %0d, model %0d", p, done.rdata, drained_expected[p]));
      end
      if (tag >= 1000 && tag < 2000 && (tag - 1000) % 100 == CNT_TS_DUPLICATE)
        env.checks.check(done.rdata == 0, "no duplicate inserts");
    end
    env.checks.check(residence_checked >= SYNCS * (NUM_PORTS - 1), $sformatf(
                     "residence checked on %0d copies", residence_checked));
    env.checks.check(zero_csum_kept > 0, "zero ipv4 checksum case covered");
    env.checks.check(forced_ffff >= 2, $sformatf("checksum sent as 0xFFFF on %0d copies", forced_ffff));
    env.checks.note($sformatf(
                    "%0d copies checked, %0d zero checksums kept, %0d sent as 0xFFFF",
                    residence_checked,
                    zero_csum_kept,
                    forced_ffff
                    ));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
