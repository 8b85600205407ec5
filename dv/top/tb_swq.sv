module tb_swq;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  `include "tb_irq.svh"
  `include "tb_swq_host.svh"

  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd40;
  localparam logic [7:0] DOMAIN_UNMAPPED = 8'd99;
  localparam int TS_PORT = 1;
  localparam int RATE_PORT = 2;
  localparam int PLAIN_PORT = 3;
  localparam int STREAM_PORT = 4;
  localparam int MALFORMED_PORT = 5;
  localparam int CUT_PORT = 6;
  localparam int FULL_PORT = 7;
  localparam int TX_PORT = 0;
  localparam int RATE_BURST = 3;
  // the reset period, so the period counter's phase is the one it has had since reset
  localparam int RATE_PERIOD = 3125;
  localparam int RATE_FRAMES = 20;
  localparam int RATE_GAP = 400;
  localparam int QUEUE_RECORDS = 64;
  localparam int FULL_FRAMES = 70;
  // one record buffer, an output queue of four and a port queue of two
  localparam int SW_TS_HELD = 7;
  localparam int SW_TS_FRAMES = 10;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_IRQ_PENDING = 16'h0018;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;

  int expected_malformed[NUM_PORTS];
  int expected_duplicate[NUM_PORTS];
  int expected_no_trailer[NUM_PORTS];
  int expected_sw_ts_overflow;
  int expected_delay_req_no_ts;

  `include "fz_tb_tasks.svh"

  function automatic fz_frame ptp_frame(logic [3:0] msg_type, logic [7:0] domain, int seq_number,
                                        int port, fz_enc_e enc = ENC_L2);
    fz_frame frame = new();
    frame.enc = enc;
    frame.vlans = seq_number % 3;
    frame.dst_mac = 48'h011B_1900_0000;
    frame.src_mac = 48'h0200_0000_0F00 | port;
    frame.ipv6_trailer = enc == ENC_IPV6 && fz_is_event(msg_type);
    frame.ptp = new(msg_type);
    frame.ptp.domain = domain;
    frame.ptp.clock_id = 64'h0050_C2FF_FE00_0200 | port;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(seq_number);
    frame.ptp.transport_specific = (enc == ENC_IPV4) ? 4'd1 : 4'd0;
    frame.ptp.correction = 64'($urandom);
    frame.udp_dst = fz_is_event(msg_type) ? 16'd319 : 16'd320;
    frame.udp_src = frame.udp_dst;
    return frame;
  endfunction

  function automatic void send_rx(int port, fz_frame frame, int gap = 40);
    fz_xgmii_frame word_frame = new();
    word_frame.data = frame.build_with_fcs();
    word_frame.gap_request = gap;
    env.rx_gen[port].push(word_frame);
  endfunction

  function automatic void send_stream(int port, fz_bytes_t data, bit sof_missing = 0);
    fz_stream_frame frame = new();
    frame.data = data;
    frame.port = port;
    frame.sof_missing = sof_missing;
    env.cpu_in.push(frame);
  endfunction

  // records of every frame that entered the given ports since first_edge, against the models
  function automatic int check_trapped(int port, longint unsigned first_edge, ref bit taken[int],
                                       input string what);
    int checked = 0;
    bit used[fz_ts_key_t];
    foreach (env.rx_in_mon[port].frames[i]) begin
      fz_xgmii_frame arrived = env.rx_in_mon[port].frames[i];
      fz_bytes_t data = arrived.data;
      fz_bytes_t body;
      fz_rx_result rx;
      logic [31:0] meta[SWQ_META_WORDS];
      bit hit;
      int found;
      if (arrived.start_cycle < first_edge) continue;
      rx   = rx_model.predict(port, data, 0, cfg, arrived.capture, 0);
      body = strip_fcs(data);
      // a duplicate key finds the first copy's entry gone or refused, so only the first copy hits
      hit  = rx.insert && !used.exists(rx.key);
      if (rx.insert) used[rx.key] = 1;
      swq_meta(body, port, rx.is_ptp, rx.tb, rx.is_ptp ? rx.ptp.msg_type : 4'd0, hit, rx.entry,
               meta);
      found = find_record(body, taken, port);
      env.checks.check(found >= 0, $sformatf(
                       "%s: frame %0d of port %0d reached software byte for byte", what, i, port));
      if (found < 0) continue;
      checked++;
      foreach (meta[w])
      env.checks.check(records[found].meta[w] == meta[w], $sformatf(
                       "%s: port %0d frame %0d record word %0d reads %08h, model %08h",
                       what,
                       port,
                       i,
                       w,
                       records[found].meta[w],
                       meta[w]
                       ));
    end
    return checked;
  endfunction

  task automatic run_test();
    bit taken[int];
    int trapped_checked = 0;
    int rate_passed = 0;
    longint unsigned first_edge;
    logic [31:0] value;
    fz_bytes_t cut_data;
    fz_bytes_t after_cut;
    harness_setup("tb_swq");
    watchdog_edges = RESET_DRAIN_CYCLES + 1_000_000;
    rx_model = new();
    tx_model = new();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(0, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(0, 1 << 22));
      for (int t = 0; t < NUM_DOMAINS; t++) cfg.ctx[p][t].sync_phase = 32'h7FFF_FFFF;
    end
    cfg.port[TS_PORT].sw_timestamps = 1;
    cfg.port[RATE_PORT].rate_burst = 8'(RATE_BURST);
    cfg.port[RATE_PORT].rate_period = 24'(RATE_PERIOD);
    cfg.port[FULL_PORT].rate_period = 0;
    cfg.ctx[TX_PORT][TB].role = ROLE_MASTER;
    writer = new(env.host);
    env.use_switch = 1;
    env.cpu_out.ready_percent = 100;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    wait_reset_drain();
    irq_cycle(11, 0, "DRAIN_DONE");

    // general, TLV-carrying, reserved and unmapped messages, timed and untimed event messages
    first_edge = env.edge_count;
    begin
      fz_frame frame;
      frame = ptp_frame(MSG_ANNOUNCE, DOMAIN, 1, TS_PORT, ENC_IPV4);
      frame.ptp.add_org_tlv(20);
      send_rx(TS_PORT, frame);
      frame = ptp_frame(MSG_SIGNALING, DOMAIN, 2, TS_PORT, ENC_IPV6);
      frame.ptp.add_org_tlv(9);
      send_rx(TS_PORT, frame);
      frame = ptp_frame(MSG_MANAGEMENT, DOMAIN, 3, PLAIN_PORT);
      frame.ptp.add_null_management_tlv();
      send_rx(PLAIN_PORT, frame);
      frame = ptp_frame(MSG_FOLLOW_UP, DOMAIN, 4, TS_PORT, ENC_IPV4);
      send_rx(TS_PORT, frame);
      frame = ptp_frame(4'h5, DOMAIN, 5, TS_PORT);
      send_rx(TS_PORT, frame);
      frame = ptp_frame(MSG_SYNC, DOMAIN_UNMAPPED, 6, TS_PORT);
      send_rx(TS_PORT, frame);
      frame = ptp_frame(MSG_SYNC, DOMAIN, 7, TS_PORT, ENC_IPV6);
      send_rx(TS_PORT, frame);
      frame = ptp_frame(MSG_DELAY_REQ, DOMAIN, 8, PLAIN_PORT, ENC_IPV4);
      send_rx(PLAIN_PORT, frame);
      // the same Sync twice back to back: the second insert is refused while the first waits
      frame = ptp_frame(MSG_SYNC, DOMAIN, 9, TS_PORT);
      send_rx(TS_PORT, frame, 2);
      send_rx(TS_PORT, frame);
      expected_duplicate[TS_PORT]++;
      // a Delay_Req twice back to back into a master context: the copy has no timestamp and no answer
      frame = ptp_frame(MSG_DELAY_REQ, DOMAIN, 11, TX_PORT);
      send_rx(TX_PORT, frame, 2);
      send_rx(TX_PORT, frame);
      expected_duplicate[TX_PORT]++;
      expected_delay_req_no_ts++;
    end
    // a frame of no protocol straight from the switch
    begin
      fz_bytes_t other;
      push_be(other, 48'h0200_0000_00EE, 6);
      push_be(other, 48'h0200_0000_0044, 6);
      push_be(other, 16'h88B5, 2);
      repeat (57) other.push_back(8'($urandom));
      send_stream(STREAM_PORT, other);
      run_until_idle(20_000);
      run_edges(500);
      service_queue();
      foreach (records[i])
      if (records[i].data == other) begin
        logic [31:0] meta[SWQ_META_WORDS];
        fz_ts_entry_t none = '0;
        swq_meta(other, STREAM_PORT, 0, -1, 0, 0, none, meta);
        taken[i] = 1;
        trapped_checked++;
        foreach (meta[w])
        env.checks.check(
            records[i].meta[w] == meta[w], $sformatf(
            "non-PTP frame record word %0d reads %08h, model %08h", w, records[i].meta[w], meta[w]
            ));
      end
    end
    trapped_checked += check_trapped(TS_PORT, first_edge, taken, "trapped");
    trapped_checked += check_trapped(PLAIN_PORT, first_edge, taken, "trapped");
    env.checks.check(
        trapped_checked == records.size() && trapped_checked == 11, $sformatf(
        "%0d records read, %0d matched to their frames", records.size(), trapped_checked));
    begin
      int stamped = 0;
      foreach (records[i]) if (records[i].meta[0][24]) stamped++;
      env.checks.check(stamped == 2, $sformatf(
                       "%0d records carry a receive timestamp, 2 expected", stamped));
    end

    // the responder answered the first Delay_Req only, with the model's frame
    begin
      int answers = 0;
      int matched = 0;
      foreach (env.rx_in_mon[TX_PORT].frames[i]) begin
        fz_xgmii_frame arrived = env.rx_in_mon[TX_PORT].frames[i];
        fz_bytes_t data = arrived.data;
        fz_rx_result rx;
        fz_gen_desc_t desc = '0;
        fz_bytes_t expected;
        if (arrived.start_cycle < first_edge) continue;
        rx = rx_model.predict(TX_PORT, data, 0, cfg, arrived.capture, 0);
        if (!rx.insert || rx.ptp.msg_type != MSG_DELAY_REQ) continue;
        desc.kind = GEN_DELAY_RESP;
        desc.port = fz_port_t'(TX_PORT);
        desc.tb = fz_tb_t'(TB);
        desc.sequence_id = rx.ptp.sequence_id;
        desc.log_interval = cfg.ctx[TX_PORT][TB].log_delay_req_interval;
        desc.correction = rx.ptp.correction;
        desc.timestamp = rx.entry.ts;
        desc.requesting = {rx.ptp.clock_id, rx.ptp.port_num};
        expected = gen_frame(cfg, desc);
        foreach (env.cpu_out.frames[j])
        if (env.cpu_out.frames[j].data == expected && env.cpu_out.frames[j].port == TX_PORT)
          matched++;
        break;
      end
      foreach (env.cpu_out.frames[j]) begin
        fz_bytes_t body = env.cpu_out.frames[j].data;
        fz_parsed  parsed = parse_frame(body);
        if (parsed.is_ptp && parsed.ptp.msg_type == MSG_DELAY_RESP) answers++;
      end
      env.checks.check(answers == 1 && matched == 1, $sformatf(
                       "%0d Delay_Resp for a Delay_Req sent twice, %0d equal to the model's answer to the first",
                       answers,
                       matched
                       ));
    end

    // malformed frames, beats without a start, and a frame cut by the next start
    begin
      fz_frame bad = ptp_frame(MSG_ANNOUNCE, DOMAIN, 20, MALFORMED_PORT);
      fz_frame good = ptp_frame(MSG_ANNOUNCE, DOMAIN, 21, CUT_PORT);
      fz_frame cut = ptp_frame(MSG_ANNOUNCE, DOMAIN, 22, CUT_PORT);
      fz_bytes_t short_frame;
      fz_bytes_t stray;
      int records_before = records.size();
      bad.ptp.version = 4'd1;
      repeat (10) short_frame.push_back(8'($urandom));
      send_stream(MALFORMED_PORT, short_frame);
      send_stream(MALFORMED_PORT, bad.build());
      expected_malformed[MALFORMED_PORT] += 2;
      stray = good.build();
      send_stream(CUT_PORT, stray, 1);
      run_until_idle(20_000);
      cut_data = cut.build();
      after_cut = good.build();
      env.cpu_in.valid_percent = 100;
      send_stream(CUT_PORT, cut_data);
      send_stream(CUT_PORT, after_cut);
      while (!(env.cpu_in.current != null && env.cpu_in.current.data == cut_data && env.cpu_in.offset >= 24) &&
             env.edge_count < watchdog_edges - 100_000)
      run_edges(1);
      env.cpu_in.abandon();
      expected_malformed[CUT_PORT]++;
      run_until_idle(20_000);
      run_edges(500);
      service_queue();
      env.checks.check(records.size() == records_before + 1 && records[$].data == after_cut,
                       $sformatf(
                       "after malformed, stray and cut frames only the frame after the cut reached software (%0d)",
                       records.size() - records_before
                       ));
    end

    // the token bucket of one port, frames spaced so that tokens come back during the run
    records.delete();
    for (int k = 0; k < RATE_FRAMES; k++)
      send_rx(RATE_PORT, ptp_frame(MSG_ANNOUNCE, DOMAIN, 100 + k, RATE_PORT), RATE_GAP);
    run_until_idle(100_000);
    run_edges(500);
    service_queue();
    begin
      longint decide[$];
      bit admitted[$];
      int model_passed;
      int seen_index = 0;
      foreach (env.cpu_in.sent[i])
      if (env.cpu_in.sent[i].port == RATE_PORT)
        decide.push_back(env.cycle_of(env.cpu_in.sent[i].last_cycle - 1) + 4);
      model_passed = bucket_admits(decide, RATE_BURST, RATE_PERIOD, admitted);
      foreach (records[i]) if (records[i].meta[0][18:16] == 3'(RATE_PORT)) rate_passed++;
      env.checks.note(
          $sformatf(
          "%0d of %0d frames passed the bucket, model %0d", rate_passed, RATE_FRAMES, model_passed
          ));
      env.checks.check(decide.size() == RATE_FRAMES && rate_passed == model_passed, $sformatf(
                       "%0d of %0d frames passed a bucket of %0d per %0d cycles, model %0d",
                       rate_passed,
                       decide.size(),
                       RATE_BURST,
                       RATE_PERIOD,
                       model_passed
                       ));
      foreach (admitted[k]) begin
        if (!admitted[k]) continue;
        if (seen_index < records.size()) begin
          fz_bytes_t body = records[seen_index].data;
          fz_parsed  parsed = parse_frame(body);
          env.checks.check(parsed.is_ptp && parsed.ptp.sequence_id == 16'(100 + k), $sformatf(
                           "bucket admitted frame %0d as the model does (record holds %0d)",
                           k,
                           parsed.ptp.sequence_id
                           ));
        end
        seen_index++;
      end
    end

    // a full queue: 64 records held, the rest dropped for room
    records.delete();
    for (int k = 0; k < FULL_FRAMES; k++)
      send_rx(FULL_PORT, ptp_frame(MSG_ANNOUNCE, DOMAIN, 200 + k, FULL_PORT), 4);
    run_until_idle(50_000);
    run_edges(1_000);
    irq_cycle(5, 0, "SW_QUEUE_DROP");
    irq_cycle(0, 1, "SWQ with words offered");
    service_queue();
    env.checks.check(
        records.size() == QUEUE_RECORDS, $sformatf(
        "%0d records held by the full queue, %0d expected", records.size(), QUEUE_RECORDS));
    foreach (records[k]) begin
      fz_bytes_t body = records[k].data;
      fz_parsed  parsed = parse_frame(body);
      if (!(parsed.is_ptp && parsed.ptp.sequence_id == 16'(200 + k))) begin
        env.checks.check(0, $sformatf(
                         "full queue record %0d holds sequenceId %0d", k, parsed.ptp.sequence_id));
        break;
      end
    end
    env.host.write(REG_IRQ_STATUS, 32'h0000_0001);
    run_until_idle(2_000);
    read_register(REG_IRQ_STATUS, value);
    env.checks.check(value[0] === 1'b0, $sformatf(
                     "SWQ cleared once the queue is empty (0x%08h)", value));

    // a one-step IPv6 Sync of the port's own identity, sent by software without compensation octets
    begin
      fz_frame sync = ptp_frame(MSG_SYNC, DOMAIN, 300, TX_PORT, ENC_IPV6);
      fz_bytes_t data;
      int tx_first = env.pcs_tx_mon[TX_PORT].frames.size();
      sync.ipv6_trailer = 0;
      sync.vlans = 0;
      sync.ptp.clock_id = cfg.global_cfg.clock_id;
      sync.ptp.port_num = 16'(TX_PORT + 1);
      sync.ptp.set_two_step(0);
      data = sync.build();
      for (int k = 0; k < (data.size() + 3) / 4; k++) begin
        logic [31:0] word = 0;
        for (int b = 0; b < 4; b++) if (4 * k + b < data.size()) word[8*b+:8] = data[4*k+b];
        env.host.write(16'(16'h8000 + 4 * k), word);
      end
      env.host.write(16'h0100, {13'd0, 3'(TX_PORT), 3'd0, 1'b0, 2'd0, 10'(data.size())});
      expected_no_trailer[TX_PORT]++;
      run_until_idle(5_000);
      run_edges(2_000);
      env.checks.check(env.pcs_tx_mon[TX_PORT].frames.size() == tx_first + 1,
                       "software Sync left its port once");
      if (env.pcs_tx_mon[TX_PORT].frames.size() > tx_first) begin
        fz_xgmii_frame seen = env.pcs_tx_mon[TX_PORT].frames[tx_first];
        fz_bytes_t sent = data;
        fz_drain_t drain = '0;
        fz_tx_result tx;
        append_fcs(sent);
        tx = tx_model.predict(TX_PORT, sent, 0, cfg, seen.capture, drain);
        env.checks.check(tx.one_step_sync && tx.no_trailer && seen.data == tx.out,
                         "one-step Sync without compensation octets equals the model");
        // its UDP checksum cannot be kept without the octets, as the chapter states
        env.mark_bad_xgmii(seen.tag, "one-step IPv6 Sync without compensation octets");
      end
      irq_cycle(3, 0, "SWTX_DONE");
    end

    // egress timestamps of frames from the switch on a port with software timestamps, never read
    // until the record buffer, the output queue and the port queue are full
    begin
      fz_xgmii_frame sent[$];
      for (int k = 0; k < SW_TS_FRAMES; k++) begin
        fz_frame frame = ptp_frame(MSG_DELAY_REQ, DOMAIN, 400 + k, PLAIN_PORT, fz_enc_e'(k % 3));
        fz_xgmii_frame word_frame = new();
        word_frame.data = frame.build_with_fcs();
        word_frame.gap_request = 200;
        env.tx_gen[TS_PORT].push(word_frame);
      end
      run_until_idle(20_000);
      run_edges(500);
      foreach (env.pcs_tx_mon[TS_PORT].frames[i]) begin
        fz_bytes_t body = env.pcs_tx_mon[TS_PORT].frames[i].data;
        fz_parsed  parsed;
        repeat (4) void'(body.pop_back());
        parsed = parse_frame(body);
        if (parsed.is_ptp && parsed.ptp.msg_type == MSG_DELAY_REQ && parsed.ptp.sequence_id >= 400)
          sent.push_back(env.pcs_tx_mon[TS_PORT].frames[i]);
      end
      env.checks.check(sent.size() == SW_TS_FRAMES, $sformatf(
                       "%0d frames left port %0d", sent.size(), TS_PORT));
      irq_cycle(1, 1, "SW_TS with a record held");
      irq_cycle(8, 0, "SW_TS_OVERFLOW");
      for (int r = 0; r < SW_TS_HELD + 1; r++) begin
        int first = env.host.done.size();
        for (int i = 0; i < SW_TS_WORDS; i++) env.host.read(sw_ts_reg(i), 6000 + i);
        run_until_idle(5_000);
        run_edges(20);
        if (r < SW_TS_HELD && r < sent.size()) begin
          fz_bytes_t data = sent[r].data;
          fz_drain_t drain = '0;
          fz_tx_result tx = tx_model.predict(TS_PORT, data, 0, cfg, sent[r].capture, drain);
          logic [31:0] words[SW_TS_WORDS];
          sw_ts_record(TS_PORT, tx, words);
          env.checks.check(tx.insert && tx.consumer == CONS_SW, $sformatf(
                           "model timestamps frame %0d for software", r));
          for (int i = 0; i < SW_TS_WORDS; i++)
          env.checks.check(env.host.done[first+i].rdata == words[i], $sformatf(
                           "software timestamp record %0d word %0d reads %08h, model %08h",
                           r,
                           i,
                           env.host.done[first+i].rdata,
                           words[i]
                           ));
        end else begin
          env.checks.check(
              env.host.done[first].rdata == 0, $sformatf(
              "no record after %0d, word 0 reads %08h", SW_TS_HELD, env.host.done[first].rdata));
        end
      end
      expected_sw_ts_overflow = SW_TS_FRAMES - SW_TS_HELD;
    end

    // every port counter against the model of the frames that entered and the cases above
    begin
      int expected_counts[NUM_PORTS][PORT_COUNTERS];
      foreach (expected_counts[p, k]) expected_counts[p][k] = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (env.rx_in_mon[p].frames[i]) begin
          fz_bytes_t   data = env.rx_in_mon[p].frames[i].data;
          fz_rx_result result = rx_model.parse(data, env.rx_in_mon[p].frames[i].error_char, cfg);
          if (result.is_ptp) expected_counts[p][result.drop]++;
        end
        expected_counts[p][CNT_TS_DUPLICATE]  = expected_duplicate[p];
        expected_counts[p][CNT_SW_RATE_DROP]  = p == RATE_PORT ? RATE_FRAMES - rate_passed : 0;
        expected_counts[p][CNT_SW_QUEUE_DROP] = p == FULL_PORT ? FULL_FRAMES - QUEUE_RECORDS : 0;
        expected_counts[p][CNT_CPU_MALFORMED] = expected_malformed[p];
        expected_counts[p][CNT_TX_NO_TRAILER] = expected_no_trailer[p];
      end
      writer.read_counters(NUM_PORTS);
      run_until_idle(50_000);
      for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < PORT_COUNTERS; k++)
      env.checks.check(read_result(1000 + 100 * p + k) === 32'(expected_counts[p][k]), $sformatf(
                       "port %0d counter %0d reads %0d, model %0d",
                       p,
                       k,
                       read_result(
                           1000 + 100 * p + k
                       ),
                       expected_counts[p][k]
                       ));
      for (int k = 0; k < GLOBAL_COUNTERS; k++) begin
        int model = k == GCNT_SW_TS_OVERFLOW ? expected_sw_ts_overflow :
            (k == GCNT_DELAY_REQ_NO_TS ? expected_delay_req_no_ts : 0);
        env.checks.check(read_result(2000 + k) === 32'(model), $sformatf(
                         "global counter %0d reads %0d, model %0d", k, read_result(2000 + k), model
                         ));
      end
    end
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
