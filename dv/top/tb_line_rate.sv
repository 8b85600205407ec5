module tb_line_rate;

  `include "fz_tb_harness.svh"

  localparam int FRAMES_PER_LINE = 300;
  localparam int LATENCY = SHIM_LATENCY;

  // non-ptp traffic, mostly minimum size, some that only resembles ptp
  function automatic fz_bytes_t traffic_frame(int port, int index);
    fz_frame frame = new();
    int kind = $urandom_range(9);
    frame.src_mac = {16'h0200, 16'(port), 16'(index)};
    frame.dst_mac = {16'h0200, 32'($urandom)};
    frame.vlans   = (kind == 9) ? $urandom_range(1, 2) : 0;
    frame.tci[0]  = 16'($urandom);
    frame.tci[1]  = 16'($urandom);
    if (kind < 5) begin
      frame.enc = ENC_L2;
      frame.ethertype = 16'h88B5;
      repeat ($urandom_range(3) == 0 ? $urandom_range(46, 49) : 46) frame.payload.push_back(8'($urandom));
    end else if (kind < 8) begin
      frame.enc = ENC_IPV4;
      frame.udp_src = 16'd9;
      frame.udp_dst = 16'd9;
      repeat ($urandom_range(18, 21)) frame.payload.push_back(8'($urandom));
    end else begin
      // a non-first fragment to the event port is not ptp
      frame.enc = ENC_IPV4;
      frame.ip_frag = 16'h00B9;
      frame.udp_csum_zero = 1;
      frame.ptp = new(4'h0);
      frame.ptp.sequence_id = 16'(index);
    end
    return frame.build_with_fcs();
  endfunction

  function automatic int traffic_gap();
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3, 4, 5: return 0;
      6, 7: return $urandom_range(3, 6);
      default: return $urandom_range(7, 60);
    endcase
  endfunction

  // exact word comparison over the delay line
  function automatic void compare_words(string where, int port, longint first_edge);
    int mismatches = 0;
    int compared = 0;
    fz_xgmii_t in_words[$];
    fz_xgmii_t out_words[$];
    if (where == "mac_rx") begin
      in_words  = env.rx_in_words[port];
      out_words = env.rx_out_words[port];
    end else begin
      in_words  = env.tx_in_words[port];
      out_words = env.tx_out_words[port];
    end
    for (longint edge_number = first_edge + LATENCY; edge_number < out_words.size(); edge_number++) begin
      fz_xgmii_t expected = in_words[edge_number-LATENCY-1];
      if (out_words[edge_number] !== expected) begin
        if (mismatches < 5)
          $error(
              "%s[%0d] edge %0d: saw %09h expected %09h", where, port, edge_number, out_words[edge_number], expected
          );
        mismatches++;
      end
      compared++;
    end
    for (longint edge_number = first_edge; edge_number < first_edge + LATENCY; edge_number++)
    if (out_words[edge_number] !== XGMII_IDLE_WORD) mismatches++;
    env.checks.check(
        mismatches == 0, $sformatf(
        "%s[%0d] words equal the input %0d cycles later (%0d of %0d differ)", where, port, LATENCY, mismatches, compared
        ));
  endfunction

  function automatic void compare_frames(string where, int port, fz_xgmii_mon sent, fz_xgmii_mon seen,
                                         ref int latency_min, ref int latency_max, ref int gaps_checked);
    env.checks.check(seen.frames.size() == sent.frames.size(), $sformatf(
                     "%s[%0d] frames out %0d in %0d", where, port, seen.frames.size(), sent.frames.size()));
    foreach (seen.frames[i]) begin
      fz_xgmii_frame a;
      fz_xgmii_frame b;
      int latency;
      if (i >= sent.frames.size()) break;
      a = sent.frames[i];
      b = seen.frames[i];
      latency = int'(b.start_cycle - a.start_cycle);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      env.checks.check(latency == LATENCY, $sformatf("%s[%0d] frame %0d latency %0d", where, port, i, latency));
      env.checks.check(b.data == a.data && b.terminated && !b.error_char, $sformatf(
                       "%s[%0d] frame %0d bytes", where, port, i));
      if (i > 0) begin
        env.checks.check(b.gap_words == a.gap_words, $sformatf(
                         "%s[%0d] gap before frame %0d: %0d words, sent %0d", where, port, i, b.gap_words, a.gap_words
                         ));
        gaps_checked++;
      end
    end
  endfunction

  task automatic run_test();
    int latency_min = 1000;
    int latency_max = -1;
    int gaps_checked = 0;
    int min_gap_frames = 0;
    longint first_edge;
    harness_setup("tb_line_rate");
    env.trace_words = 1;
    run_edges(12);
    first_edge = env.last_reset_edge + 1;

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < FRAMES_PER_LINE; i++) begin
        int gap = traffic_gap();
        if (gap == 0) min_gap_frames++;
        env.queue_rx(p, traffic_frame(p, i), gap);
        gap = traffic_gap();
        if (gap == 0) min_gap_frames++;
        env.queue_tx(p, traffic_frame(p, i + FRAMES_PER_LINE), gap);
      end
    end
    run_until_idle(FRAMES_PER_LINE * 100);
    run_edges(LATENCY + 8);

    for (int p = 0; p < NUM_PORTS; p++) begin
      compare_words("mac_rx", p, first_edge);
      compare_words("pcs_tx", p, first_edge);
      compare_frames("mac_rx", p, env.rx_in_mon[p], env.mac_rx_mon[p], latency_min, latency_max, gaps_checked);
      compare_frames("pcs_tx", p, env.tx_in_mon[p], env.pcs_tx_mon[p], latency_min, latency_max, gaps_checked);
      env.checks.check(env.mac_rx_mon[p].errors == 0 && env.pcs_tx_mon[p].errors == 0, $sformatf(
                       "port %0d output framing", p));
    end
    env.checks.check(env.cpu_out.frames.size() == 0, "no generated frames without configuration");
    env.checks.note($sformatf(
                    "latency min %0d max %0d cycles over %0d frames, %0d gaps compared, %0d sent at minimum gap",
                    latency_min,
                    latency_max,
                    2 * NUM_PORTS * FRAMES_PER_LINE,
                    gaps_checked,
                    min_gap_frames
                    ));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
