module tb_note_load;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

  localparam int RUN_CYCLES = 12_000;
  // the switch stops taking generated frames for a while in every round
  localparam int STALL_ROUND = 4_000;
  localparam int STALL_CYCLES = 1_200;
  localparam int INTERVAL = 256;
  localparam int PDELAY_INTERVAL = 1_024;
  localparam int PEER_REQUEST_SPACING = 300;
  // longest time the switch holds a generated frame (Streams to the CPU port)
  localparam int SWITCH_DELAY_MAX = 385;

  // queue depths of the timestamp store chapter (Queues)
  localparam int PORT_QUEUE = 4;
  localparam int OUTPUT_QUEUE = 4;

  localparam int XCHG = 0;
  localparam int P2P = 1;

  fz_cfg_t cfg;
  fz_tx_model tx_model;
  fz_config_writer writer;
  fz_peer peers[NUM_PORTS];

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

  // every context busy at the shortest interval, two masters and two slaves on each port, peer
  // delay with two-step answers on the upper half of the ports, the shortest frames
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
      cfg.port[p].peer_enable = peer_port(p);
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

  function automatic logic [31:0] read_result(int tag);
    logic [31:0] value = 'x;
    foreach (env.host.done[i])
    if (!env.host.done[i].op.write && env.host.done[i].op.tag == tag) value = env.host.done[i].rdata;
    return value;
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

  task automatic run_test();
    longint unsigned start_edge;
    longint unsigned stop_edge;
    logic [31:0] status;
    int most_pending[2];
    int lost_all[2];
    int most_total[2];
    int queued_all[2];
    int syncs = 0;
    int follow_ups = 0;
    harness_setup("tb_note_load");
    watchdog_edges = POST_RESET_DRAIN + 200_000;
    tx_model = new();
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    env.cpu_out.ready_percent = 100;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    run_edges(POST_RESET_DRAIN + 1_000 - env.cycle_of(env.edge_count));

    counting_notes = 1;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.ctx[p][t].role = role_of(t);
        env.host.write(ctx_reg(p, t, 16'h00), cfg.ctx[p][t].role);
      end
    run_until_idle(2_000);
    start_edge = env.edge_count;
    foreach (peers[p]) begin
      peers[p] = new();
      peers[p].domain = cfg.tb[0].domain;
      peers[p].clock_id = 64'h0050_C2FF_FE99_0000 | p;
      if (peer_port(p))
        for (int k = 0; k < RUN_CYCLES / PEER_REQUEST_SPACING; k++)
        peers[p].request(env.rx_gen[p], start_edge + 64'(k * PEER_REQUEST_SPACING) + 64'($urandom_range(0, 100)));
    end
    // the switch holds each generated frame for up to its limit, so frames leave in bursts
    while (env.edge_count < start_edge + RUN_CYCLES) begin
      env.switch_model.generated_delay = $urandom_range(0, 3) == 0 ? $urandom_range(1, SWITCH_DELAY_MAX) : 1;
      env.cpu_out.ready_percent = (env.edge_count - start_edge) % STALL_ROUND >= STALL_ROUND - STALL_CYCLES ? 0 : 100;
      run_edges(1);
    end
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
    env.host.read(REG_IRQ_STATUS, 3000);
    run_until_idle(50_000);
    status = read_result(3000);
    env.checks.check(read_result(2000 + GCNT_FOLLOW_UP_TIMEOUT) === 32'd0, "no Follow_Up credit timed out");

    // notifications of each port in the store's queues, from the model's inserts and the takes seen
    for (int d = 0; d < 2; d++) begin
      longint unsigned events[$];
      int total = 0;
      most_pending[d] = 0;
      most_total[d]   = 0;
      queued_all[d]   = 0;
      lost_all[d]     = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint unsigned queued[$];
        fz_ts_key_t keys[$];
        bit taken[$];
        int pending = 0;
        int port_most = 0;
        int lost = 0;
        int q = 0;
        int k = 0;
        queued_edges(d, p, stop_edge, queued, keys);
        queued_all[d] += queued.size();
        // a notification is lost when no take carries its key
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
        // running count over both lists in edge order, a take in the cycle of its queueing first
        while (q < queued.size() || k < take_edges[d][p].size()) begin
          if (k < take_edges[d][p].size() && (q >= queued.size() || take_edges[d][p][k] <= queued[q])) begin
            events.push_back({take_edges[d][p][k], 1'b0});
            pending--;
            k++;
          end else begin
            events.push_back({queued[q], 1'b1});
            pending++;
            q++;
          end
          if (pending > port_most) port_most = pending;
        end
        if (port_most > most_pending[d]) most_pending[d] = port_most;
        // a notification is lost only when the port's own queue is full, so with the lost one at
        // least one more than the port queue waited
        if (lost > 0)
          env.checks.check(port_most >= PORT_QUEUE + 1, $sformatf(
                           "%s port %0d: %0d lost while at most %0d waited, the port queue holds %0d",
                           d == XCHG ? "fz_xchg" : "fz_p2p",
                           p,
                           lost,
                           port_most,
                           PORT_QUEUE
                           ));
      end
      events.sort();
      foreach (events[i]) begin
        total += events[i][0] ? 1 : -1;
        if (total > most_total[d]) most_total[d] = total;
      end
    end
    env.checks.check(queued_all[XCHG] > 0 && queued_all[P2P] > 0, $sformatf(
                     "notifications queued: %0d for fz_xchg, %0d for fz_p2p", queued_all[XCHG], queued_all[P2P]));
    // every notification is taken or lost, and every loss is counted
    env.checks.check(read_result(2000 + GCNT_NOTE_OVERFLOW) === 32'(lost_all[XCHG] + lost_all[P2P]), $sformatf(
                     "NOTE_OVERFLOW reads %0d, %0d notifications were never taken",
                     read_result(
                         2000 + GCNT_NOTE_OVERFLOW
                     ),
                     lost_all[XCHG] + lost_all[P2P]
                     ));
    env.checks.check(status[7] === (lost_all[XCHG] + lost_all[P2P] > 0), $sformatf(
                     "IRQ_STATUS 0x%08h: NOTE_OVERFLOW set exactly when a notification was lost", status));

    // every own two-step Sync on the link before the stop has its Follow_Up
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.pcs_tx_mon[p].frames[i]) begin
        fz_xgmii_frame sent = env.tx_in_mon[p].frames[i];
        fz_tx_result   predicted;
        if (sent.start_cycle >= stop_edge) break;
        predicted = tx_model.predict(p, sent.data, 0, cfg, env.pcs_tx_mon[p].frames[i].capture, '0);
        if (predicted.insert && predicted.consumer == CONS_XCHG && predicted.parsed.ptp.msg_type == MSG_SYNC) syncs++;
      end
    foreach (env.cpu_out.frames[j]) begin
      fz_bytes_t data = env.cpu_out.frames[j].data;
      fz_parsed  parsed = parse_frame(data);
      if (parsed.is_ptp && parsed.ptp.msg_type == MSG_FOLLOW_UP) follow_ups++;
    end
    env.checks.check(syncs > 0 && follow_ups >= syncs - lost_all[XCHG], $sformatf(
                     "%0d Follow_Ups generated for %0d two-step Syncs sent before the stop, %0d notifications lost",
                     follow_ups,
                     syncs,
                     lost_all[XCHG]
                     ));
    env.checks.note($sformatf(
                    "notifications queued: %0d for fz_xchg, %0d for fz_p2p over %0d cycles, lost %0d and %0d",
                    queued_all[XCHG],
                    queued_all[P2P],
                    stop_edge - start_edge,
                    lost_all[XCHG],
                    lost_all[P2P]
                    ));
    env.checks.note($sformatf(
                    "most waiting of one port: %0d for fz_xchg, %0d for fz_p2p; of all ports: %0d and %0d; port queue %0d, output queue %0d",
                    most_pending[XCHG],
                    most_pending[P2P],
                    most_total[XCHG],
                    most_total[P2P],
                    PORT_QUEUE,
                    OUTPUT_QUEUE
                    ));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
