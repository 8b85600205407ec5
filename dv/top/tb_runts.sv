module tb_runts;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int LATENCY = SHIM_LATENCY;
  localparam logic [7:0] DOMAIN_CLOCK = 8'd0;
  localparam logic [7:0] DOMAIN_TC = 8'd1;
  localparam int BURSTS_PER_PHASE = 40;
  localparam int COUNTERS = 29;
  localparam int CNT_RX_EDIT_REFUSED = 27;
  localparam int CNT_TX_EDIT_REFUSED = 28;
  localparam int GLOBAL_COUNTERS = 11;
  // no frame starts this close to the end of the post-reset drain window, whose edge the model
  // takes at the start character
  localparam int DRAIN_MARGIN = 4_000;

  typedef enum int {
    SYNC_ONE_STEP,
    SYNC_TWO_STEP,
    SYNC_TC,
    SYNC_KINDS
  } sync_kind_e;

  fz_cfg_t cfg;
  int sequence_next[NUM_PORTS][2];
  int runts_sent[2];
  int expected_counts[NUM_PORTS][COUNTERS];
  int words_differ[NUM_PORTS][2];
  int frames_checked;
  fz_edit_requests requests[2][NUM_PORTS][int];
  fz_line_model lines[2][NUM_PORTS];
  // the stream being built and the line bytes of its current frame
  fz_xgmii_t stream[$];
  byte unsigned octets[$];
  bit controls[$];
  int requests_dropped;
  int frames_edited;

  // whole frames: own Syncs of the port towards the PCS, Syncs of a link partner from it, and
  // transparent Syncs either way
  function automatic fz_frame sync_frame(int port, bit tx, sync_kind_e kind);
    fz_frame frame = new();
    int pick = $urandom_range(5);
    frame.enc = pick < 3 ? ENC_L2 : (pick < 5 ? ENC_IPV4 : ENC_IPV6);
    frame.vlans = $urandom_range(3) == 0 ? $urandom_range(1, 2) : 0;
    frame.tci[0] = 16'($urandom);
    frame.tci[1] = 16'($urandom);
    frame.src_mac = {16'h0200, 16'(port), 16'($urandom)};
    frame.udp_csum_zero = frame.enc == ENC_IPV4 && $urandom_range(3) == 0;
    frame.ipv6_trailer = frame.enc == ENC_IPV6;
    frame.ptp = new(MSG_SYNC);
    frame.ptp.domain = kind == SYNC_TC ? DOMAIN_TC : DOMAIN_CLOCK;
    frame.ptp.set_two_step(kind == SYNC_TWO_STEP || (kind == SYNC_TC && $urandom_range(1)));
    if (tx && kind == SYNC_ONE_STEP) begin
      frame.ptp.clock_id = cfg.global_cfg.clock_id;
      frame.ptp.port_num = 16'(port + 1);
    end else begin
      frame.ptp.clock_id = 64'h0011_22FF_FE33_4400 | port;
      frame.ptp.port_num = 16'd1;
    end
    frame.ptp.sequence_id = 16'(sequence_next[port][tx]++);
    frame.ptp.correction = {$urandom, $urandom} >>> $urandom_range(8, 40);
    frame.ptp.ts_sec = 48'($urandom);
    frame.ptp.ts_ns = $urandom_range(999_999_999);
    return frame;
  endfunction

  // the line bytes of a frame: start, preamble, SFD, the frame, and no terminate
  function automatic void line_bytes(fz_bytes_t data);
    octets.delete();
    controls.delete();
    octets.push_back(8'hFB);
    controls.push_back(1);
    repeat (6) begin
      octets.push_back(8'h55);
      controls.push_back(0);
    end
    octets.push_back(8'hD5);
    controls.push_back(0);
    foreach (data[i]) begin
      octets.push_back(data[i]);
      controls.push_back(0);
    end
  endfunction

  function automatic void push_words();
    while (octets.size() % 4 != 0) begin
      octets.push_back(8'h07);
      controls.push_back(1);
    end
    for (int i = 0; i < octets.size(); i += 4) begin
      fz_xgmii_t word;
      for (int lane = 0; lane < 4; lane++) begin
        word.data[8*lane+:8] = octets[i+lane];
        word.ctrl[lane] = controls[i+lane];
      end
      stream.push_back(word);
    end
  endfunction

  function automatic void push_idle(int count);
    repeat (count) stream.push_back(XGMII_IDLE_WORD);
  endfunction

  // a whole frame with its terminate, and at least one idle word after it
  function automatic void push_frame(int port, bit tx, sync_kind_e kind);
    fz_frame frame = sync_frame(port, tx, kind);
    line_bytes(frame.build_with_fcs());
    octets.push_back(8'hFD);
    controls.push_back(1);
    push_words();
    push_idle($urandom_range(1, 3));
  endfunction

  // a runt of 1 to 15 words cut from a Sync: with a terminate in its last word or none, error
  // characters among its bytes, and the next start right after it or after a gap
  function automatic void push_runt(int port, bit tx, int length, bit plain);
    fz_frame frame = sync_frame(port, tx, sync_kind_e'($urandom_range(SYNC_KINDS - 1)));
    bit terminate = $urandom_range(2) != 0;
    int errors = (!plain && $urandom_range(3) == 0) ? $urandom_range(1, 2) : 0;
    frame.enc = (!plain && $urandom_range(4) == 0) ? ENC_IPV4 : ENC_L2;
    if (plain) frame.vlans = 0;
    frame.ipv6_trailer = 0;
    line_bytes(frame.build_with_fcs());
    while (octets.size() > 4 * length) begin
      void'(octets.pop_back());
      void'(controls.pop_back());
    end
    if (terminate && length >= 3) begin
      int lane = $urandom_range(3);
      while (octets.size() > 4 * (length - 1) + lane) begin
        void'(octets.pop_back());
        void'(controls.pop_back());
      end
      octets.push_back(8'hFD);
      controls.push_back(1);
    end
    for (int i = 0; i < errors && length > 2; i++) begin
      int position = $urandom_range(8, octets.size() - 1);
      if (controls[position]) continue;
      octets[position]   = 8'hFE;
      controls[position] = 1;
    end
    push_words();
    runts_sent[tx]++;
  endfunction

  // two runts whose starts are nine or ten words apart and a whole Sync right behind them: when
  // the runts carry a spoil request, the Sync finds both request sets held
  function automatic void push_crowd(int port, bit tx);
    push_runt(port, tx, $urandom_range(9, 10), 1);
    push_runt(port, tx, $urandom_range(9, 10), 1);
    if ($urandom_range(1)) push_runt(port, tx, $urandom_range(9, 10), 1);
    else push_frame(port, tx, sync_kind_e'($urandom_range(SYNC_KINDS - 1)));
  endfunction

  // a terminate with no start before it, alone or after a few data words
  function automatic void push_stray();
    fz_xgmii_t word = XGMII_IDLE_WORD;
    repeat ($urandom_range(0, 2)) stream.push_back('{data: $urandom, ctrl: 4'h0});
    word.data[7:0] = 8'hFD;
    stream.push_back(word);
    push_idle($urandom_range(0, 2));
  endfunction

  // bursts of runts between whole Syncs of every kind
  function automatic void make_phase(int port, bit tx);
    stream.delete();
    for (int burst = 0; burst < BURSTS_PER_PHASE; burst++) begin
      int runts = $urandom_range(1, 6);
      bit dense = $urandom_range(1);
      push_frame(port, tx, sync_kind_e'(burst % SYNC_KINDS));
      if ($urandom_range(4) == 0) push_stray();
      for (int i = 0; i < runts; i++) begin
        push_runt(port, tx, dense ? $urandom_range(7, 13) : $urandom_range(1, 15), 0);
        if (!dense || $urandom_range(3) == 0) push_idle($urandom_range(0, 3));
      end
      if ($urandom_range(2) == 0) push_crowd(port, tx);
      // a whole frame right behind the burst, with no idle word before its start
      if ($urandom_range(1)) push_frame(port, tx, sync_kind_e'($urandom_range(SYNC_KINDS - 1)));
      push_idle($urandom_range(0, 4));
    end
    push_idle(8);
  endfunction

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[0].map_valid = 1;
    cfg.tb[0].domain = DOMAIN_CLOCK;
    cfg.tb[1].map_valid = 1;
    cfg.tb[1].domain = DOMAIN_TC;
    cfg.tb[1].tc_mode = TC_E2E;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(0, 1 << 20));
      cfg.port[p].tx_latency = 32'($urandom_range(0, 1 << 20));
      cfg.port[p].asymmetry = 32'($signed($urandom_range(0, 1 << 21)) - (1 << 20));
      // the master contexts never launch during the test, so no frame is generated
      cfg.ctx[p][0].role = ROLE_MASTER;
      cfg.ctx[p][0].sync_phase = 32'h7FFF_FFFF;
    end
  endfunction

  // the requests that the shims make for each frame, keyed by its start word, from the frames
  // that start at or after a word; cycles are those of the word stream, start character in cycle 0
  function automatic void rx_requests(int port, int first);
    fz_line_frame frames[$];
    fz_rx_model model = new();
    parser_frames(env.rx_in_words[port], first, frames);
    foreach (frames[f]) begin
      fz_line_frame frame = frames[f];
      fz_rx_result result;
      fz_time_bus_t capture = env.time_bus.at(frame.start);
      result = model.predict(port, frame.data, frame.error_char, cfg, capture, 0);
      if (result.is_ptp) expected_counts[port][result.drop]++;
      if (result.edited) begin
        fz_edit_requests edit = new();
        // the walker's pulse follows the word registered once, and the apply follows the pulse
        edit.corr = 1;
        edit.corr_cycle = frame.start + 2 + (result.ptp_off + 18) / 4 + 3;
        edit.addend = -result.net;
        edit.where = result;
        requests[0][port][frame.start] = edit;
      end
    end
  endfunction

  function automatic void tx_requests(int port, int first);
    fz_line_frame frames[$];
    fz_tx_model model = new();
    parser_frames(env.tx_in_words[port], first, frames);
    foreach (frames[f]) begin
      fz_line_frame frame = frames[f];
      fz_tx_result result;
      fz_drain_t drain = '0;
      fz_time_bus_t capture = env.time_bus.at(frame.start + LATENCY);
      int type_valid;
      int hdr_valid;
      drain.all = env.cycle_of(frame.start + 1) < RESET_DRAIN_CYCLES;
      result = model.predict(port, frame.data, frame.error_char, cfg, capture, drain);
      if (result.parsed.is_ptp && result.parsed.event_msg && result.parsed.ptp_seen >= 8) begin
        fz_edit_requests edit = new();
        fz_rx_result where = result.parsed;
        type_valid = frame.start + 2 + (where.ptp_off + 6) / 4 + 1;
        hdr_valid = frame.start + 2 + (where.ptp_off + 34) / 4 + 1;
        edit.where = where;
        edit.spoil = result.spoiled;
        edit.spoil_cycle = type_valid;
        if (where.early_ok && where.ptp_seen >= 36 && result.one_step_sync) begin
          edit.corr = 1;
          edit.corr_cycle = hdr_valid;
          edit.addend = {48'd0, result.egress.frac};
          edit.ovr = 1;
          edit.ovr_cycle = hdr_valid > type_valid + 4 ? hdr_valid : type_valid + 4;
          if (edit.ovr_cycle < frame.start + 16) edit.ovr_cycle = frame.start + 16;
          edit.stamp = result.egress;
        end else if (where.early_ok && where.ptp_seen >= 36 && result.transparent) begin
          edit.corr = 1;
          edit.corr_cycle = hdr_valid;
          edit.addend = where.ptp.msg_type == MSG_SYNC ? result.egress_count :
              result.egress_count - fz_corr_t'(signed'(cfg.port[port].asymmetry));
        end
        if (edit.any()) requests[1][port][frame.start] = edit;
      end
    end
  endfunction

  // requests of the frames of a phase, while the time bus of their capture cycles is still held
  function automatic void collect_requests(int first);
    env.checks.check(env.time_bus.has(first), $sformatf("time bus still held from cycle %0d", env.cycle_of(first)));
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_requests(p, first);
      tx_requests(p, first);
    end
  endfunction

  // every word that leaves against the engine model fed with the shims' requests
  function automatic void check_port(int port, bit tx);
    fz_line_model line = new();
    fz_xgmii_t expected[$];
    int first = int'(env.first_release());
    int differ = 0;
    if (tx) line.run(env.tx_in_words[port], first, requests[1][port], expected);
    else line.run(env.rx_in_words[port], first, requests[0][port], expected);
    for (int e = first + LATENCY + 1; e < (tx ? env.tx_out_words[port].size() : env.rx_out_words[port].size()); e++) begin
      fz_xgmii_t seen = tx ? env.tx_out_words[port][e] : env.rx_out_words[port][e];
      if (seen !== expected[e-LATENCY-1]) begin
        differ++;
        if (differ == 1) env.checks.note(line.describe(e - LATENCY - 1));
        if (differ <= 3)
          env.checks.check(0, $sformatf(
                           "%s[%0d] word %0d at cycle %0d is %09h, model %09h (input %09h)",
                           tx ? "pcs_tx" : "mac_rx",
                           port,
                           e - LATENCY - 1,
                           env.cycle_of(e),
                           seen,
                           expected[e-LATENCY-1],
                           tx ? env.tx_in_words[port][e-LATENCY-1] : env.rx_in_words[port][e-LATENCY-1]
                           ));
      end
    end
    env.checks.check(differ == 0, $sformatf(
                     "%s[%0d]: every word equals the model (%0d differ)", tx ? "pcs_tx" : "mac_rx", port, differ));
    words_differ[port][tx] = differ;
    lines[tx][port] = line;
    foreach (line.refused_starts[i]) begin
      if (tx) env.refused_tx[port][line.refused_starts[i]+1] = 1;
      else env.refused_rx[port][line.refused_starts[i]+1] = 1;
    end
    if (tx) begin
      expected_counts[port][CNT_TX_DRAINED] += line.spoiled;
      expected_counts[port][CNT_TX_NO_TRAILER] += line.no_trailer;
      expected_counts[port][CNT_TX_EDIT_REFUSED] += line.refused;
    end else begin
      expected_counts[port][CNT_RX_EDIT_REFUSED] += line.refused;
    end
    requests_dropped += line.dropped_requests;
    frames_edited += line.edited;
    frames_checked += requests[tx][port].size();
  endfunction

  // frames that leave damaged on purpose are listed for the capture check
  function automatic void mark_captures();
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (env.mac_rx_mon[p].frames[i]) mark_if_damaged(env.mac_rx_mon[p].frames[i]);
      foreach (env.pcs_tx_mon[p].frames[i]) mark_if_damaged(env.pcs_tx_mon[p].frames[i]);
    end
  endfunction

  function automatic void mark_if_damaged(fz_xgmii_frame seen);
    if (seen.error_char || !seen.terminated) return;
    if (seen.data.size() < 64) env.mark_bad_xgmii(seen.tag, "runt sent on purpose");
    else if (!fcs_ok(seen.data)) env.mark_bad_xgmii(seen.tag, "fcs spoiled in a drain window or on a refusal");
  endfunction

  task automatic send_phase();
    int first = int'(env.edge_count);
    for (int p = 0; p < NUM_PORTS; p++) begin
      make_phase(p, 0);
      env.rx_gen[p].raw = stream;
      make_phase(p, 1);
      env.tx_gen[p].raw = stream;
    end
    run_until_idle(200_000);
    run_edges(LATENCY + 40);
    collect_requests(first);
  endtask

  task automatic run_test();
    fz_config_writer writer;
    int first;
    harness_setup("tb_runts");
    env.checks.print_limit = 400;
    watchdog_edges = RESET_DRAIN_CYCLES + 200_000;
    env.trace_words = 1;
    setup_config();
    writer = new(env.host);
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(20_000);
    run_edges(20);

    // inside the post-reset drain window every event message towards the PCS is spoiled; the short
    // window of the shared build ends before the configuration does, so there both phases run after it
    send_phase();
    if (RESET_DRAIN_CYCLES == DEFAULT_RESET_DRAIN) begin
      env.checks.check(env.cycle_of(env.edge_count) + DRAIN_MARGIN < RESET_DRAIN_CYCLES,
                       "first phase ends inside the post-reset drain window");
      run_edges(RESET_DRAIN_CYCLES + DRAIN_MARGIN - env.cycle_of(env.edge_count));
    end

    // after it, one-step and transparent edits
    send_phase();

    for (int p = 0; p < NUM_PORTS; p++) begin
      check_port(p, 0);
      check_port(p, 1);
    end

    // counters over the register interface
    first = env.host.done.size();
    for (int p = 0; p < NUM_PORTS; p++)
    for (int k = 0; k < COUNTERS; k++) env.host.read(port_counter(p, k), 1000 + 100 * p + k);
    for (int k = 0; k < GLOBAL_COUNTERS; k++) env.host.read(global_counter(k), 2000 + k);
    for (int p = 0; p < NUM_PORTS; p++) env.host.read(store_occupancy(p), 3000 + p);
    run_until_idle(50_000);
    for (int i = first; i < env.host.done.size(); i++) begin
      fz_axil_done_t done = env.host.done[i];
      int tag = done.op.tag;
      if (tag >= 1000 && tag < 2000) begin
        int p = (tag - 1000) / 100;
        int k = (tag - 1000) % 100;
        env.checks.check(done.resp == 2'b00 && done.rdata == expected_counts[p][k], $sformatf(
                         "port %0d counter %0d reads %0d (response %0d), model %0d",
                         p,
                         k,
                         done.rdata,
                         done.resp,
                         expected_counts[p][k]
                         ));
      end else if (tag >= 2000 && tag < 3000) begin
        env.checks.check(done.resp == 2'b00 && done.rdata == 0, $sformatf(
                         "global counter %0d reads %0d, model 0", tag - 2000, done.rdata));
      end else if (tag >= 3000) begin
        env.checks.check(done.resp == 2'b00 && done.rdata == 0, $sformatf(
                         "STORE_OCCUPANCY of port %0d reads %0d, model 0", tag - 3000, done.rdata));
      end
    end
    env.checks.check(env.cpu_out.frames.size() == 0, "no generated frames");

    // the stimulus reached the cases it is for
    begin
      int refused = 0;
      int spoiled = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        refused += expected_counts[p][CNT_RX_EDIT_REFUSED] + expected_counts[p][CNT_TX_EDIT_REFUSED];
        spoiled += expected_counts[p][CNT_TX_DRAINED];
      end
      // refusals follow drain spoils only, which the short window of the shared build leaves out
      env.checks.check((RESET_DRAIN_CYCLES != DEFAULT_RESET_DRAIN || (refused > 0 && spoiled > 0))
                       && frames_edited > 0, $sformatf(
                       "model: %0d refusals, %0d drain spoils, %0d frames with a request set edited, %0d requests after the next start",
                       refused,
                       spoiled,
                       frames_edited,
                       requests_dropped
                       ));
      env.checks.note($sformatf("%0d runts on receive and %0d on transmit, %0d frames with requests", runts_sent[0],
                                runts_sent[1], frames_checked));
    end
    // +show0=CYCLE to +show3=CYCLE print the frame whose start left at that cycle, on every port both ways
    for (int n = 0; n < 4; n++) begin
      int show;
      if ($value$plusargs($sformatf("show%0d=%%d", n), show)) begin
        int word = show + int'(env.first_release()) - LATENCY - 1;
        for (int p = 0; p < NUM_PORTS; p++)
        for (int tx = 0; tx < 2; tx++) begin
          string text = lines[tx][p].describe(word);
          env.checks.note($sformatf("%s[%0d] at %0d: %s", tx ? "pcs_tx" : "mac_rx", p, show, text));
          begin
            fz_line_frame frames[$];
            if (tx) parser_frames(env.tx_in_words[p], word - 60, frames);
            else parser_frames(env.rx_in_words[p], word - 60, frames);
            foreach (frames[i])
            if (frames[i].start <= word + 5)
              env.checks.note($sformatf("  parsed frame at %0d: %0d bytes, error %0d, requests %0d", frames[i].start,
                                        frames[i].data.size(), frames[i].error_char,
                                        requests[tx][p].exists(frames[i].start)));
          end
          if (text == "no frame") continue;
          for (int w = word; w < word + 30; w++)
          env.checks.note($sformatf("  %0d in %09h out %09h", w, tx ? env.tx_in_words[p][w] : env.rx_in_words[p][w],
                                    tx ? env.tx_out_words[p][w+LATENCY+1] : env.rx_out_words[p][w+LATENCY+1]));
        end
      end
    end
    mark_captures();
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
