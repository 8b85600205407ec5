`ifndef NOTE_LOAD_TOP
`define NOTE_LOAD_TOP tb_note_load
`endif

module `NOTE_LOAD_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

`ifndef NOTE_LOAD_CASE
  `define NOTE_LOAD_CASE 1
`endif

  localparam int CASE = `NOTE_LOAD_CASE;
  localparam int INTERVAL = 256;
  localparam int PDELAY_INTERVAL = 1_024;
  // partner Delay_Reqs about once per 1,000 cycles on each port, so that the answers held back by a
  // hold are sent before the stop and the receive timestamps waiting behind them fit in the banks
  localparam int DELAY_REQ_SPACING = 900;
  // A peer sends its next Pdelay_Req some time after the follow-up of the last one. The responder
  // keeps two records of two-step requests and overwrites the older one, whose follow-up is then
  // never sent (Peer delay, Responder), so a peer that kept sending through a hold would lose
  // follow-ups by rule.
  localparam int PEER_GAP_MIN = 300;
  localparam int PEER_GAP_MAX = 1_000;
  // longest time the switch holds a generated frame (Streams to the CPU port)
  localparam int SWITCH_DELAY_MAX = 385;
  localparam int HOLDS = 3;
  localparam int HOLD_CYCLES = 10_000;
  localparam int FLOW_CYCLES = 3_000;
  localparam int FINAL_FLOW_CYCLES = 6_000;
  // partner requests stop this long before the contexts do, so that every one is answered
  localparam int QUIET_CYCLES = 3_000;

  localparam int XCHG = 0;
  localparam int P2P = 1;
  localparam int IRQ_TS_OVERFLOW = 4;
  localparam int IRQ_NOTE_OVERFLOW = 7;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;
  fz_peer peers[NUM_PORTS];

  `include "fz_tb_tasks.svh"

  // notifications taken by each destination, with their port
  longint unsigned take_edges[2][NUM_PORTS][$];
  fz_ts_key_t take_keys[2][NUM_PORTS][$];
  bit counting_notes;

  always @(posedge clk) begin
    if (counting_notes) begin
      if (dut.note_xchg_valid === 1'b1 && dut.note_xchg_ready === 1'b1) begin
        take_edges[XCHG][int'(dut.note_xchg.port)].push_back(env.edge_count);
        take_keys[XCHG][int'(dut.note_xchg.port)].push_back(dut.note_xchg.key);
      end
      if (dut.note_p2p_valid === 1'b1 && dut.note_p2p_ready === 1'b1) begin
        take_edges[P2P][int'(dut.note_p2p.port)].push_back(env.edge_count);
        take_keys[P2P][int'(dut.note_p2p.port)].push_back(dut.note_p2p.key);
      end
    end
  end

  function automatic bit peer_port(int port);
    return port >= NUM_PORTS / 2;
  endfunction

  function automatic string test_name();
    return CASE == 1 ? "tb_note_load" : $sformatf("tb_note_load_%0d", CASE);
  endfunction

  // every context of every port busy at the shortest interval: time bases 0 and 1 two-step masters,
  // 2 and 3 slaves. The upper half of the ports runs peer delay with two-step answers, where the
  // slaves launch no Delay_Req. The shortest frames (untagged Ethernet).
  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].map_valid = 1;
      cfg.tb[t].domain = 8'(60 + t);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | p;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].peer_enable = 0;
      cfg.port[p].peer_two_step = 1;
      cfg.port[p].pdelay_interval = PDELAY_INTERVAL;
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.ctx[p][t].role = ROLE_DISABLED;
        cfg.ctx[p][t].two_step = 1;
        cfg.ctx[p][t].sync_interval = INTERVAL;
        cfg.ctx[p][t].delay_req_interval = INTERVAL;
        cfg.ctx[p][t].sync_phase = 0;
        cfg.ctx[p][t].pending_limit = 0;
        cfg.ctx[p][t].parent.clock_id = 64'h0011_22FF_FE55_0000 | p;
        cfg.ctx[p][t].parent.port_num = 16'd1;
      end
    end
  endfunction

  function automatic fz_role_e role_of(int tb);
    return tb < NUM_DOMAINS / 2 ? ROLE_MASTER : ROLE_SLAVE;
  endfunction

  // Delay_Req of a slave link partner for a master context
  function automatic fz_bytes_t partner_delay_req(int port, int tb, int seq_number);
    fz_frame frame = new();
    frame.enc = ENC_L2;
    frame.src_mac = 48'h0200_0077_0000 | port;
    frame.dst_mac = 48'h011B_1900_0000;
    frame.ptp = new(MSG_DELAY_REQ);
    frame.ptp.domain = cfg.tb[tb].domain;
    frame.ptp.clock_id = 64'h0011_22FF_FE77_0000 | port;
    frame.ptp.port_num = 16'(1 + tb);
    frame.ptp.sequence_id = 16'(seq_number);
    frame.ptp.correction = 64'($urandom_range(0, 1 << 24));
    frame.ptp.log_interval = 8'h7F;
    return frame.build_with_fcs();
  endfunction

  // notifications that the store queues: one per stored egress timestamp with a hardware consumer,
  // decided two cycles after the insert, which is three cycles after the terminate on i_mac
  function automatic void queued_edges(int destination, int port, longint unsigned stop_edge,
                                       ref longint unsigned edges[$], ref fz_ts_key_t keys[$]);
    edges.delete();
    keys.delete();
    foreach (env.pcs_tx_mon[port].frames[i]) begin
      fz_xgmii_frame sent = env.tx_in_mon[port].frames[i];
      fz_xgmii_frame seen = env.pcs_tx_mon[port].frames[i];
      fz_tx_result   predicted;
      if (sent.start_cycle >= stop_edge) break;
      predicted = tx_model.predict(port, sent.data, 0, cfg, seen.capture, '0);
      if (!predicted.insert) continue;
      if (predicted.consumer == (destination == XCHG ? CONS_XCHG : CONS_P2P)) begin
        edges.push_back(sent.term_cycle + 5);
        keys.push_back(predicted.key);
      end
    end
  endfunction

  // peers waiting for the follow-up of their last Pdelay_Req, and the edge of their next one
  int stream_seen;
  bit peer_waiting[NUM_PORTS];
  longint unsigned peer_next[NUM_PORTS];
  longint unsigned quiet_edge;

  function automatic void peer_step();
    while (stream_seen < env.cpu_out.frames.size()) begin
      fz_stream_frame frame = env.cpu_out.frames[stream_seen];
      fz_bytes_t data = frame.data;
      fz_parsed parsed = parse_frame(data);
      stream_seen++;
      if (parsed.is_ptp && parsed.ptp.msg_type == MSG_PDELAY_RESP_FU && frame.port < NUM_PORTS &&
          peer_waiting[frame.port]) begin
        peer_waiting[frame.port] = 0;
        peer_next[frame.port] = env.edge_count + 64'($urandom_range(PEER_GAP_MIN, PEER_GAP_MAX));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++)
    if (peer_port(p) && !peer_waiting[p] && env.edge_count >= peer_next[p] && env.edge_count < quiet_edge) begin
      peers[p].request(env.rx_gen[p], env.edge_count + 1);
      peer_waiting[p] = 1;
    end
  endfunction

  task automatic run_with_peers(int cycles);
    repeat (cycles) begin
      peer_step();
      run_edges(1);
    end
  endtask

  // frames by port, message type, domain and sequenceId
  function automatic string frame_key(int port, logic [3:0] msg_type, logic [7:0] domain, logic [15:0] sequence_id);
    return $sformatf("%0d %0h %0d %0d", port, msg_type, domain, sequence_id);
  endfunction

  // The switch delays one generated frame in four by up to its limit. Every frame of the last
  // SWITCH_DELAY_MAX cycles before a hold is kept until the hold starts, so the own event messages of
  // each port reach its link in one burst while the stream is held.
  task automatic flow(int cycles, bit hold_follows);
    longint unsigned flow_end = env.edge_count + 64'(cycles);
    env.cpu_out.ready_percent = 100;
    while (env.edge_count < flow_end) begin
      if (hold_follows && flow_end - env.edge_count <= SWITCH_DELAY_MAX)
        env.switch_model.generated_delay = int'(flow_end - env.edge_count);
      else env.switch_model.generated_delay = $urandom_range(0, 3) == 0 ? $urandom_range(1, SWITCH_DELAY_MAX) : 1;
      run_with_peers(1);
    end
  endtask

  task automatic run_test();
    longint unsigned start_edge;
    longint unsigned stop_edge;
    logic [31:0] irq_status;
    int most_pending[2];
    int lost_all[2];
    int queued_all[2];
    int syncs = 0;
    int follow_ups_matched = 0;
    int delay_reqs = 0;
    int delay_resps_matched = 0;
    int pdelay_reqs = 0;
    int pdelay_resps_matched = 0;
    int pdelay_follow_ups_matched = 0;
    int seq_numbers[NUM_PORTS][2];
    int stream_index[string][$];
    int link_index[string][$];
    bit stream_used[int];
    bit link_used[int];

    harness_setup(test_name());
    // A seed of its own for each case, so the cases draw different traffic. In Verilator the seed
    // argument left the traffic unchanged, so each case also moves the random stream on by its own
    // number of draws.
    void'($urandom(seed + 1000 * (CASE - 1)));
    repeat (1000 * (CASE - 1)) void'($urandom());
    watchdog_edges = RESET_DRAIN_CYCLES + 400_000;
    rx_model = new();
    tx_model = new();
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    env.cpu_out.ready_percent = 100;
    configure_and_wait_drain();

    // peer delay on once the interval is written, because the launch timer reads the interval only
    // when it restarts (Peer delay, Launch)
    for (int p = 0; p < NUM_PORTS; p++)
      if (peer_port(p)) begin
        cfg.port[p].peer_enable = 1;
        writer.port(p, cfg.port[p]);
      end
    run_until_idle(2_000);

    counting_notes = 1;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.ctx[p][t].role = role_of(t);
        env.host.write(ctx_reg(p, t, 16'h00), cfg.ctx[p][t].role);
      end
    run_until_idle(2_000);
    start_edge = env.edge_count;
    quiet_edge = start_edge + 64'(HOLDS * (FLOW_CYCLES + HOLD_CYCLES) + FINAL_FLOW_CYCLES - QUIET_CYCLES);

    // partner traffic up to the quiet edge: a peer on each peer-delay port, a slave partner's
    // Delay_Reqs for the master contexts on the other ports
    foreach (peers[p]) begin
      peers[p] = new();
      peers[p].domain = cfg.tb[0].domain;
      peers[p].clock_id = 64'h0050_C2FF_FE99_0000 | p;
      peer_next[p] = start_edge + 64'($urandom_range(0, PEER_GAP_MAX));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (peer_port(p)) continue;
      seq_numbers[p] = '{0, 0};
      for (longint unsigned at = start_edge + 64'($urandom_range(0, 100)); at < quiet_edge;
           at += 64'(DELAY_REQ_SPACING + $urandom_range(0, 200))) begin
        int t = $urandom_range(0, 1);
        env.queue_rx(p, partner_delay_req(p, t, seq_numbers[p][t]), 0, 0, at);
        seq_numbers[p][t]++;
      end
    end

    // long holds of the generated stream, each longer than many Sync intervals
    for (int h = 0; h < HOLDS; h++) begin
      flow(FLOW_CYCLES, 1);
      env.cpu_out.ready_percent = 0;
      env.checks.note($sformatf("stream held from cycle %0d for %0d cycles", env.cycle_of(env.edge_count), HOLD_CYCLES));
      run_with_peers(HOLD_CYCLES);
    end
    flow(FINAL_FLOW_CYCLES, 0);
    stop_edge = env.edge_count;
    env.switch_model.generated_delay = 1;
    env.cpu_out.ready_percent = 100;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int t = 0; t < NUM_DOMAINS; t++) env.host.write(ctx_reg(p, t, 16'h00), ROLE_DISABLED);
      env.host.write(port_reg(p, 16'h00), 32'd1);
    end
    run_until_idle(50_000);
    run_edges(5_000);
    counting_notes = 0;

    writer.read_counters(NUM_PORTS);
    run_until_idle(50_000);
    read_register(REG_IRQ_STATUS, irq_status);

    // every notification queued before the stop is taken, by its port and key
    for (int d = 0; d < 2; d++) begin
      most_pending[d] = 0;
      queued_all[d] = 0;
      lost_all[d] = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint unsigned queued[$];
        fz_ts_key_t keys[$];
        bit taken[$];
        int pending = 0;
        int lost = 0;
        int q = 0;
        int k = 0;
        queued_edges(d, p, stop_edge, queued, keys);
        queued_all[d] += queued.size();
        foreach (take_keys[d][p][i]) taken.push_back(0);
        foreach (keys[j]) begin
          int found = -1;
          foreach (take_keys[d][p][i])
          if (!taken[i] && take_keys[d][p][i] == keys[j]) begin
            found = i;
            break;
          end
          if (found >= 0) taken[found] = 1;
          else lost++;
        end
        lost_all[d] += lost;
        env.checks.check(lost == 0, $sformatf("%s port %0d: %0d of %0d notifications never taken",
                                              d == XCHG ? "fz_xchg" : "fz_p2p", p, lost, keys.size()));

        // most waiting at once, a take in the cycle of its queueing first
        while (q < queued.size() || k < take_edges[d][p].size()) begin
          if (k < take_edges[d][p].size() && (q >= queued.size() || take_edges[d][p][k] <= queued[q])) begin
            pending--;
            k++;
          end else begin
            pending++;
            q++;
          end
          if (pending > most_pending[d]) most_pending[d] = pending;
        end
      end
    end
    env.checks.check(queued_all[XCHG] > 0 && queued_all[P2P] > 0, $sformatf(
                     "notifications queued: %0d for fz_xchg, %0d for fz_p2p", queued_all[XCHG], queued_all[P2P]));
    env.checks.check(global_value(GCNT_NOTE_OVERFLOW) === 32'd0, $sformatf(
                     "NOTE_OVERFLOW reads %0d", global_value(GCNT_NOTE_OVERFLOW)));
    env.checks.check(global_value(GCNT_FOLLOW_UP_TIMEOUT) === 32'd0, $sformatf(
                     "FOLLOW_UP_TIMEOUT reads %0d", global_value(GCNT_FOLLOW_UP_TIMEOUT)));
    env.checks.check(!irq_status[IRQ_NOTE_OVERFLOW] && !irq_status[IRQ_TS_OVERFLOW], $sformatf(
                     "IRQ_STATUS %08h: neither NOTE_OVERFLOW nor TS_OVERFLOW set", irq_status));
    for (int p = 0; p < NUM_PORTS; p++)
      env.checks.check(counter_value(p, CNT_TS_OVERFLOW) === 32'd0, $sformatf(
                       "port %0d TS_OVERFLOW reads %0d", p, counter_value(p, CNT_TS_OVERFLOW)));

    // the generated stream and the links, indexed once
    foreach (env.cpu_out.frames[j]) begin
      fz_bytes_t data = env.cpu_out.frames[j].data;
      fz_parsed parsed = parse_frame(data);
      if (parsed.is_ptp)
        stream_index[frame_key(
            env.cpu_out.frames[j].port, parsed.ptp.msg_type, parsed.ptp.domain, parsed.ptp.sequence_id
        )].push_back(j);
    end
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.pcs_tx_mon[p].frames[i]) begin
        fz_parsed parsed = parse_with_fcs(env.pcs_tx_mon[p].frames[i].data);
        if (parsed.is_ptp && parsed.ptp.msg_type == MSG_PDELAY_RESP)
          link_index[frame_key(p, MSG_PDELAY_RESP, parsed.ptp.domain, parsed.ptp.sequence_id)].push_back(
              p * 1_000_000 + i);
      end

    // a Follow_Up equal to the model for every two-step Sync on the link before the stop
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.pcs_tx_mon[p].frames[i]) begin
        fz_xgmii_frame sent = env.tx_in_mon[p].frames[i];
        fz_tx_result predicted;
        fz_bytes_t expected;
        string key;
        bit found = 0;
        if (sent.start_cycle >= stop_edge) break;
        predicted = tx_model.predict(p, sent.data, 0, cfg, env.pcs_tx_mon[p].frames[i].capture, '0);
        if (!predicted.insert || predicted.consumer != CONS_XCHG || predicted.parsed.ptp.msg_type != MSG_SYNC)
          continue;
        syncs++;
        expected = gen_frame(cfg, follow_up_desc(p, predicted.parsed.tb, predicted));
        key = frame_key(p, MSG_FOLLOW_UP, predicted.parsed.ptp.domain, predicted.parsed.ptp.sequence_id);
        if (stream_index.exists(key))
          foreach (stream_index[key][n])
          if (!found && !stream_used.exists(stream_index[key][n]) &&
              env.cpu_out.frames[stream_index[key][n]].data == expected) begin
            stream_used[stream_index[key][n]] = 1;
            found = 1;
          end
        if (found) follow_ups_matched++;
        else if (syncs - follow_ups_matched <= 5)
          env.checks.check(0, $sformatf(
                           "port %0d Sync %0d of time base %0d: no Follow_Up equal to the model",
                           p,
                           predicted.parsed.ptp.sequence_id,
                           predicted.parsed.tb
                           ));
      end
    env.checks.check(syncs > 0 && follow_ups_matched == syncs, $sformatf(
                     "%0d of %0d two-step Syncs sent before the stop have their Follow_Up", follow_ups_matched, syncs));

    // answers to the partners: a Delay_Resp for every Delay_Req, a Pdelay_Resp on the link and its
    // follow-up on the stream for every Pdelay_Req, each equal to the model
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.rx_in_mon[p].frames[i]) begin
        fz_xgmii_frame arrived = env.rx_in_mon[p].frames[i];
        fz_bytes_t data = arrived.data;
        fz_rx_result rx = rx_model.predict(p, data, 0, cfg, arrived.capture, 0);
        fz_gen_desc_t desc = '0;
        string key;
        bit found = 0;
        if (!rx.is_ptp || rx.drop != DROP_NONE) continue;
        if (rx.ptp.msg_type == MSG_DELAY_REQ) begin
          fz_bytes_t expected;
          delay_reqs++;
          desc.kind = GEN_DELAY_RESP;
          desc.port = fz_port_t'(p);
          desc.tb = fz_tb_t'(rx.tb);
          desc.sequence_id = rx.ptp.sequence_id;
          desc.log_interval = cfg.ctx[p][rx.tb].log_delay_req_interval;
          desc.correction = fz_corr_t'(rx.ptp.correction);
          desc.timestamp = rx.entry.ts;
          desc.requesting = {rx.ptp.clock_id, rx.ptp.port_num};
          expected = gen_frame(cfg, desc);
          key = frame_key(p, MSG_DELAY_RESP, rx.ptp.domain, rx.ptp.sequence_id);
          if (rx.insert && stream_index.exists(key))
            foreach (stream_index[key][n])
            if (!found && !stream_used.exists(stream_index[key][n]) &&
                env.cpu_out.frames[stream_index[key][n]].data == expected) begin
              stream_used[stream_index[key][n]] = 1;
              found = 1;
            end
          if (found) delay_resps_matched++;
          else if (delay_reqs - delay_resps_matched <= 5)
            env.checks.check(0, $sformatf(
                             "port %0d Delay_Req %0d: no Delay_Resp equal to the model", p, rx.ptp.sequence_id));
        end else if (rx.ptp.msg_type == MSG_PDELAY_REQ) begin
          fz_bytes_t expected;
          fz_tx_result response;
          bit answered = 0;
          pdelay_reqs++;
          desc.kind = GEN_PDELAY_RESP;
          desc.port = fz_port_t'(p);
          desc.tb = fz_tb_t'(rx.tb);
          desc.sequence_id = rx.ptp.sequence_id;
          desc.two_step = 1;
          desc.log_interval = 8'h7F;
          desc.requesting = {rx.ptp.clock_id, rx.ptp.port_num};
          expected = with_fcs(gen_frame(cfg, desc));
          key = frame_key(p, MSG_PDELAY_RESP, rx.ptp.domain, rx.ptp.sequence_id);
          if (rx.insert && link_index.exists(key))
            foreach (link_index[key][n]) begin
              int index = link_index[key][n] % 1_000_000;
              fz_xgmii_frame left = env.pcs_tx_mon[p].frames[index];
              if (answered || link_used.exists(link_index[key][n])) continue;
              response = tx_model.predict(p, expected, 0, cfg, left.capture, '0);
              if (left.data == response.out) begin
                link_used[link_index[key][n]] = 1;
                answered = 1;
              end
            end
          if (answered) begin
            pdelay_resps_matched++;
            desc.kind = GEN_PDELAY_RESP_FU;
            desc.two_step = 0;
            desc.correction = fz_corr_t'(rx.ptp.correction) + response.entry.count;
            desc.count = rx.entry.count;
            expected = gen_frame(cfg, desc);
            key = frame_key(p, MSG_PDELAY_RESP_FU, rx.ptp.domain, rx.ptp.sequence_id);
            if (stream_index.exists(key))
              foreach (stream_index[key][n])
              if (!found && !stream_used.exists(stream_index[key][n]) &&
                  env.cpu_out.frames[stream_index[key][n]].data == expected) begin
                stream_used[stream_index[key][n]] = 1;
                found = 1;
              end
            if (found) pdelay_follow_ups_matched++;
          end
          if (!found && pdelay_reqs - pdelay_follow_ups_matched <= 5)
            env.checks.check(0, $sformatf(
                             "port %0d Pdelay_Req %0d: Pdelay_Resp %s, follow-up %s",
                             p,
                             rx.ptp.sequence_id,
                             answered ? "as modelled" : "missing or not as modelled",
                             found ? "as modelled" : "missing or not as modelled"
                             ));
        end
      end
    env.checks.check(delay_reqs > 0 && delay_resps_matched == delay_reqs, $sformatf(
                     "%0d of %0d partner Delay_Reqs answered as the model predicts", delay_resps_matched, delay_reqs));
    env.checks.check(
        pdelay_reqs > 0 && pdelay_resps_matched == pdelay_reqs && pdelay_follow_ups_matched == pdelay_reqs,
        $sformatf(
        "%0d Pdelay_Reqs: %0d Pdelay_Resps and %0d follow-ups as the model predicts",
        pdelay_reqs,
        pdelay_resps_matched,
        pdelay_follow_ups_matched
        ));

    env.checks.note($sformatf(
                    "notifications queued: %0d for fz_xchg, %0d for fz_p2p over %0d cycles, never taken %0d and %0d",
                    queued_all[XCHG],
                    queued_all[P2P],
                    stop_edge - start_edge,
                    lost_all[XCHG],
                    lost_all[P2P]
                    ));
    env.checks.note($sformatf(
                    "most waiting of one port: %0d for fz_xchg, %0d for fz_p2p", most_pending[XCHG], most_pending[P2P]));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
