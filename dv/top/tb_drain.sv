module tb_drain;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam logic [7:0] DOMAIN_MAPPED = 8'd5;
  localparam logic [7:0] DOMAIN_UNMAPPED = 8'd77;
  localparam int TB = 0;
  localparam int KINDS = 9;
  localparam int ROUNDS = 3;
  localparam int STATUS_TAG = 3000;
  localparam int STATUS_END_TAG = 3001;
  // cycles that the configuration and the rounds of the configured phase take, with a wide margin
  localparam int CONFIGURED_CYCLES = 200_000;
  // kinds at the window's edge, by port: L2, UDP/IPv4, UDP/IPv6 and VLAN-tagged event messages
  localparam int EDGE_KINDS[4] = '{1, 2, 3, 7};

  fz_cfg_t cfg;
  fz_tx_model tx_model;
  fz_config_writer writer;

  function automatic fz_frame ptp_frame(logic [3:0] msg_type, logic [7:0] domain, fz_enc_e enc, int port, int index);
    fz_frame frame = new();
    frame.enc = enc;
    frame.src_mac = {16'h0200, 16'(port), 16'(index)};
    frame.ipv6_trailer = enc == ENC_IPV6;
    frame.ptp = new(msg_type);
    frame.ptp.domain = domain;
    frame.ptp.clock_id = 64'h0050_C2FF_FE00_0042;
    frame.ptp.port_num = 16'd3;
    frame.ptp.sequence_id = 16'(index);
    frame.ptp.transport_specific = (enc == ENC_IPV4) ? 4'd1 : 4'd0;
    return frame;
  endfunction

  // event and general messages of a mapped and an unmapped domain, and one frame that is not ptp
  function automatic fz_bytes_t drain_frame(int kind, int port, int index);
    fz_frame frame;
    case (kind)
      0: frame = ptp_frame(MSG_SYNC, DOMAIN_MAPPED, ENC_L2, port, index);
      1: frame = ptp_frame(MSG_SYNC, DOMAIN_UNMAPPED, ENC_L2, port, index);
      2: frame = ptp_frame(MSG_DELAY_REQ, DOMAIN_UNMAPPED, ENC_IPV4, port, index);
      3: frame = ptp_frame(MSG_PDELAY_REQ, DOMAIN_UNMAPPED, ENC_IPV6, port, index);
      4: frame = ptp_frame(MSG_FOLLOW_UP, DOMAIN_UNMAPPED, ENC_L2, port, index);
      5: begin
        frame = ptp_frame(MSG_SYNC, DOMAIN_UNMAPPED, ENC_IPV4, port, index);
        frame.udp_dst = 16'd320;
      end
      6: begin
        frame = ptp_frame(MSG_SYNC, DOMAIN_UNMAPPED, ENC_L2, port, index);
        frame.ptp.version = 4'd1;
      end
      7: begin
        frame = ptp_frame(MSG_PDELAY_RESP, DOMAIN_UNMAPPED, ENC_L2, port, index);
        frame.vlans = 1;
        frame.tci[0] = 16'h0123;
      end
      default: begin
        frame = new();
        frame.ethertype = 16'h88B5;
        frame.src_mac = {16'h0200, 16'(port), 16'(index)};
        repeat (46) frame.payload.push_back(8'($urandom));
      end
    endcase
    return frame.build_with_fcs();
  endfunction

  function automatic logic [31:0] read_value(int tag);
    logic [31:0] value = '1;
    foreach (env.host.done[i])
    if (!env.host.done[i].op.write && env.host.done[i].op.tag == tag) value = env.host.done[i].rdata;
    return value;
  endfunction

  function automatic longint signed read_cycle(int tag);
    longint signed cycle = -1;
    foreach (env.host.done[i])
    if (!env.host.done[i].op.write && env.host.done[i].op.tag == tag) cycle = env.cycle_of(env.host.done[i].cycle);
    return cycle;
  endfunction

  // expected DRAIN_STATUS: the post-reset window in bit 0, the time-base windows in bits 7:4
  function automatic logic [31:0] status_expected(int tag, bit time_bases);
    return {24'd0, time_bases ? 4'hF : 4'h0, 3'd0, 1'(read_cycle(tag) < RESET_DRAIN_CYCLES)};
  endfunction

  int spoiled_expected[NUM_PORTS];
  int unmapped_spoiled;
  int first_tx[NUM_PORTS];
  int first_in[NUM_PORTS];

  task automatic mark_start();
    for (int p = 0; p < NUM_PORTS; p++) begin
      first_in[p]  = env.tx_in_mon[p].frames.size();
      first_tx[p]  = env.pcs_tx_mon[p].frames.size();
    end
  endtask

  // every frame sent since mark_start against the transmit model, the post-reset window read where
  // the shim reads it and the time-base windows given
  task automatic check_phase(string phase, bit time_bases, int per_port);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int sent = env.tx_in_mon[p].frames.size() - first_in[p];
      int seen = env.pcs_tx_mon[p].frames.size() - first_tx[p];
      env.checks.check(sent == per_port && seen == sent, $sformatf(
                       "%s: port %0d: %0d frames left, %0d sent, %0d queued", phase, p, seen, sent, per_port));
      for (int i = 0; i < sent && i < seen; i++) begin
        fz_xgmii_frame in_frame = env.tx_in_mon[p].frames[first_in[p]+i];
        fz_xgmii_frame out_frame = env.pcs_tx_mon[p].frames[first_tx[p]+i];
        fz_bytes_t data = in_frame.data;
        fz_drain_t drain = '0;
        fz_tx_result tx;
        drain.all = reset_drain_for(in_frame.start_cycle, tx_model.parser.parse(data, 0, cfg).ptp_off);
        drain.tb  = time_bases ? '1 : '0;
        tx = tx_model.predict(p, data, 0, cfg, out_frame.capture, drain);
        env.checks.check(out_frame.start_cycle == in_frame.start_cycle + SHIM_LATENCY && out_frame.data == tx.out,
                         $sformatf("%s: port %0d frame %0d equals the model (model %s the FCS)", phase, p, i,
                                   tx.spoiled ? "spoils" : "keeps"));
        env.checks.check(fcs_ok(out_frame.data) == !tx.spoiled, $sformatf(
                         "%s: port %0d frame %0d leaves with %s FCS", phase, p, i,
                         fcs_ok(out_frame.data) ? "a valid" : "a spoiled"));
        if (tx.spoiled) begin
          spoiled_expected[p]++;
          if (tx.parsed.tb < 0) unmapped_spoiled++;
          env.mark_bad_xgmii(out_frame.tag, "fcs spoiled in a drain window");
        end
      end
    end
  endtask

  // one round of every kind on every port, unconfigured, from the first cycles after reset
  task automatic phase_reset();
    mark_start();
    for (int p = 0; p < NUM_PORTS; p++) for (int k = 0; k < KINDS; k++) env.queue_tx(p, drain_frame(k, p, k));
    run_until_idle(20_000);
    run_edges(100);
    env.checks.check(env.cycle_of(env.edge_count) < RESET_DRAIN_CYCLES, $sformatf(
                     "unconfigured round over at cycle %0d, inside the post-reset window", env.cycle_of(env.edge_count)));
    check_phase("unconfigured", 0, KINDS);
  endtask

  // One event message per port, placed so that the shim reads the window for it in the last cycle of
  // an N-cycle window (cycle N - 1) on the first half of the ports and in cycle N on the second half,
  // each half with every encapsulation. The first half must leave spoiled and the second must not.
  task automatic phase_edge();
    longint signed edge_cycle[NUM_PORTS];
    longint unsigned planned_edge[NUM_PORTS];
    mark_start();
    for (int p = 0; p < NUM_PORTS; p++) begin
      fz_bytes_t data = drain_frame(EDGE_KINDS[p%4], p, 100 + p);
      int read_after = drain_read_delay(tx_model.parser.parse(data, 0, cfg).ptp_off);
      edge_cycle[p] = longint'(RESET_DRAIN_CYCLES) - 1 + (p >= NUM_PORTS / 2);
      env.checks.check(edge_cycle[p] - read_after > env.cycle_of(env.edge_count) + 8, $sformatf(
                       "port %0d edge frame planned at cycle %0d, still ahead", p, edge_cycle[p] - read_after));
      planned_edge[p] = longint'(env.last_reset_edge) + 1 + edge_cycle[p] - read_after;
      env.queue_tx(p, data, 0, 0, planned_edge[p]);
    end
    run_until_idle(RESET_DRAIN_CYCLES + 1_000);
    run_edges(200);
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit spoiled;
      if (env.pcs_tx_mon[p].frames.size() <= first_tx[p] || env.tx_in_mon[p].frames.size() <= first_in[p]) continue;
      env.checks.check(env.tx_in_mon[p].frames[first_in[p]].start_cycle == planned_edge[p], $sformatf(
                       "port %0d edge frame started at edge %0d, planned %0d", p,
                       env.tx_in_mon[p].frames[first_in[p]].start_cycle, planned_edge[p]));
      spoiled = !fcs_ok(env.pcs_tx_mon[p].frames[first_tx[p]].data);
      env.checks.check(spoiled == (edge_cycle[p] < RESET_DRAIN_CYCLES), $sformatf(
                       "port %0d: event message read at cycle %0d of a %0d-cycle window leaves %s", p, edge_cycle[p],
                       RESET_DRAIN_CYCLES, spoiled ? "spoiled" : "intact"));
    end
    check_phase("window edge", 0, 1);
  endtask

  // three rounds of every kind on every port in random order after the configuration, which opens
  // every time-base window as well
  task automatic phase_configured();
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].enable = 1;
    writer.all(cfg, NUM_PORTS);
    env.host.read(REG_DRAIN_STATUS, STATUS_TAG);
    run_until_idle(60_000);
    mark_start();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int order[$];
      for (int r = 0; r < ROUNDS; r++) for (int k = 0; k < KINDS; k++) order.push_back(k);
      order.shuffle();
      foreach (order[i]) env.queue_tx(p, drain_frame(order[i], p, i), $urandom_range(0, 20));
    end
    run_until_idle(20_000);
    run_edges(100);
    env.host.read(REG_DRAIN_STATUS, STATUS_END_TAG);
    run_until_idle(1_000);

    // writer.all writes TB_TC_MODE of every time base, which starts its window as well
    for (int tag = STATUS_TAG; tag <= STATUS_END_TAG; tag++) begin
      env.checks.check(read_value(tag) == status_expected(tag, cfg.global_cfg.drain_cycles != 0), $sformatf(
                       "DRAIN_STATUS reads %08h at cycle %0d", read_value(tag), read_cycle(tag)));
    end
    check_phase("configured", cfg.global_cfg.drain_cycles != 0, ROUNDS * KINDS);
  endtask

  task automatic run_test();
    bit configured = 0;
    harness_setup("tb_drain");
    watchdog_edges = RESET_DRAIN_CYCLES + 400_000;
    tx_model = new();
    writer = new(env.host);
    cfg = reset_config();
    run_edges(12);
    phase_reset();

    // the configured rounds go inside the post-reset window where it leaves room, else after its edge
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN_MAPPED;
    if (env.cycle_of(env.edge_count) + CONFIGURED_CYCLES < RESET_DRAIN_CYCLES) begin
      phase_configured();
      configured = 1;
    end
    phase_edge();
    if (!configured) phase_configured();

    writer.read_counters(NUM_PORTS);
    run_until_idle(50_000);
    for (int p = 0; p < NUM_PORTS; p++)
      env.checks.check(read_value(1000 + 100 * p + CNT_TX_DRAINED) == spoiled_expected[p], $sformatf(
                       "port %0d TX_DRAINED reads %0d, model %0d", p, read_value(1000 + 100 * p + CNT_TX_DRAINED),
                       spoiled_expected[p]));
    env.checks.check(unmapped_spoiled != 0, $sformatf(
                     "%0d event messages of an unmapped domain spoiled by the post-reset window", unmapped_spoiled));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
