module tb_reset;

  `include "fz_tb_harness.svh"

  localparam int RESETS = 6;
  localparam int LATENCY = SHIM_LATENCY;

  function automatic fz_bytes_t traffic_frame(int port, int index);
    fz_frame frame = new();
    frame.src_mac = {16'h0200, 16'(port), 16'(index)};
    frame.dst_mac = {16'h0200, 32'($urandom)};
    frame.enc = ENC_L2;
    frame.ethertype = 16'h88B5;
    repeat ($urandom_range(46, 300)) frame.payload.push_back(8'($urandom));
    return frame.build_with_fcs();
  endfunction

  // word-level shim with reset: error word on a cut frame, resynchronizing input after reset
  class shim_model;
    fz_xgmii_t line[$];
    fz_xgmii_t out_word = XGMII_IDLE_WORD;
    bit in_frame;
    bit resync;
    bit was_reset;
    bit first_reset_cycle;

    static function bit has_ctrl(fz_xgmii_t word, logic [7:0] code);
      for (int lane = 0; lane < 4; lane++) if (word.ctrl[lane] && word.data[8*lane+:8] == code) return 1;
      return 0;
    endfunction

    function fz_xgmii_t resync_word(fz_xgmii_t word);
      if (word.ctrl[0] && word.data[7:0] == 8'hFB) begin
        resync = 0;
        return word;
      end
      if (has_ctrl(word, 8'hFD)) begin
        resync = 0;
        return XGMII_IDLE_WORD;
      end
      if (word.ctrl[0] && word.data[7:0] != 8'hFE) begin
        resync = 0;
        return word;
      end
      return XGMII_IDLE_WORD;
    endfunction

    // returns the output register value after a sampling edge
    function fz_xgmii_t step(bit rst_n, fz_xgmii_t word);
      first_reset_cycle = 0;
      if (!rst_n) begin
        first_reset_cycle = !was_reset && in_frame;
        out_word = first_reset_cycle ? '{data: 32'h0707_07FE, ctrl: 4'hF} : XGMII_IDLE_WORD;
        line.delete();
        repeat (LATENCY - 1) line.push_back(XGMII_IDLE_WORD);
        was_reset = 1;
        resync = 1;
        in_frame = 0;
        return out_word;
      end
      was_reset = 0;
      if (resync) word = resync_word(word);
      line.push_back(word);
      out_word = line.pop_front();
      if (out_word.ctrl[0] && out_word.data[7:0] == 8'hFB) in_frame = 1;
      if (has_ctrl(out_word, 8'hFD)) in_frame = 0;
      return out_word;
    endfunction
  endclass

  function automatic bit error_word(fz_xgmii_t word);
    return word.ctrl == 4'hF && word.data[7:0] == 8'hFE;
  endfunction

  function automatic void compare_line(string where, int port);
    shim_model model = new();
    fz_xgmii_t in_words[$];
    fz_xgmii_t out_words[$];
    int mismatches = 0;
    int error_words = 0;
    if (where == "mac_rx") begin
      in_words  = env.rx_in_words[port];
      out_words = env.rx_out_words[port];
    end else begin
      in_words  = env.tx_in_words[port];
      out_words = env.tx_out_words[port];
    end
    repeat (LATENCY - 1) model.line.push_back(XGMII_IDLE_WORD);
    for (int k = 1; k + 1 < out_words.size(); k++) begin
      fz_xgmii_t expected = model.step(env.rst_words[k-1], in_words[k-1]);
      bit match;
      if (k + 1 <= env.first_release()) continue;
      if (model.first_reset_cycle) begin
        match = error_word(out_words[k+1]);
        error_words++;
      end else begin
        match = out_words[k+1] === expected;
      end
      if (!match) begin
        if (mismatches < 5)
          $error("%s[%0d] edge %0d: saw %09h expected %09h", where, port, k + 1, out_words[k+1], expected);
        mismatches++;
      end
    end
    env.checks.check(mismatches == 0, $sformatf(
                     "%s[%0d] follows the reset rules word for word (%0d differ, %0d cut frames)",
                     where,
                     port,
                     mismatches,
                     error_words
                     ));
  endfunction

  // every frame on an output is a whole input frame, or one cut by reset that ends in error
  function automatic void check_no_partial(string where, int port, fz_xgmii_mon seen);
    int cut = 0;
    int bad = 0;
    foreach (seen.frames[i]) begin
      fz_xgmii_frame frame = seen.frames[i];
      if (frame.terminated && !frame.error_char) begin
        if (!fcs_ok(frame.data)) bad++;
      end else begin
        cut++;
      end
    end
    env.checks.check(bad == 0, $sformatf("%s[%0d] no partial frame ends with a terminate (%0d did)", where, port, bad));
    env.note_cut(cut);
  endfunction

  task automatic run_test();
    int abort_ok = 0;
    int first_accesses = 0;
    harness_setup("tb_reset");
    env.trace_words = 1;
    env.access_after_reset = 1;
    env.access_address = 16'h0000;
    env.cpu_in_first_frame = traffic_frame(0, 9999);
    env.cpu_in.valid_percent = 90;
    run_edges(12);

    for (int round = 0; round < RESETS; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < 12; i++) begin
          env.queue_rx(p, traffic_frame(p, i), $urandom_range(3) == 0 ? $urandom_range(3, 30) : 0);
          env.queue_tx(p, traffic_frame(p, i + 100), $urandom_range(3) == 0 ? $urandom_range(3, 30) : 0);
        end
      end
      for (int i = 0; i < 6; i++) begin
        fz_stream_frame frame = new();
        frame.data = traffic_frame(i % NUM_PORTS, 200 + i);
        repeat (4) void'(frame.data.pop_back());
        frame.port = i % NUM_PORTS;
        env.cpu_in.push(frame);
      end
      repeat (4) env.host.read(16'h0000);

      // reset lands somewhere in_frame the traffic
      run_edges($urandom_range(300, 1500));
      env.cpu_in_after_reset = round % 2 == 0;
      env.cpu_in_abandon_at_reset = round % 3 == 1;
      env.assert_reset($urandom_range(2, 20));
      run_edges(40);

      // the generated stream opens with a lone abort beat
      begin
        longint unsigned release_edge = env.release_edges[$];
        int found = -1;
        foreach (env.cpu_out_beat_edges[i]) begin
          if (env.cpu_out_beat_edges[i] > release_edge) begin
            found = i;
            break;
          end
        end
        if (found >= 0) begin
          fz_beat_t beat = env.cpu_out_beats[found];
          env.checks.check(beat.last && beat.keep == 0 && beat.data == 0 && beat.user == 4'h8, $sformatf(
                           "first generated beat after reset %0d is the abort beat (%p)", round, beat));
          abort_ok++;
        end else begin
          env.checks.check(env.cpu_out.ready_percent == 0, $sformatf("abort beat after reset %0d seen", round));
        end
      end
    end

    run_until_idle(200_000);
    run_edges(LATENCY + 40);

    // the read offered in the first cycle after each reset completed
    foreach (env.host.done[i]) begin
      if (env.host.done[i].op.tag == 1) begin
        bit taken_first = 0;
        foreach (env.release_edges[k]) if (env.host.done[i].address_cycle == env.release_edges[k]) taken_first = 1;
        env.checks.check(taken_first, $sformatf("read address offered in the first cycle after reset taken in it (edge %0d)",
                                                env.host.done[i].address_cycle));
        first_accesses++;
      end
    end
    env.checks.check(
        first_accesses == env.release_edges.size(), $sformatf(
        "access in the first cycle after reset answered %0d of %0d", first_accesses, env.release_edges.size()));
    env.checks.check(abort_ok == RESETS, "abort beat after every reset");

    for (int p = 0; p < NUM_PORTS; p++) begin
      compare_line("mac_rx", p);
      compare_line("pcs_tx", p);
      check_no_partial("mac_rx", p, env.mac_rx_mon[p]);
      check_no_partial("pcs_tx", p, env.pcs_tx_mon[p]);
      env.checks.check(env.mac_rx_mon[p].errors == 0 && env.pcs_tx_mon[p].errors == 0, $sformatf(
                       "port %0d no data outside a frame", p));
    end
    env.checks.note($sformatf("%0d resets, %0d frames cut on the outputs", RESETS, env.cut_frames));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
