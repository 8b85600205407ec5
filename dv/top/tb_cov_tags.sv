module tb_cov_tags;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int LATENCY = SHIM_LATENCY;
  localparam logic [7:0] DOMAIN = 8'd7;
  localparam logic [7:0] DOMAIN_UNMAPPED = 8'd99;
  localparam logic [3:0] EVENT_TYPES[4] = '{4'h0, 4'h1, 4'h2, 4'h3};

  // malformed kinds, each sent in every encapsulation that can carry it
  typedef enum int {
    BAD_XGMII,
    BAD_FCS,
    BAD_VERSION,
    BAD_LEN_FRAME,
    BAD_LEN_TYPE,
    BAD_DOMAIN,
    BAD_IPV4_OPT,
    BAD_IPV4_FRAG,
    BAD_UDP_LEN,
    BAD_IPV6_EXT,
    BAD_COUNT
  } bad_e;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  int sequence_next;

  function automatic fz_frame event_frame(int port, fz_enc_e enc, int vlans, logic [3:0] msg_type);
    fz_frame frame = new();
    frame.enc = enc;
    frame.vlans = vlans;
    frame.tci[0] = 16'($urandom);
    frame.tci[1] = 16'($urandom);
    frame.src_mac = {16'h0200, 16'(port), 16'($urandom)};
    frame.udp_csum_zero = enc == ENC_IPV4 && $urandom_range(1);
    frame.ipv6_trailer = enc == ENC_IPV6;
    frame.ptp = new(msg_type);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = 64'h0011_22FF_FE33_4400 | port;
    frame.ptp.port_num = 16'd3;
    frame.ptp.sequence_id = 16'(sequence_next++);
    frame.ptp.correction = {$urandom, $urandom};
    return frame;
  endfunction

  function automatic bit bad_allowed(bad_e kind, fz_enc_e enc);
    case (kind)
      BAD_IPV4_OPT, BAD_IPV4_FRAG: return enc == ENC_IPV4;
      BAD_UDP_LEN: return enc != ENC_L2;
      BAD_IPV6_EXT: return enc == ENC_IPV6;
      default: return 1;
    endcase
  endfunction

  function automatic fz_xgmii_frame bad_frame(int port, bad_e kind, fz_enc_e enc);
    fz_xgmii_frame word_frame = new();
    fz_frame frame = event_frame(port, enc, $urandom_range(2), EVENT_TYPES[$urandom_range(3)]);
    fz_bytes_t data;
    case (kind)
      BAD_VERSION: frame.ptp.version = 4'd1;
      BAD_LEN_FRAME: frame.ptp.length_override = 16'(frame.ptp.natural_len() + 20);
      BAD_LEN_TYPE: frame.ptp.length_override = 16'd34;
      BAD_DOMAIN: frame.ptp.domain = DOMAIN_UNMAPPED;
      BAD_IPV4_OPT: frame.ipv4_options = 1;
      BAD_IPV4_FRAG: frame.ip_frag = 16'h2000;
      BAD_UDP_LEN: begin
        frame.ipv6_trailer = 0;
        frame.udp_len_adjust = -2;
      end
      BAD_IPV6_EXT: frame.ipv6_ext_headers = 1;
      default: ;
    endcase
    data = frame.build_with_fcs();
    if (kind == BAD_FCS) data[data.size()-1] ^= 8'h10;
    if (kind == BAD_XGMII) word_frame.end_with_error = 1;
    word_frame.data = data;
    return word_frame;
  endfunction

  task automatic run_test();
    fz_config_writer writer;
    fz_enc_e encaps[$];
    int expected_counts[NUM_PORTS][NUM_DROP];
    int combinations = 0;
    int compared = 0;
    int matched = 0;
    int first_read;
    logic [31:0] drain_status;
    harness_setup("tb_cov_tags");
    env.trace_words = 1;
    rx_model = new();
    tx_model = new();
    writer = new(env.host);
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.tb[0].map_valid = 1;
    cfg.tb[0].domain = DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].enable = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(20_000);
    run_edges(20);

    // every tag depth, encapsulation and event message through both shims of a port in turn
    encaps = '{ENC_L2, ENC_IPV4};
    if (USE_IPV6) encaps.push_back(ENC_IPV6);
    for (int vlans = 0; vlans < 3; vlans++)
    foreach (encaps[e])
    foreach (EVENT_TYPES[m]) begin
      int port = combinations % NUM_PORTS;
      fz_xgmii_frame rx_frame = new();
      fz_xgmii_frame tx_frame = new();
      rx_frame.data = event_frame(port, encaps[e], vlans, EVENT_TYPES[m]).build_with_fcs();
      tx_frame.data = event_frame(port, encaps[e], vlans, EVENT_TYPES[m]).build_with_fcs();
      env.rx_gen[port].push(rx_frame);
      env.tx_gen[port].push(tx_frame);
      combinations++;
    end

    // every drop reason in every encapsulation that can carry it
    for (int k = 0; k < BAD_COUNT; k++)
    foreach (encaps[e]) begin
      int port = $urandom_range(NUM_PORTS - 1);
      if (bad_allowed(bad_e'(k), encaps[e])) env.rx_gen[port].push(bad_frame(port, bad_e'(k), encaps[e]));
    end
    run_until_idle(100_000);
    run_edges(LATENCY + 40);

    // no edit is asked for, so the receive side is a pure delay line
    for (int p = 0; p < NUM_PORTS; p++) begin
      int mismatches = 0;
      for (longint edge_number = env.first_release() + LATENCY; edge_number < env.rx_out_words[p].size(); edge_number++)
      if (env.rx_out_words[p][edge_number] !== env.rx_in_words[p][edge_number-LATENCY-1]) mismatches++;
      env.checks.check(mismatches == 0, $sformatf(
                       "mac_rx[%0d] equals pcs_rx 12 cycles earlier (%0d words differ)", p, mismatches));
      env.checks.check(env.mac_rx_mon[p].frames.size() == env.rx_in_mon[p].frames.size(), $sformatf(
                       "mac_rx[%0d] carries every frame", p));
    end

    // the time-base windows that the configuration opened still run, so every event message of the
    // mapped domain leaves spoiled, and with the block's own post-reset window so does the whole run
    first_read = env.host.done.size();
    env.host.read(REG_DRAIN_STATUS);
    run_until_idle(1_000);
    drain_status = env.host.done[first_read].rdata;
    env.checks.check(drain_status[7:4] === 4'hF, $sformatf("time-base drain windows still open (%08h)", drain_status));
    env.checks.check(drain_status[0] === (env.cycle_of(env.host.done[first_read].cycle) < RESET_DRAIN_CYCLES),
                     $sformatf("post-reset drain window %s (%08h)", drain_status[0] ? "open" : "closed", drain_status));
    for (int p = 0; p < NUM_PORTS; p++) begin
      int inputs[longint unsigned];
      foreach (env.tx_in_mon[p].frames[i]) inputs[env.tx_in_mon[p].frames[i].start_cycle] = i;
      foreach (env.pcs_tx_mon[p].frames[i]) begin
        fz_xgmii_frame seen = env.pcs_tx_mon[p].frames[i];
        fz_xgmii_frame sent;
        fz_tx_result tx;
        fz_drain_t drain = '{all: 1'b0, tb: '1};
        if (!inputs.exists(seen.start_cycle - LATENCY)) continue;
        sent = env.tx_in_mon[p].frames[inputs[seen.start_cycle-LATENCY]];
        drain.all = reset_drain_for(sent.start_cycle, tx_model.parser.parse(sent.data, sent.error_char, cfg).ptp_off);
        tx = tx_model.predict(p, sent.data, sent.error_char, cfg, seen.capture, drain);
        compared++;
        if (seen.data == tx.out) matched++;
        else env.checks.check(0, $sformatf("pcs_tx[%0d] frame at cycle %0d differs from the transmit model", p,
                                           env.cycle_of(seen.start_cycle)));
      end
    end
    env.checks.check(compared == combinations && matched == compared, $sformatf(
                     "%0d of %0d transmit frames seen and %0d equal the model", compared, combinations, matched));

    // each port's receive counters against the parser
    for (int p = 0; p < NUM_PORTS; p++)
    foreach (env.rx_in_mon[p].frames[i]) begin
      fz_xgmii_frame sent = env.rx_in_mon[p].frames[i];
      fz_bytes_t data = sent.data;
      fz_rx_result result;
      if (sent.error_index >= 0) while (data.size() > sent.error_index) void'(data.pop_back());
      result = rx_model.parse(data, sent.error_char, cfg);
      if (result.is_ptp) expected_counts[p][result.drop]++;
      if (result.is_ptp && result.drop != DROP_NONE && i < env.mac_rx_mon[p].frames.size())
        env.mark_bad_xgmii(env.mac_rx_mon[p].frames[i].tag, $sformatf("made faulty on purpose, drop reason %0d",
                                                                        result.drop));
    end
    first_read = env.host.done.size();
    for (int p = 0; p < NUM_PORTS; p++) for (int k = 0; k < NUM_DROP; k++) env.host.read(port_counter(p, k));
    run_until_idle(20_000);
    for (int p = 0; p < NUM_PORTS; p++)
    for (int k = 0; k < NUM_DROP; k++) begin
      fz_axil_done_t done = env.host.done[first_read+NUM_DROP*p+k];
      env.checks.check(done.resp === 2'b00 && done.rdata === 32'(expected_counts[p][k]), $sformatf(
                       "port %0d counter %0d reads %0d, model %0d", p, k, done.rdata, expected_counts[p][k]));
    end

    // frames spoiled on purpose by the drain window
    for (int p = 0; p < NUM_PORTS; p++)
    foreach (env.pcs_tx_mon[p].frames[i])
    if (!fcs_ok(env.pcs_tx_mon[p].frames[i].data))
      env.mark_bad_xgmii(env.pcs_tx_mon[p].frames[i].tag, "FCS spoiled in a drain window");
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
