module tb_drops;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  `include "fz_tb_state.svh"

  localparam int LATENCY = SHIM_LATENCY;
  localparam int FRAMES_PER_PORT = 80;
  localparam logic [7:0] DOMAIN_SLAVE = 8'd0;
  localparam logic [7:0] DOMAIN_MASTER = 8'd5;
  localparam logic [7:0] DOMAIN_OTHER = 8'd44;
  localparam logic [7:0] DOMAIN_UNMAPPED = 8'd99;

  typedef enum int {
    KIND_GOOD,
    KIND_GENERAL,
    KIND_NON_PTP,
    KIND_XGMII_MID,
    KIND_XGMII_END,
    KIND_FCS,
    KIND_BIT_ERROR,
    KIND_VERSION,
    KIND_SHORT,
    KIND_LEN_TYPE,
    KIND_LEN_LONG,
    KIND_DOMAIN,
    KIND_IPV4_OPT,
    KIND_IPV4_FRAG,
    KIND_UDP_LEN,
    KIND_IP_PAST_END,
    KIND_IPV6_EXT,
    KIND_COUNT
  } kind_e;

  fz_cfg_t cfg;
  fz_rx_model model;
  fz_rx_model capture_view;
  fz_link link;
  int expected_counts[NUM_PORTS][PORT_COUNTERS];
  int kinds_sent[KIND_COUNT];
  int sequence_next[NUM_PORTS];

  int twin_sequence;
  logic [3:0] twin_type;
  bit twin_wanted;

  function automatic fz_frame base_frame(int port, bit event_msg);
    fz_frame frame = new();
    int pick = $urandom_range(2);
    // a build without IPv6 takes no UDP/IPv6 frame as PTP, so Ethernet stands in for it
    frame.enc = (!USE_IPV6 && fz_enc_e'(pick) == ENC_IPV6) ? ENC_L2 : fz_enc_e'(pick);
    frame.vlans = $urandom_range(2);
    frame.tci[0] = 16'($urandom);
    frame.tci[1] = 16'($urandom);
    frame.src_mac = {16'h0200, 16'(port), 16'($urandom)};
    frame.udp_csum_zero = frame.enc == ENC_IPV4 && $urandom_range(1);
    frame.ipv6_trailer = frame.enc == ENC_IPV6 && event_msg;
    frame.ptp = new(event_msg ? ($urandom_range(1) ? 4'h0 : 4'h1) : 4'h8);
    frame.ptp.domain = frame.ptp.msg_type == 4'h1 ? DOMAIN_MASTER : DOMAIN_SLAVE;
    frame.ptp.clock_id = 64'h0011_22FF_FE33_4400 | port;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(sequence_next[port]++);
    frame.ptp.correction = {$urandom, $urandom};
    frame.udp_dst = event_msg ? 16'd319 : 16'd320;
    frame.udp_src = frame.udp_dst;
    return frame;
  endfunction

  // one stimulus frame of a kind, with the fcs, and where an error character goes
  function automatic fz_xgmii_frame make_frame(int port, kind_e kind);
    fz_xgmii_frame word_frame = new();
    fz_frame frame = base_frame(port, 1);
    fz_bytes_t data;
    case (kind)
      KIND_GENERAL: begin
        frame = base_frame(port, 0);
        if ($urandom_range(1)) begin
          frame.ptp = new(4'hB);
          frame.ptp.domain = DOMAIN_OTHER;
        end
      end
      KIND_NON_PTP: begin
        frame.enc = ENC_IPV4;
        frame.udp_dst = 16'd5000;
      end
      KIND_VERSION: frame.ptp.version = $urandom_range(1) ? 4'd1 : 4'd3;
      KIND_SHORT: begin
        frame.ptp = null;
        frame.no_pad = frame.enc == ENC_L2;
        frame.enc = frame.enc == ENC_L2 ? ENC_L2 : ENC_IPV4;
        repeat (30) frame.payload.push_back(8'($urandom));
        frame.payload[0] = 8'h00;
        frame.payload[1] = 8'h02;
        frame.ethertype  = 16'h88F7;
      end
      KIND_LEN_TYPE: frame.ptp.length_override = 16'($urandom_range(34, 43));
      KIND_LEN_LONG: frame.ptp.length_override = 16'(frame.ptp.natural_len() + $urandom_range(12, 40));
      KIND_DOMAIN: frame.ptp.domain = DOMAIN_UNMAPPED;
      KIND_IPV4_OPT: begin
        frame.enc = ENC_IPV4;
        frame.ipv4_options = $urandom_range(1, 3);
      end
      KIND_IPV4_FRAG: begin
        frame.enc = ENC_IPV4;
        frame.ip_frag = 16'h2000;
      end
      KIND_UDP_LEN: begin
        frame.enc = ($urandom_range(1) || !USE_IPV6) ? ENC_IPV4 : ENC_IPV6;
        frame.ipv6_trailer = 0;
        frame.udp_len_adjust = $urandom_range(1) ? 2 : -2;
      end
      KIND_IP_PAST_END: begin
        frame.enc = ($urandom_range(1) || !USE_IPV6) ? ENC_IPV4 : ENC_IPV6;
        frame.ipv6_trailer = 0;
        frame.ip_len_adjust = 40;
        frame.udp_len_adjust = 40;
      end
      KIND_IPV6_EXT: begin
        frame.enc = ENC_IPV6;
        frame.ipv6_ext_headers = $urandom_range(1, 2);
      end
      default: ;
    endcase
    twin_wanted = !(kind inside {KIND_GOOD, KIND_GENERAL, KIND_NON_PTP}) && frame.ptp != null &&
        frame.ptp.domain != DOMAIN_UNMAPPED && $urandom_range(1);
    if (frame.ptp != null) begin
      twin_sequence = frame.ptp.sequence_id;
      twin_type = frame.ptp.msg_type;
    end
    data = frame.build_with_fcs();
    case (kind)
      KIND_FCS: data[data.size()-1-$urandom_range(3)] ^= 8'(1 << $urandom_range(7));
      KIND_BIT_ERROR: begin
        link.bit_error_prob = 1.0;
        void'(link.corrupt(data));
      end
      KIND_XGMII_MID: word_frame.error_after = $urandom_range(62, data.size() - 1);
      KIND_XGMII_END: word_frame.end_with_error = 1;
      default: ;
    endcase
    word_frame.data = data;
    word_frame.gap_request = $urandom_range(3) == 0 ? $urandom_range(3, 20) : 0;
    return word_frame;
  endfunction

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[0].map_valid = 1;
    cfg.tb[0].domain = DOMAIN_SLAVE;
    cfg.tb[1].map_valid = 1;
    cfg.tb[1].domain = DOMAIN_MASTER;
    cfg.tb[2].map_valid = 1;
    cfg.tb[2].domain = DOMAIN_OTHER;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(0, 1 << 20));
      // contexts never launch during the test, so no frame is generated
      cfg.ctx[p][0].role = ROLE_SLAVE;
      cfg.ctx[p][1].role = ROLE_MASTER;
      cfg.ctx[p][0].sync_phase = 32'h7FFF_FFFF;
      cfg.ctx[p][1].sync_phase = 32'h7FFF_FFFF;
    end
  endfunction

  task automatic run_test();
    fz_config_writer writer;
    int mismatches = 0;
    harness_setup("tb_drops");
    env.trace_words = 1;
    model = new();
    capture_view = new();
    capture_view.use_ipv6 = 1;
    link = new();
    setup_config();
    writer = new(env.host);
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(20_000);
    run_edges(20);

    // every kind on every port, in random order, and a good twin after each bad event frame
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < FRAMES_PER_PORT; i++) begin
        kind_e kind = kind_e'(i < KIND_COUNT ? i : $urandom_range(KIND_COUNT - 1));
        fz_xgmii_frame frame = make_frame(p, kind);
        kinds_sent[kind]++;
        env.rx_gen[p].push(frame);

        // a good frame with the same store key finds no entry left by the bad one
        if (twin_wanted) begin
          fz_frame twin = base_frame(p, 1);
          fz_xgmii_frame twin_frame = new();
          twin.ptp = new(twin_type);
          twin.ptp.domain = twin_type == 4'h1 ? DOMAIN_MASTER : DOMAIN_SLAVE;
          twin.ptp.clock_id = 64'h0011_22FF_FE33_4400 | p;
          twin.ptp.port_num = 16'd1;
          twin.ptp.sequence_id = 16'(twin_sequence);
          twin_frame.data = twin.build_with_fcs();
          env.rx_gen[p].push(twin_frame);
          kinds_sent[KIND_GOOD]++;
        end
      end
    end
    run_until_idle(200_000);
    run_edges(LATENCY + 20);

    // model of every frame as it entered
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (env.rx_in_mon[p].frames[i]) begin
        fz_xgmii_frame sent = env.rx_in_mon[p].frames[i];
        fz_bytes_t data = sent.data;
        fz_rx_result result;
        fz_rx_result on_wire;
        if (sent.error_index >= 0) begin
          while (data.size() > sent.error_index) void'(data.pop_back());
        end
        result = model.parse(data, sent.error_char, cfg);
        if (result.is_ptp) expected_counts[p][result.drop]++;
        // the capture decoder sees a UDP/IPv6 frame as PTP whatever the build
        on_wire = capture_view.parse(data, sent.error_char, cfg);
        if (i < env.mac_rx_mon[p].frames.size() && !env.mac_rx_mon[p].frames[i].error_char) begin
          fz_bytes_t seen = env.mac_rx_mon[p].frames[i].data;
          if (!fcs_ok(seen) || (on_wire.is_ptp && !(on_wire.drop inside {DROP_NONE, DROP_DOMAIN})))
            env.mark_bad_xgmii(env.mac_rx_mon[p].frames[i].tag, $sformatf(
                               "made faulty on purpose, drop reason %0d", on_wire.drop));
        end
      end
    end

    begin
      string totals = "";
      for (int k = 0; k < NUM_DROP; k++) begin
        int total = 0;
        for (int p = 0; p < NUM_PORTS; p++) total += expected_counts[p][k];
        totals = {totals, $sformatf(" %0d", total)};
      end
      env.checks.note({"model drop counts by reason:", totals});
    end

    // the shim passes every frame unchanged, so the output is the input 12 cycles later
    for (int p = 0; p < NUM_PORTS; p++) begin
      int port_mismatches = 0;
      for (longint edge_number = env.first_release() + LATENCY; edge_number < env.rx_out_words[p].size(); edge_number++)
      if (env.rx_out_words[p][edge_number] !== env.rx_in_words[p][edge_number-LATENCY-1]) port_mismatches++;
      env.checks.check(port_mismatches == 0, $sformatf(
                       "mac_rx[%0d] equals pcs_rx 12 cycles earlier (%0d words differ)", p, port_mismatches));
      env.checks.check(env.mac_rx_mon[p].frames.size() == env.rx_in_mon[p].frames.size(), $sformatf(
                       "mac_rx[%0d] frame count", p));
    end

    // counters over the register interface
    writer.read_counters(NUM_PORTS);
    run_until_idle(50_000);
    foreach (env.host.done[i]) begin
      fz_axil_done_t done = env.host.done[i];
      int tag = done.op.tag;
      if (tag >= 1000 && tag < 2000) begin
        int p = (tag - 1000) / 100;
        int k = (tag - 1000) % 100;
        int expected = (k < NUM_DROP) ? expected_counts[p][k] : 0;
        env.checks.check(done.resp == 2'b00, $sformatf("port %0d counter %0d read OKAY", p, k));
        env.checks.check(done.rdata == expected, $sformatf(
                         "port %0d counter %0d is %0d, model %0d", p, k, done.rdata, expected));
      end else if (tag >= 2000) begin
        env.checks.check(done.rdata == 0, $sformatf("global counter %0d is %0d, model 0", tag - 2000, done.rdata));
      end else begin
        env.checks.check(done.resp == 2'b00, $sformatf("configuration write at %04h OKAY", done.op.addr));
      end
    end
    env.checks.check(env.cpu_out.frames.size() == 0, "no generated frames");
    foreach (kinds_sent[k]) env.checks.note($sformatf("kind %0d: %0d frames", k, kinds_sent[k]));

    // each malformed kind once more, alone on a random port, against every register
    for (int k = KIND_XGMII_MID; k < KIND_COUNT; k++) begin
      int port = $urandom_range(NUM_PORTS - 1);
      fz_xgmii_frame frame;
      if (k == KIND_BIT_ERROR || (k == KIND_IPV6_EXT && !USE_IPV6)) continue;
      frame = make_frame(port, kind_e'(k));
      frame.gap_request = 0;
      check_malformed(port, frame);
    end
    env.checks.check(malformed_checked > 0, $sformatf("%0d malformed frames sent alone", malformed_checked));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
