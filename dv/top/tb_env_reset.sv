module tb_env_reset;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  `include "tb_swq_host.svh"

  localparam int RESETS = 3;
  localparam int FIRST_RX_PORT = 0;
  localparam int FIRST_TX_PORT = 1;
  localparam int SOFTWARE_PORT = 3;
  localparam int SOFTWARE_LEN = 512;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_config_writer writer;

  function automatic fz_bytes_t plain_frame(int tag, int length);
    fz_bytes_t data;
    push_be(data, 48'h0200_0000_00EE, 6);
    push_be(data, 48'(48'h0200_0000_2200 + tag), 6);
    push_be(data, 16'h88B5, 2);
    while (data.size() < length) data.push_back(8'($urandom));
    return data;
  endfunction

  function automatic fz_bytes_t with_fcs(fz_bytes_t data);
    fz_bytes_t result = data;
    append_fcs(result);
    return result;
  endfunction

  function automatic fz_bytes_t announce(int seq_number);
    fz_frame frame = new();
    frame.enc = ENC_L2;
    frame.dst_mac = 48'h011B_1900_0000;
    frame.src_mac = 48'h0200_0000_2300;
    frame.ptp = new(MSG_ANNOUNCE);
    frame.ptp.domain = 8'd60;
    frame.ptp.clock_id = 64'h0050_C2FF_FE00_0400;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(seq_number);
    return frame.build_with_fcs();
  endfunction

  function automatic fz_xgmii_frame frame_from(fz_xgmii_mon mon, longint unsigned start_edge);
    foreach (mon.frames[i]) if (mon.frames[i].start_cycle == start_edge) return mon.frames[i];
    return null;
  endfunction

  task automatic run_test();
    harness_setup("tb_env_reset");
    watchdog_edges = 400_000;
    rx_model = new();
    writer = new(env.host);
    cfg = reset_config();
    env.cpu_out.ready_percent = 20;
    env.cpu_in.valid_percent = 40;
    env.cpu_in_abandon_at_reset = 1;
    run_edges(12);

    for (int round = 0; round < RESETS; round++) begin
      fz_bytes_t software = plain_frame(100 + round, SOFTWARE_LEN);
      fz_bytes_t first_rx = announce(round);
      fz_bytes_t first_tx = with_fcs(plain_frame(200 + round, 80 + 8 * round));
      fz_bytes_t first_stream = plain_frame(300 + round, 71);
      fz_axil_op_t write_op = '{
          write: 1,
          addr: REG_IRQ_ENABLE,
          data: 32'(32'h0000_0123 + round),
          strb: 4'hF,
          tag: 77
      };
      longint unsigned release_edge;
      int done_first;

      // traffic on every interface: a long software frame on the generated stream, a frame on
      // the trapped stream, long frames on the XGMII inputs of the other ports and queued reads
      for (int k = 0; k < SOFTWARE_LEN / 4; k++)
      env.host.write(16'(16'h8000 + 4 * k), {software[4*k+3], software[4*k+2], software[4*k+1], software[4*k]});
      env.host.write(16'h0100, {13'd0, 3'(SOFTWARE_PORT), 3'd0, 1'b0, 2'd0, 10'(SOFTWARE_LEN)});
      run_until_idle(5_000);
      while (env.cpu_out.current == null && env.edge_count < watchdog_edges - 50_000) run_edges(1);
      begin
        fz_stream_frame frame = new();
        frame.data = plain_frame(400 + round, 900);
        frame.port = 2;
        env.cpu_in.push(frame);
      end
      for (int p = 4; p < NUM_PORTS; p++) begin
        env.queue_rx(p, with_fcs(plain_frame(500 + p, 1500)));
        env.queue_tx(p, with_fcs(plain_frame(600 + p, 1500)));
      end
      repeat (8) env.host.read(REG_ID);
      run_edges(60);
      env.checks.check(env.cpu_out.current != null, $sformatf("round %0d: generated frame in progress at reset", round
                       ));

      // a frame, a stream frame and a write offered in the first cycle after reset
      env.rx_after_reset[FIRST_RX_PORT] = first_rx;
      env.tx_after_reset[FIRST_TX_PORT] = first_tx;
      env.axil_after_reset.delete();
      env.axil_after_reset.push_back(write_op);
      env.cpu_in_after_reset   = 1;
      env.cpu_in_first_frame   = first_stream;
      env.cpu_in.valid_percent = 100;
      env.assert_reset(8 + round);
      run_edges(40);
      release_edge = env.release_edges[$];
      env.rx_after_reset[FIRST_RX_PORT].delete();
      env.tx_after_reset[FIRST_TX_PORT].delete();
      env.axil_after_reset.delete();
      env.cpu_in_after_reset = 0;
      run_until_idle(20_000);
      run_edges(3_000);
      env.cpu_in.valid_percent = 40;

      // XGMII: both frames start in the first cycle and leave untouched 12 cycles later
      begin
        fz_xgmii_frame rx_in = frame_from(env.rx_in_mon[FIRST_RX_PORT], release_edge);
        fz_xgmii_frame rx_out = frame_from(env.mac_rx_mon[FIRST_RX_PORT], release_edge + SHIM_LATENCY);
        fz_xgmii_frame tx_in = frame_from(env.tx_in_mon[FIRST_TX_PORT], release_edge);
        fz_xgmii_frame tx_out = frame_from(env.pcs_tx_mon[FIRST_TX_PORT], release_edge + SHIM_LATENCY);
        env.checks.check(rx_in != null && rx_in.data == first_rx, $sformatf(
                         "round %0d: receive frame offered in the first cycle", round));
        env.checks.check(rx_out != null && rx_out.data == first_rx, $sformatf(
                         "round %0d: receive frame of the first cycle carried untouched", round));
        env.checks.check(tx_in != null && tx_in.data == first_tx, $sformatf(
                         "round %0d: transmit frame offered in the first cycle", round));
        env.checks.check(tx_out != null && tx_out.data == first_tx, $sformatf(
                         "round %0d: transmit frame of the first cycle carried untouched", round));
      end

      // AXI4-Lite: the write is taken in the first cycle and holds
      done_first = -1;
      foreach (env.host.done[i])
      if (env.host.done[i].op.tag == 77 && env.host.done[i].address_cycle >= release_edge) done_first = i;
      env.checks.check(done_first >= 0 && env.host.done[done_first].address_cycle == release_edge, $sformatf(
                       "round %0d: write offered in the first cycle taken in it", round));
      begin
        int first = env.host.done.size();
        env.host.read(REG_IRQ_ENABLE, 78);
        run_until_idle(5_000);
        env.checks.check(
            env.host.done[first].rdata == write_op.data, $sformatf(
            "round %0d: IRQ_ENABLE reads 0x%08h after the first-cycle write", round, env.host.done[first].rdata));
      end

      // generated stream: the abort beat comes first
      begin
        int found = -1;
        foreach (env.cpu_out_beat_edges[i])
        if (env.cpu_out_beat_edges[i] > release_edge) begin
          found = i;
          break;
        end
        env.checks.check(
            found >= 0 && env.cpu_out_beats[found].last && env.cpu_out_beats[found].keep == 0 &&
                             env.cpu_out_beats[found].data == 0 && env.cpu_out_beats[found].user == 4'h8,
            $sformatf("round %0d: the first generated transfer after reset is the abort beat", round));
      end

      // trapped stream: the frame offered in the first cycle is taken beat by beat from that cycle
      // and reaches software untouched as a frame of no protocol
      begin
        int index = -1;
        logic [31:0] meta[SWQ_META_WORDS];
        fz_ts_entry_t none = '0;
        bit seen = 0;
        foreach (env.cpu_in.sent[i])
        if (env.cpu_in.sent[i].data == first_stream && env.cpu_in.sent[i].first_cycle >= release_edge) index = i;
        env.checks.check(index >= 0 && env.cpu_in.sent[index].first_cycle == release_edge, $sformatf(
                         "round %0d: stream frame offered in the first cycle", round));
        records.delete();
        service_queue();
        swq_meta(first_stream, 0, 0, -1, 0, 0, none, meta);
        foreach (records[r])
        if (records[r].data == first_stream) begin
          seen = 1;
          foreach (meta[w])
          env.checks.check(records[r].meta[w] == meta[w], $sformatf(
                           "round %0d: record word %0d reads %08h, model %08h", round, w, records[r].meta[w], meta[w]));
        end
        env.checks.check(
            seen && records.size() == 1, $sformatf(
            "round %0d: the first-cycle stream frame alone reached software (%0d records)", round, records.size()));
      end

      // the receive frame of the first cycle was parsed: one drop pulse for its unmapped domain
      begin
        fz_bytes_t data = first_rx;
        fz_rx_result result = rx_model.parse(data, 0, cfg);
        int first = env.host.done.size();
        env.host.read(port_counter(FIRST_RX_PORT, int'(result.drop)), 79);
        run_until_idle(5_000);
        env.checks.check(result.is_ptp && env.host.done[first].rdata == 1, $sformatf(
                         "round %0d: frame of the first cycle counted once under drop reason %0d (reads %0d)",
                         round,
                         result.drop,
                         env.host.done[first].rdata
                         ));
      end
      env.checks.note($sformatf("round %0d: reset released at edge %0d", round, release_edge));
    end
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
