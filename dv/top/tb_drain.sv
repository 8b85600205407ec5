module tb_drain;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam logic [7:0] DOMAIN_MAPPED = 8'd5;
  localparam logic [7:0] DOMAIN_UNMAPPED = 8'd77;
  localparam int TB = 0;
  localparam int KINDS = 9;
  localparam int ROUNDS = 3;
  localparam int STATUS_TAG = 3000;

  fz_cfg_t cfg;
  fz_tx_model tx_model;
  fz_config_writer writer;

  function automatic fz_frame ptp_frame(logic [3:0] msg_type, logic [7:0] domain, fz_enc_e enc, int port, int index);
    fz_frame frame = new();
    frame.enc = enc;
    frame.src_mac = {16'h0200, 16'(port), 16'(index)};
    frame.ipv6_trailer = enc == ENC_IPV6;
    frame.ptp = new(msg_type);
    frame.ptp.domain = domain;
    frame.ptp.clock_id = 64'h0050_C2FF_FE00_0042;
    frame.ptp.port_num = 16'd3;
    frame.ptp.sequence_id = 16'(index);
    frame.ptp.transport_specific = (enc == ENC_IPV4) ? 4'd1 : 4'd0;
    return frame;
  endfunction

  // event and general messages of a mapped and an unmapped domain, and one frame that is not ptp
  function automatic fz_bytes_t drain_frame(int kind, int port, int index);
    fz_frame frame;
    case (kind)
      0: frame = ptp_frame(MSG_SYNC, DOMAIN_MAPPED, ENC_L2, port, index);
      1: frame = ptp_frame(MSG_SYNC, DOMAIN_UNMAPPED, ENC_L2, port, index);
      2: frame = ptp_frame(MSG_DELAY_REQ, DOMAIN_UNMAPPED, ENC_IPV4, port, index);
      3: frame = ptp_frame(MSG_PDELAY_REQ, DOMAIN_UNMAPPED, ENC_IPV6, port, index);
      4: frame = ptp_frame(MSG_FOLLOW_UP, DOMAIN_UNMAPPED, ENC_L2, port, index);
      5: begin
        frame = ptp_frame(MSG_SYNC, DOMAIN_UNMAPPED, ENC_IPV4, port, index);
        frame.udp_dst = 16'd320;
      end
      6: begin
        frame = ptp_frame(MSG_SYNC, DOMAIN_UNMAPPED, ENC_L2, port, index);
        frame.ptp.version = 4'd1;
      end
      7: begin
        frame = ptp_frame(MSG_PDELAY_RESP, DOMAIN_UNMAPPED, ENC_L2, port, index);
        frame.vlans = 1;
        frame.tci[0] = 16'h0123;
      end
      default: begin
        frame = new();
        frame.ethertype = 16'h88B5;
        frame.src_mac = {16'h0200, 16'(port), 16'(index)};
        repeat (46) frame.payload.push_back(8'($urandom));
      end
    endcase
    return frame.build_with_fcs();
  endfunction

  function automatic logic [31:0] read_value(int tag);
    logic [31:0] value = '1;
    foreach (env.host.done[i])
    if (!env.host.done[i].op.write && env.host.done[i].op.tag == tag) value = env.host.done[i].rdata;
    return value;
  endfunction

  task automatic run_test();
    int spoiled_expected[NUM_PORTS];
    int unmapped_spoiled = 0;
    int first_tx[NUM_PORTS];
    harness_setup("tb_drain");
    tx_model = new();
    writer = new(env.host);
    cfg = reset_config();
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN_MAPPED;
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].enable = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    env.host.read(REG_DRAIN_STATUS, STATUS_TAG);
    run_until_idle(60_000);

    // every frame leaves inside the post-reset window
    for (int p = 0; p < NUM_PORTS; p++) begin
      int order[$];
      first_tx[p] = env.pcs_tx_mon[p].frames.size();
      for (int r = 0; r < ROUNDS; r++) for (int k = 0; k < KINDS; k++) order.push_back(k);
      order.shuffle();
      foreach (order[i]) env.queue_tx(p, drain_frame(order[i], p, i), $urandom_range(0, 20));
    end
    run_until_idle(20_000);
    run_edges(100);

    // writer.all writes TB_TC_MODE of every time base, which starts its window as well
    env.checks.check(read_value(STATUS_TAG) == {24'd0, cfg.global_cfg.drain_cycles != 0 ? 4'hF : 4'h0, 4'h1}, $sformatf(
                     "DRAIN_STATUS reads %08h inside the post-reset window", read_value(STATUS_TAG)));
    for (int p = 0; p < NUM_PORTS; p++) begin
      int sent = env.tx_in_mon[p].frames.size();
      int seen = env.pcs_tx_mon[p].frames.size() - first_tx[p];
      env.checks.check(seen == ROUNDS * KINDS, $sformatf("port %0d: %0d frames left, %0d sent", p, seen, ROUNDS * KINDS
                       ));
      for (int i = 0; i < ROUNDS * KINDS && i < seen; i++) begin
        fz_xgmii_frame in_frame = env.tx_in_mon[p].frames[sent-ROUNDS*KINDS+i];
        fz_xgmii_frame out_frame = env.pcs_tx_mon[p].frames[first_tx[p]+i];
        fz_drain_t drain = '0;
        fz_bytes_t data = in_frame.data;
        fz_tx_result tx;
        drain.all = 1;
        tx = tx_model.predict(p, data, 0, cfg, out_frame.capture, drain);
        env.checks.check(out_frame.data == tx.out, $sformatf(
                         "port %0d frame %0d equals the model (model %s the FCS)", p, i, tx.spoiled ? "spoils" : "keeps"
                         ));
        env.checks.check(fcs_ok(out_frame.data) == !tx.spoiled, $sformatf(
                         "port %0d frame %0d leaves with %s FCS", p, i, fcs_ok(out_frame.data) ? "a valid" : "a spoiled"
                         ));
        env.checks.check(env.cycle_of(out_frame.start_cycle) < POST_RESET_DRAIN, $sformatf(
                         "port %0d frame %0d left inside the post-reset window", p, i));
        if (tx.spoiled) begin
          spoiled_expected[p]++;
          if (tx.parsed.tb < 0) unmapped_spoiled++;
          env.mark_bad_xgmii(out_frame.tag, "fcs spoiled in the post-reset drain window");
        end
      end
    end

    writer.read_counters(NUM_PORTS);
    run_until_idle(50_000);
    for (int p = 0; p < NUM_PORTS; p++)
      env.checks.check(read_value(1000 + 100 * p + CNT_TX_DRAINED) == spoiled_expected[p], $sformatf(
                       "port %0d TX_DRAINED reads %0d, model %0d",
                       p,
                       read_value(
                           1000 + 100 * p + CNT_TX_DRAINED
                       ),
                       spoiled_expected[p]
                       ));
    env.checks.check(unmapped_spoiled != 0, $sformatf(
                     "%0d event messages of an unmapped domain spoiled by the post-reset window", unmapped_spoiled));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
