module tb_note_overflow;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  `include "tb_irq.svh"
  `include "fz_tb_state.svh"

  localparam int PORT = 5;
  localparam int TB = 1;
  localparam logic [7:0] DOMAIN = 8'd44;
  localparam logic [15:0] FIRST_SEQUENCE = 16'h7FF0;

  // more Syncs than the port and output queues of the timestamp store chapter (Queues) hold
  // outside the bank
  localparam int OUT_QUEUES = 2 + 4;
  localparam int SYNCS = 13;
  localparam int SYNC_GAP = 150;
  localparam int SYNC_INTERVAL = 3000;
  localparam int DELAY_REQ_SPACING = 2100;
  localparam int RECOVERY_CYCLES = 24_000;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;

  `include "fz_tb_tasks.svh"

  // notifications that fz_xchg takes, as both sides of the handshake see them
  int notes_taken;
  bit counting_notes;

  always @(posedge clk) begin
    if (counting_notes && dut.note_xchg_valid === 1'b1 && dut.note_xchg_ready === 1'b1) notes_taken++;
  end

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.global_cfg.age_tick = 0;
    cfg.global_cfg.age_limit = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) begin
      fz_template_t tpl = cfg.port[p].template_hdr;
      tpl.encap = ENCAP_IPV4;
      tpl.vlans = 2'd1;
      tpl.outer_tci = 16'(16'h0300 + p);
      tpl.src_mac = 48'h0200_00AA_BB00 | p;
      tpl.ipv4_src = 32'hC0A8_1410 + p;
      cfg.port[p].template_hdr = tpl;
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      for (int t = 0; t < NUM_DOMAINS; t++) cfg.ctx[p][t].sync_phase = 32'h7FFF_FFFF;
    end
    // a master that launches nothing of its own until the recovery phase
    cfg.ctx[PORT][TB].role = ROLE_MASTER;
    cfg.ctx[PORT][TB].two_step = 1;
    cfg.ctx[PORT][TB].sync_interval = SYNC_INTERVAL;
    cfg.ctx[PORT][TB].log_sync_interval = 8'hFD;
    cfg.ctx[PORT][TB].log_delay_req_interval = 8'h02;
  endfunction

  task automatic read_counters();
    writer.read_counters(NUM_PORTS);
    env.host.read(REG_IRQ_STATUS, 3000);
    run_until_idle(50_000);
  endtask

  // Delay_Req from a slave link partner
  function automatic fz_bytes_t partner_delay_req(int seq_number);
    fz_frame frame = new();
    frame.enc = fz_enc_e'($urandom_range(2));
    frame.vlans = $urandom_range(2);
    frame.ipv6_trailer = frame.enc == ENC_IPV6;
    frame.src_mac = 48'h0200_0077_0000 | PORT;
    frame.ptp = new(4'h1);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = 64'h0011_22FF_FE77_0000 | PORT;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(seq_number);
    frame.ptp.correction = 64'($urandom_range(0, 1 << 24));
    frame.ptp.log_interval = 8'h7F;
    return frame.build_with_fcs();
  endfunction

  // the Follow_Up of a Sync on the link, as the model builds it
  function automatic fz_bytes_t expected_follow_up(fz_xgmii_frame sync);
    fz_tx_result  predicted = tx_model.predict(PORT, sync.data, 0, cfg, sync.capture, '0);
    fz_gen_desc_t desc = '0;
    desc.kind = GEN_FOLLOW_UP;
    desc.port = fz_port_t'(PORT);
    desc.tb = fz_tb_t'(TB);
    desc.sequence_id = predicted.parsed.ptp.sequence_id;
    desc.log_interval = cfg.ctx[PORT][TB].log_sync_interval;
    desc.correction = predicted.parsed.ptp.correction;
    desc.timestamp = predicted.egress;
    return gen_frame(cfg, desc);
  endfunction

  function automatic int find_generated(fz_bytes_t expected, longint unsigned after, ref bit used[int]);
    foreach (env.cpu_out.frames[j])
    if (!used.exists(
            j
        ) && env.cpu_out.frames[j].first_cycle > after && env.cpu_out.frames[j].port == PORT &&
            env.cpu_out.frames[j].data == expected) begin
      used[j] = 1;
      return j;
    end
    return -1;
  endfunction

  function automatic int count_generated(logic [3:0] msg_type, longint unsigned after, longint unsigned until_edge);
    int count = 0;
    foreach (env.cpu_out.frames[j]) begin
      fz_bytes_t data = env.cpu_out.frames[j].data;
      fz_parsed  parsed;
      if (env.cpu_out.frames[j].first_cycle <= after || env.cpu_out.frames[j].first_cycle > until_edge) continue;
      parsed = parse_frame(data);
      if (parsed.is_ptp && parsed.ptp.msg_type == msg_type) count++;
    end
    return count;
  endfunction

  // the injected Syncs: every one has its Follow_Up, sent after the release
  function automatic void check_injected(longint unsigned start_edge, longint unsigned release_edge, ref bit used[int]);
    int seen = 0;
    int with_follow_up = 0;
    foreach (env.pcs_tx_mon[PORT].frames[i]) begin
      fz_xgmii_frame sync = env.pcs_tx_mon[PORT].frames[i];
      fz_parsed parsed;
      int index;
      int found;
      if (sync.start_cycle < start_edge) continue;
      parsed = parse_with_fcs(sync.data);
      if (!parsed.is_ptp || parsed.ptp.msg_type != MSG_SYNC) continue;
      index = int'(16'(parsed.ptp.sequence_id - FIRST_SEQUENCE));
      if (index >= SYNCS) continue;
      seen++;
      found = find_generated(expected_follow_up(sync), start_edge, used);
      if (found >= 0) with_follow_up++;
      env.checks.check(found >= 0 && env.cpu_out.frames[found].first_cycle > release_edge, $sformatf(
                       "held Sync %0d of %0d: Follow_Up equal to the model after the release", index, SYNCS));
    end
    env.checks.check(seen == SYNCS, $sformatf("%0d of %0d injected Syncs left the port", seen, SYNCS));
    env.checks.check(count_generated(MSG_FOLLOW_UP, start_edge, release_edge) == 0,
                     "no Follow_Up while the notifications are held");
    env.checks.note($sformatf(
                    "%0d Syncs sent while fz_xchg was held back, %0d have their Follow_Up", SYNCS, with_follow_up));
  endfunction

  // frames of the recovery phase against the model: every Sync of the context, its Follow_Up and
  // every Delay_Resp
  function automatic void check_recovery(longint unsigned start_edge, ref bit used[int]);
    fz_ts_t t4[$];
    fz_bytes_t requests[$];
    int sync_count = 0;
    int follow_ups = 0;
    int responses = 0;
    int syncs_on_link = 0;

    foreach (env.rx_in_mon[PORT].frames[i]) begin
      fz_bytes_t   data = env.rx_in_mon[PORT].frames[i].data;
      fz_rx_result rx;
      if (env.rx_in_mon[PORT].frames[i].start_cycle < start_edge) continue;
      rx = rx_model.predict(PORT, data, 0, cfg, env.rx_in_mon[PORT].frames[i].capture, 0);
      if (!rx.is_ptp || rx.ptp.msg_type != MSG_DELAY_REQ) continue;
      t4.push_back(rx.entry.ts);
      repeat (4) void'(data.pop_back());
      requests.push_back(data);
    end

    foreach (env.pcs_tx_mon[PORT].frames[i]) begin
      fz_xgmii_frame sync = env.pcs_tx_mon[PORT].frames[i];
      fz_parsed parsed;
      if (sync.start_cycle < start_edge) continue;
      parsed = parse_with_fcs(sync.data);
      if (!parsed.is_ptp || parsed.ptp.msg_type != MSG_SYNC) continue;
      syncs_on_link++;
      if (find_generated(expected_follow_up(sync), start_edge, used) >= 0) follow_ups++;
      else env.checks.check(0, $sformatf("recovery Sync %0d: no Follow_Up equal to the model", parsed.ptp.sequence_id));
    end

    foreach (env.cpu_out.frames[j]) begin
      fz_stream_frame frame = env.cpu_out.frames[j];
      fz_bytes_t data = frame.data;
      fz_parsed parsed;
      fz_gen_desc_t desc = '0;
      if (frame.first_cycle <= start_edge || frame.port != PORT) continue;
      parsed = parse_frame(data);
      if (!parsed.is_ptp) continue;
      desc.port = fz_port_t'(PORT);
      desc.tb   = fz_tb_t'(TB);
      if (parsed.ptp.msg_type == MSG_SYNC) begin
        desc.kind = GEN_SYNC;
        desc.sequence_id = 16'(sync_count++);
        desc.two_step = 1;
        desc.log_interval = cfg.ctx[PORT][TB].log_sync_interval;
      end else if (parsed.ptp.msg_type == MSG_DELAY_RESP) begin
        int index = -1;
        fz_parsed request;
        foreach (requests[k]) begin
          fz_bytes_t candidate = requests[k];
          request = parse_frame(candidate);
          if (request.ptp.sequence_id == parsed.ptp.sequence_id) begin
            index = k;
            break;
          end
        end
        env.checks.check(index >= 0, $sformatf("Delay_Resp %0d answers a Delay_Req", parsed.ptp.sequence_id));
        if (index < 0) continue;
        desc.kind = GEN_DELAY_RESP;
        desc.sequence_id = request.ptp.sequence_id;
        desc.log_interval = cfg.ctx[PORT][TB].log_delay_req_interval;
        desc.correction = request.ptp.correction;
        desc.timestamp = t4[index];
        desc.requesting = {request.ptp.clock_id, request.ptp.port_num};
        responses++;
      end else continue;
      env.checks.check(
          data == gen_frame(cfg, desc), $sformatf(
          "recovery: generated type %0h seq %0d equals the model", parsed.ptp.msg_type, parsed.ptp.sequence_id));
    end
    env.checks.check(sync_count >= RECOVERY_CYCLES / SYNC_INTERVAL - 2 && syncs_on_link == sync_count, $sformatf(
                     "recovery: %0d Syncs generated, %0d on the link", sync_count, syncs_on_link));
    env.checks.check(follow_ups == syncs_on_link, $sformatf(
                     "recovery: %0d of %0d Syncs have their Follow_Up", follow_ups, syncs_on_link));
    env.checks.check(count_generated(MSG_FOLLOW_UP, start_edge, env.edge_count) == follow_ups, $sformatf(
                     "recovery: %0d Follow_Ups generated, %0d expected",
                     count_generated(
                         MSG_FOLLOW_UP, start_edge, env.edge_count
                     ),
                     follow_ups
                     ));
    env.checks.check(responses == requests.size() && responses > 0, $sformatf(
                     "recovery: %0d Delay_Resp for %0d Delay_Req", responses, requests.size()));
    env.checks.note($sformatf("recovery: %0d Syncs with Follow_Up, %0d Delay_Resp checked", follow_ups, responses));
  endfunction

  task automatic run_test();
    longint unsigned start_edge;
    longint unsigned release_edge;
    longint unsigned recovery_edge;
    logic [31:0] status;
    bit used[int];
    int stored[] = new[NUM_PORTS];
    harness_setup("tb_note_overflow");
    watchdog_edges = RESET_DRAIN_CYCLES + 200_000;
    rx_model = new();
    tx_model = new();
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    wait_reset_drain();

    // fz_xchg held back: the store sees no ready and fz_xchg sees no notification
    @(negedge clk);
    force dut.note_xchg_ready = 1'b0;
    force dut.note_xchg_valid = 1'b0;
    counting_notes = 1;
    start_edge = env.edge_count;
    for (int i = 0; i < SYNCS; i++)
      env.queue_tx(PORT, own_sync_frame(cfg, PORT, TB, 16'(FIRST_SEQUENCE + i)), SYNC_GAP);
    run_until_idle(SYNCS * (SYNC_GAP + 40) + 1_000);
    run_edges(SHIM_LATENCY + 200);
    env.checks.check(notes_taken == 0, $sformatf("%0d notifications taken while held back", notes_taken));
    read_counters();
    env.checks.check(global_value(GCNT_NOTE_OVERFLOW) == 0, $sformatf(
                     "NOTE_OVERFLOW reads %0d while %0d notifications are held, more than the %0d queue places",
                     global_value(
                         GCNT_NOTE_OVERFLOW
                     ),
                     SYNCS,
                     OUT_QUEUES
                     ));
    stored[PORT] = SYNCS;
    check_occupancy(stored, "held back");

    // entries whose notification was not taken do not age
    env.host.write(REG_AGE, {12'd0, 4'd1, 16'd1_000});
    run_until_idle(2_000);
    run_edges(2_500);
    env.host.write(REG_AGE, 32'd0);
    run_until_idle(2_000);
    check_occupancy(stored, "held through aging");

    // released together on a falling edge, so neither side sees one without the other
    @(negedge clk);
    release dut.note_xchg_ready;
    release dut.note_xchg_valid;
    release_edge = env.edge_count;
    run_edges(2_000);
    counting_notes = 0;
    env.checks.check(notes_taken == SYNCS, $sformatf(
                     "%0d notifications taken after the release, %0d held", notes_taken, SYNCS));
    read_counters();
    status = read_result(3000);
    env.checks.check(global_value(GCNT_NOTE_OVERFLOW) == 0, $sformatf(
                     "NOTE_OVERFLOW reads %0d after the release", global_value(GCNT_NOTE_OVERFLOW)));
    env.checks.check(status[7] === 1'b0, $sformatf("IRQ_STATUS 0x%08h has NOTE_OVERFLOW clear", status));
    env.checks.check(counter_value(PORT, CNT_TS_OVERFLOW) == 0 && counter_value(PORT, CNT_TS_DUPLICATE) == 0 && counter_value(
                     PORT, CNT_TS_AGED) == 0, $sformatf("port %0d: no store insert refused or aged", PORT));
    env.checks.check(global_value(GCNT_FOLLOW_UP_TIMEOUT) == 0, "no Follow_Up credit timed out");
    check_injected(start_edge, release_edge, used);
    stored[PORT] = 0;
    check_occupancy(stored, "held notifications taken");

    // recovery: the context launches its own Syncs and answers a partner's Delay_Reqs
    recovery_edge = env.edge_count;
    cfg.ctx[PORT][TB].sync_phase = 1_000;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_DISABLED);
    env.host.write(ctx_reg(PORT, TB, 16'h0C), cfg.ctx[PORT][TB].sync_phase);
    run_until_idle(2_000);
    run_edges(600);
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_MASTER);
    for (int k = 0; k < RECOVERY_CYCLES / DELAY_REQ_SPACING; k++) begin
      env.queue_rx(PORT, partner_delay_req(k), 0, 0, env.edge_count + $urandom_range(0, 400));
      run_edges(DELAY_REQ_SPACING);
    end
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(4_000);
    read_counters();
    env.checks.check(global_value(GCNT_NOTE_OVERFLOW) == 0, $sformatf(
                     "NOTE_OVERFLOW reads %0d after recovery", global_value(GCNT_NOTE_OVERFLOW)));
    check_recovery(recovery_edge, used);
    check_occupancy(stored, "recovery ended");
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
