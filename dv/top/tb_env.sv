module tb_env;

  import fz_pkg::*;
  import fz_frame_pkg::*;
  import fz_env_pkg::*;
  import fz_tb_util_pkg::*;
  import fz_model_pkg::*;

  localparam int NUM_FRAMES = 400;
  localparam int LATENCY = SHIM_LATENCY;

  logic clk = 1'b0;
  always #1.6 clk = ~clk;

  fz_checker checks;
  string outdir;

  fz_frame built[$];

  // frame builder against parser

  function automatic fz_frame random_frame(int index);
    fz_frame frame = new();
    int kinds[10] = '{0, 1, 2, 3, 8, 9, 10, 11, 12, 13};
    frame.enc = fz_enc_e'($urandom_range(2));
    frame.vlans = $urandom_range(2);
    frame.tci[0] = 16'($urandom);
    frame.tci[1] = 16'($urandom);
    frame.src_mac = {16'h0200, 32'($urandom)};
    frame.dscp = 6'($urandom);
    frame.ttl = 8'($urandom_range(1, 255));
    frame.udp_csum_zero = (frame.enc == ENC_IPV4) && $urandom_range(1);
    frame.ipv6_trailer = (frame.enc == ENC_IPV6) && $urandom_range(1);
    frame.ptp = new(4'(kinds[$urandom_range(9)]));
    frame.udp_dst = fz_is_event(frame.ptp.msg_type) ? 16'd319 : 16'd320;
    frame.udp_src = frame.udp_dst;
    frame.ptp.domain = 8'($urandom_range(3));
    frame.ptp.set_two_step($urandom_range(1));
    frame.ptp.correction = {$urandom, $urandom};
    frame.ptp.clock_id = {$urandom, $urandom};
    frame.ptp.port_num = 16'($urandom);
    frame.ptp.sequence_id = 16'(index * 7919);
    frame.ptp.ts_sec = {16'($urandom), $urandom};
    frame.ptp.ts_ns = $urandom_range(999_999_999);
    frame.ptp.req_clock_id = {$urandom, $urandom};
    frame.ptp.req_port_num = 16'($urandom);
    frame.ptp.log_interval = 8'($urandom);
    if (frame.ptp.msg_type == 4'hD) frame.ptp.add_null_management_tlv();
    else if ($urandom_range(9) == 0) frame.ptp.add_org_tlv(2 * $urandom_range(0, 20));
    return frame;
  endfunction

  function automatic void check_round_trip(fz_frame frame, fz_bytes_t data);
    fz_parsed parsed = parse_frame(data);
    checks.check(parsed.ok && parsed.is_ptp, $sformatf("parsed as ptp: %s", parsed.describe()));
    if (!parsed.is_ptp) return;
    checks.check(parsed.enc == frame.enc, "encapsulation");
    checks.check(parsed.vlans == frame.vlans, "tag count");
    for (int i = 0; i < frame.vlans; i++) checks.check(parsed.tci[i] == frame.tci[i], "tci");
    checks.check(parsed.ptp.msg_type == frame.ptp.msg_type, "messageType");
    checks.check(parsed.ptp.sequence_id == frame.ptp.sequence_id, "sequenceId");
    checks.check(parsed.ptp.correction == frame.ptp.correction, "correctionField");
    checks.check(parsed.ptp.flags == frame.ptp.flags, "flags");
    checks.check(parsed.ptp.clock_id == frame.ptp.clock_id, "clockIdentity");
    checks.check(parsed.ptp.length_override == frame.ptp.natural_len(), "messageLength");
    checks.check(parsed.event_port == fz_is_event(frame.ptp.msg_type) || frame.enc == ENC_L2, "udp port class");
    if (fz_ptp_msg::has_timestamp(frame.ptp.msg_type)) begin
      checks.check(parsed.ptp.ts_sec == frame.ptp.ts_sec && parsed.ptp.ts_ns == frame.ptp.ts_ns, "body timestamp");
    end
    if (frame.ptp.msg_type inside {4'h3, 4'h9, 4'hA})
      checks.check(
          parsed.ptp.req_clock_id == frame.ptp.req_clock_id && parsed.ptp.req_port_num == frame.ptp.req_port_num,
          "requestingPortIdentity");
    if (frame.enc == ENC_IPV4) begin
      checks.check(parsed.ipv4_csum_ok, "ipv4 header checksum");
      checks.check(parsed.udp_csum_zero == frame.udp_csum_zero, "udp checksum zero kept");
    end
    if (frame.enc != ENC_L2) checks.check(parsed.udp_csum_ok, "udp checksum");
    checks.check(data.size() >= ETH_MIN_NO_FCS, "padded to minimum");
  endfunction

  // reference model arithmetic against the builder and the parser
  function automatic void check_model();
    fz_rx_model model = new();
    fz_cfg_t cfg = '0;
    fz_time_t when;
    cfg.tb[1].map_valid = 1;
    cfg.tb[1].domain = 8'd24;
    cfg.tb[1].tc_mode = TC_E2E;
    cfg.port[2].enable = 1;
    cfg.port[2].rx_latency = 32'h0012_3456;
    cfg.port[2].asymmetry = -32'sd70000;
    cfg.ctx[2][1].role = ROLE_SLAVE;

    when = time_norm(free_total(9));
    checks.check(when.ns == 16 && when.frac == 0 && when.sec == 0, "free time of cycle 9 is 16 ns");
    when = time_norm(free_total(5));
    checks.check(when.ns == 3 && when.frac == 32'h3333_3333, "free time of cycle 5");
    when = time_norm(free_total(64'd312_500_004));
    checks.check(when.sec == 1 && when.ns == 0 && when.frac == 0, "one second after 312.5 million cycles");

    for (int i = 0; i < 300; i++) begin
      fz_frame frame = new();
      fz_bytes_t data;
      fz_parsed parsed;
      fz_rx_result result;
      fz_time_bus_t capture = '0;
      fz_corr_t expected;
      fz_bytes_t edited;
      frame.enc = fz_enc_e'($urandom_range(2));
      frame.vlans = $urandom_range(2);
      frame.udp_csum_zero = (frame.enc == ENC_IPV4) && ($urandom_range(3) == 0);
      frame.ipv6_trailer = frame.enc == ENC_IPV6;
      frame.ptp = new($urandom_range(1) ? 4'h0 : 4'h1);
      frame.ptp.domain = 8'd24;
      frame.ptp.correction = (i % 7 == 0) ? -64'sd1 : {$urandom, $urandom};
      frame.ptp.sequence_id = 16'(i);
      frame.ptp.clock_id = {$urandom, $urandom};
      capture.count = {16'd0, $urandom, $urandom, $urandom};
      capture.dom[1] = time_norm({$urandom, $urandom, $urandom});
      data = frame.build_with_fcs();
      result = model.predict(2, data, 0, cfg, capture, 0);
      checks.check(result.is_ptp && result.drop == DROP_NONE && result.edited, $sformatf(
                   "model edits a good transparent frame: %s", result.describe()));
      expected = fz_corr_t'(frame.ptp.correction) - count_units(capture.count) + {32'd0, cfg.port[2].rx_latency};
      if (frame.ptp.msg_type == 4'h0) expected += fz_corr_t'(signed'(cfg.port[2].asymmetry));
      edited = result.out;
      parsed = parse_frame(edited);
      checks.check(fcs_ok(edited), "edited frame has a good fcs");
      checks.check(fz_corr_t'(parsed.ptp.correction) == expected, "edited correctionField");
      if (frame.enc != ENC_L2) checks.check(parsed.udp_csum_ok, "edited frame has a good udp checksum");
      if (frame.udp_csum_zero) checks.check(parsed.udp_csum_zero, "zero ipv4 checksum stays zero");
      checks.check(result.insert == (frame.ptp.msg_type == 4'h0), "insert only the slave's sync");
      if (result.insert)
        checks.check(ts_units(result.entry.ts) == time_units(capture.dom[1]) - cfg.port[2].rx_latency || ts_units(
                     result.entry.ts) + s128_t'((u128_t'(1) << 48) * NS_SEC * 65536) == time_units(capture.dom[1]
                     ) - cfg.port[2].rx_latency, "rx timestamp is the capture less the latency");

      // a bad fcs stays bad by the same pattern
      data[data.size()-1] ^= 8'h5A;
      result = model.predict(2, data, 0, cfg, capture, 0);
      edited = result.out;
      checks.check(result.drop == DROP_FCS && result.edited && !fcs_ok(edited) && edited[edited.size()-1] == (crc32(
                   edited, 0, edited.size() - 4) >> 24 ^ 8'h5A), "bad fcs stays bad");
    end
  endfunction

  // transmit model: one-step sync keeps every checksum valid
  function automatic void check_tx_model();
    fz_tx_model model = new();
    fz_cfg_t cfg = '0;
    fz_drain_t drain = '0;
    cfg.global_cfg.clock_id = 64'h0102_03FF_FE04_0506;
    cfg.tb[2].map_valid = 1;
    cfg.tb[2].domain = 8'd7;
    cfg.port[5].enable = 1;
    cfg.port[5].tx_latency = 32'h0003_8000;
    cfg.ctx[5][2].role = ROLE_MASTER;
    for (int i = 0; i < 200; i++) begin
      fz_frame frame = new();
      fz_bytes_t data;
      fz_bytes_t out;
      fz_parsed parsed;
      fz_tx_result result;
      fz_time_bus_t capture = '0;
      frame.enc = fz_enc_e'($urandom_range(2));
      frame.vlans = $urandom_range(2);
      frame.ipv6_trailer = 1;
      frame.ptp = new(4'h0);
      frame.ptp.domain = 8'd7;
      frame.ptp.clock_id = cfg.global_cfg.clock_id;
      frame.ptp.port_num = 16'd6;
      frame.ptp.correction = 64'($urandom_range(0, 1000));
      capture.dom[2] = time_norm({$urandom, $urandom, $urandom});
      data = frame.build_with_fcs();
      result = model.predict(5, data, 0, cfg, capture, drain);
      out = result.out;
      parsed = parse_frame(out);
      checks.check(result.own && result.one_step_sync && !result.insert, "own one-step sync");
      checks.check(fcs_ok(out), "one-step sync fcs");
      checks.check(parsed.ptp.ts_sec == result.egress.sec && parsed.ptp.ts_ns == result.egress.ns,
                   "originTimestamp is the egress time");
      checks.check(parsed.ptp.correction == frame.ptp.correction + result.egress.frac,
                   "correctionField gains the fraction");
      if (frame.enc == ENC_IPV4) checks.check(parsed.udp_csum_zero, "ipv4 one-step checksum zero");
      if (frame.enc == ENC_IPV6) checks.check(parsed.udp_csum_ok, "ipv6 one-step trailer keeps the checksum");
      checks.check(ts_units(result.egress) == time_units(capture.dom[2]) + cfg.port[5].tx_latency || ts_units(
                   result.egress) < 64'd1_000_000_000 * 65536 * 2, "egress time is capture plus latency");
    end
  endfunction

  // exchange model on the wrap sequence of the exchange message model's third case
  function automatic void check_slave_model();
    fz_slave_model slave = new();
    fz_ptp_msg msg;
    fz_ts_entry_t rx = '0;
    fz_ts_t stamp = '0;
    int launches = 0;
    slave.parent = {64'h0050_C2FF_FE12_3401, 16'd1};
    slave.own = {64'h00AA_BBFF_FECC_DD00, 16'd1};
    slave.asymmetry = 32'sd0;

    // one Delay_Req exchange half after each step
    for (int step = 0; step < 4; step++) begin
      logic [15:0] seq_number = 16'(65534 + step);
      msg = new(4'h0);
      msg.clock_id = 64'h0050_C2FF_FE12_3401;
      msg.port_num = 16'd1;
      msg.set_two_step(1);
      msg.sequence_id = seq_number;
      rx.ts.ns = 30'(1000 * step + 100);
      slave.on_sync(msg, 1, rx);
      if (step != 0 && step != 3) begin
        msg = new(4'h8);
        msg.clock_id = 64'h0050_C2FF_FE12_3401;
        msg.port_num = 16'd1;
        msg.sequence_id = seq_number;
        msg.ts_ns = 32'(1000 * step);
        slave.on_follow_up(msg);
      end
      if (step == 1) begin
        // the late Follow_Up of 65534 arrives after Sync 65535
        msg = new(4'h8);
        msg.clock_id = 64'h0050_C2FF_FE12_3401;
        msg.port_num = 16'd1;
        msg.sequence_id = 16'd65534;
        msg.ts_ns = 32'd7;
        slave.on_follow_up(msg);
      end
      slave.on_launch(16'(launches));
      stamp.ns = 30'(1000 * step + 300);
      slave.on_t3(16'(launches), 1, stamp, 0);
      msg = new(4'h9);
      msg.clock_id = 64'h0050_C2FF_FE12_3401;
      msg.port_num = 16'd1;
      msg.sequence_id = 16'(launches);
      msg.req_clock_id = 64'h00AA_BBFF_FECC_DD00;
      msg.req_port_num = 16'd1;
      msg.ts_ns = 32'(1000 * step + 400);
      slave.on_delay_resp(msg);
      launches++;
    end
    // 65534 never completes, 65535 and 0 do, 1 waits for a Follow_Up that never comes
    checks.check(slave.measurements.size() == 2, $sformatf(
                 "wrap sequence forms %0d exchanges, expected 2", slave.measurements.size()));
    if (slave.measurements.size() == 2) begin
      checks.check(slave.measurements[0].master_to_slave == 2 * 65536 * 100, "exchange of Sync 65535");
      checks.check(slave.measurements[1].master_to_slave == 2 * 65536 * 100, "exchange of Sync 0");
    end
    checks.check(slave.identity_discards == 0, "late Follow_Up is no identity discard");
  endfunction

  // xgmii and stream loops through a 12-word delay line

  fz_xgmii_gen gen;
  fz_xgmii_mon mon;
  fz_pcs delay_line;
  fz_stream_src stream_src;
  fz_stream_sink stream_sink;
  fz_pcap pcap_good;
  fz_pcap pcap_cpu;
  fz_pcap pcap_bad;

  longint unsigned cycle = 0;
  bit running = 1'b0;
  fz_beat_t beat_r;
  bit ready_r;

  always @(posedge clk) begin
    if (running) begin
      fz_xgmii_t word_in;
      fz_xgmii_t word_out;
      fz_beat_t beat;
      bit ready;
      word_in  = gen.next(cycle);
      word_out = delay_line.shift(word_in);
      mon.sample(word_out, cycle);
      stream_sink.sample(beat_r, ready_r, cycle);
      beat  = stream_src.next(ready_r, cycle);
      ready = stream_sink.ready();
      beat_r  <= beat;
      ready_r <= ready;
      cycle++;
    end
  end

  task automatic run_test();
    int seed = 1;
    fz_bytes_t data;
    fz_bytes_t probe;
    string simulator = "sim";
`ifdef VERILATOR
    simulator = "verilator";
`endif
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("outdir=%s", outdir)) outdir = $sformatf("build/top/%s/tb_env.seed%0d", simulator, seed);
    void'($system({"mkdir -p ", outdir}));
    void'($urandom(seed));
    checks = new("tb_env");

    // crc of the standard check string
    for (int i = 0; i < 9; i++) probe.push_back(8'h31 + 8'(i));
    checks.check(crc32(probe) == 32'hCBF4_3926, "crc32 check value");

    check_model();
    check_tx_model();
    check_slave_model();

    pcap_good = new({outdir, "/tb_env_xgmii.pcap"});
    pcap_cpu  = new({outdir, "/tb_env_cpu.pcap"});
    pcap_bad  = new({outdir, "/tb_env_negative.pcap"});

    for (int i = 0; i < NUM_FRAMES; i++) begin
      fz_frame frame = random_frame(i);
      built.push_back(frame);
      data = frame.build();
      check_round_trip(frame, data);
    end

    // one frame with a bad fcs and one with a bad udp checksum for the negative pcap check
    begin
      fz_frame   frame = new();
      fz_bytes_t broken;
      frame.enc = ENC_IPV6;
      frame.ipv6_trailer = 1;
      frame.ptp = new(4'h0);
      frame.ptp.sequence_id = 16'd77;
      broken = frame.build_with_fcs();
      broken[20] ^= 8'h01;
      pcap_bad.write(broken, 0);
      broken = frame.build();
      broken[broken.size()-20] ^= 8'h10;
      append_fcs(broken);
      pcap_bad.write(broken, 100);
      pcap_bad.close();
    end

    gen = new();
    mon = new("loop");
    delay_line = new(LATENCY);
    stream_src = new();
    stream_sink = new("stream");
    stream_sink.ready_percent = 70;
    stream_src.valid_percent = 80;
    foreach (built[i]) begin
      fz_xgmii_frame  word_frame = new();
      fz_stream_frame stream_frame = new();
      word_frame.data = built[i].build_with_fcs();
      word_frame.gap_request = $urandom_range(4) == 0 ? $urandom_range(2, 20) : 0;
      word_frame.tag = i;
      gen.push(word_frame);
      stream_frame.data = built[i].build();
      stream_frame.port = i % 8;
      stream_src.push(stream_frame);
    end
    cycle   = 0;
    running = 1;
    while (gen.busy() || stream_src.busy() || mon.frames.size() < built.size()) begin
      @(posedge clk);
      if (cycle > 200_000)
        $fatal(
            1,
            "tb_env: watchdog at cycle %0d (gen busy %0d, stream busy %0d, frames %0d sent %0d, stream frames %0d)",
            cycle,
            gen.busy(),
            stream_src.busy(),
            mon.frames.size(),
            gen.sent.size(),
            stream_sink.frames.size()
        );
    end
    repeat (LATENCY + 4) @(posedge clk);
    running = 0;

    checks.check(mon.frames.size() == built.size(), $sformatf(
                 "frames through the line %0d of %0d", mon.frames.size(), built.size()));
    foreach (mon.frames[i]) begin
      fz_xgmii_frame seen = mon.frames[i];
      fz_xgmii_frame sent = gen.sent[i];
      checks.check(seen.data == sent.data, $sformatf("xgmii frame %0d bytes", i));
      checks.check(seen.preamble_ok && seen.terminated && !seen.error_char, $sformatf("xgmii frame %0d framing", i));
      checks.check(seen.start_cycle - sent.start_cycle == LATENCY, $sformatf(
                   "xgmii frame %0d latency %0d", i, seen.start_cycle - sent.start_cycle));
      if (i > 0)
        checks.check(seen.gap_words == gen.sent[i-1].gap_words, $sformatf(
                     "xgmii frame %0d gap %0d sent %0d", i, seen.gap_words, gen.sent[i-1].gap_words));
      pcap_good.write(seen.data, cycle_ns(seen.start_cycle));
    end
    checks.check(mon.errors == 0, "xgmii monitor errors");

    checks.check(stream_sink.frames.size() == built.size(), "stream frames");
    foreach (stream_sink.frames[i]) begin
      checks.check(stream_sink.frames[i].data == stream_src.sent[i].data, $sformatf("stream frame %0d bytes", i));
      checks.check(stream_sink.frames[i].port == stream_src.sent[i].port, $sformatf("stream frame %0d port", i));
      pcap_cpu.write(stream_sink.frames[i].data, cycle_ns(stream_sink.frames[i].first_cycle));
    end
    pcap_good.close();
    pcap_cpu.close();
    checks.pcap_check({"--fcs ", outdir, "/tb_env_xgmii.pcap --no-fcs ", outdir, "/tb_env_cpu.pcap"});
    checks.pcap_check({outdir, "/tb_env_negative.pcap"}, 1);
    checks.finish();
  endtask

  initial run_test();

endmodule
