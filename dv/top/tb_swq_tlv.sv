module tb_swq_tlv;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  `include "tb_swq_host.svh"

  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd52;
  localparam int PORT = 2;
  localparam int REQUESTS = 8;
  localparam int REQUEST_GAP = 3_000;
  localparam int DROPPED = 3;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_config_writer writer;

  function automatic logic [31:0] counter_value(int tag);
    logic [31:0] value = 'x;
    foreach (env.host.done[i])
    if (!env.host.done[i].op.write && env.host.done[i].op.tag == tag)
      value = env.host.done[i].rdata;
    return value;
  endfunction

  // Delay_Req from a slave partner, with an organization extension TLV on even requests
  function automatic fz_bytes_t delay_req(int seq_number);
    fz_frame frame = new();
    frame.enc = (seq_number % 3 == 2) ? ENC_IPV4 : ENC_L2;
    frame.vlans = seq_number % 3;
    frame.src_mac = 48'h0200_0077_0000 | PORT;
    frame.dst_mac = 48'h011B_1900_0000;
    frame.ptp = new(4'h1);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = 64'h0011_22FF_FE77_0000 | PORT;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(seq_number);
    frame.ptp.transport_specific = (frame.enc == ENC_IPV4) ? 4'd1 : 4'd0;
    frame.ptp.correction = 64'($urandom_range(0, 1 << 24));
    frame.ptp.log_interval = 8'h7F;
    frame.udp_dst = 16'd319;
    frame.udp_src = 16'd319;
    if (seq_number % 2 == 0) frame.ptp.add_org_tlv(4 + 2 * seq_number);
    return frame.build_with_fcs();
  endfunction

  task automatic run_test();
    fz_bytes_t sent[$];
    bit with_tlv[$];
    bit taken[int];
    int copies_expected = 0;
    int copies_checked = 0;
    int responses_checked = 0;
    harness_setup("tb_swq_tlv");
    watchdog_edges = RESET_DRAIN_CYCLES + 200_000;
    rx_model = new();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    cfg.port[PORT].enable = 1;
    cfg.port[PORT].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
    cfg.port[PORT].template_hdr.src_mac = 48'h0200_00AA_BB00 | PORT;
    cfg.port[PORT].rate_period = 0;
    // a master that sends no Sync during the run, so its only frames are the Delay_Resps
    cfg.ctx[PORT][TB].two_step = 1;
    cfg.ctx[PORT][TB].sync_interval = 32'h4000_0000;
    cfg.ctx[PORT][TB].sync_phase = 32'h4000_0000;
    cfg.ctx[PORT][TB].log_delay_req_interval = 8'h01;
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    wait_reset_drain();
    cfg.ctx[PORT][TB].role = ROLE_MASTER;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_MASTER);
    run_until_idle(5_000);
    run_edges(100);

    for (int k = 0; k < REQUESTS; k++) begin
      fz_xgmii_frame word_frame = new();
      word_frame.data = delay_req(k);
      word_frame.gap_request = 40;
      env.rx_gen[PORT].push(word_frame);
      run_edges(REQUEST_GAP);
    end
    run_edges(5_000);
    service_queue();

    // with an empty bucket every copy is dropped by the rate limit, and the responder still answers
    cfg.port[PORT].rate_burst  = 0;
    cfg.port[PORT].rate_period = 24'd3125;
    writer.port(PORT, cfg.port[PORT]);
    run_until_idle(5_000);
    for (int k = 0; k < DROPPED; k++) begin
      fz_xgmii_frame word_frame = new();
      word_frame.data = delay_req(REQUESTS + 2 * k);
      word_frame.gap_request = 40;
      env.rx_gen[PORT].push(word_frame);
      run_edges(REQUEST_GAP);
    end
    run_edges(5_000);
    service_queue();

    // every Delay_Req: a Delay_Resp from the model's RX timestamp, and a software copy only with a TLV
    foreach (env.rx_in_mon[PORT].frames[i]) begin
      fz_xgmii_frame arrived = env.rx_in_mon[PORT].frames[i];
      fz_bytes_t data = arrived.data;
      fz_rx_result rx = rx_model.predict(PORT, data, 0, cfg, arrived.capture, 0);
      fz_bytes_t body = data;
      logic [31:0] meta[6];
      int found = -1;
      bit response = 0;
      if (!rx.is_ptp || rx.ptp.msg_type != 4'h1) continue;
      repeat (4) void'(body.pop_back());
      env.checks.check(rx.insert, $sformatf(
                       "Delay_Req %0d inserted for the responder", rx.ptp.sequence_id));

      foreach (env.cpu_out.frames[j]) begin
        fz_bytes_t out = env.cpu_out.frames[j].data;
        fz_parsed parsed = parse_frame(out);
        fz_gen_desc_t desc = '0;
        if (!parsed.is_ptp || parsed.ptp.msg_type != 4'h9 || parsed.ptp.sequence_id != rx.ptp.sequence_id)
          continue;
        desc.kind = GEN_DELAY_RESP;
        desc.port = fz_port_t'(PORT);
        desc.tb = fz_tb_t'(TB);
        desc.sequence_id = rx.ptp.sequence_id;
        desc.log_interval = cfg.ctx[PORT][TB].log_delay_req_interval;
        desc.correction = rx.ptp.correction;
        desc.timestamp = rx.entry.ts;
        desc.requesting = {rx.ptp.clock_id, rx.ptp.port_num};
        env.checks.check(env.cpu_out.frames[j].port == PORT && out == gen_frame(cfg, desc),
                         $sformatf("Delay_Resp %0d equals the model", rx.ptp.sequence_id));
        response = 1;
        responses_checked++;
      end
      env.checks.check(response, $sformatf(
                       "Delay_Req %0d answered by the responder", rx.ptp.sequence_id));

      foreach (records[r])
      if (!taken.exists(r) && records[r].data == body) begin
        taken[r] = 1;
        found = r;
        break;
      end
      if (rx.ptp.sequence_id % 2 != 0 || rx.ptp.sequence_id >= REQUESTS) begin
        env.checks.check(found < 0, $sformatf(
                         "Delay_Req %0d %s stays out of the software queue",
                         rx.ptp.sequence_id,
                         rx.ptp.sequence_id % 2 != 0 ?
                                              "without TLVs" : "with its copy dropped by the rate limit"
                         ));
        continue;
      end
      copies_expected++;
      env.checks.check(found >= 0, $sformatf(
                       "Delay_Req %0d with a TLV reached software byte for byte", rx.ptp.sequence_id
                       ));
      if (found < 0) continue;
      swq_meta(body, PORT, 1, TB, 4'h1, 1, rx.entry, meta);
      meta[0][19] = 1'b1;
      foreach (meta[w])
      env.checks.check(records[found].meta[w] == meta[w], $sformatf(
                       "Delay_Req %0d copy: record word %0d reads %08h, model %08h",
                       rx.ptp.sequence_id,
                       w,
                       records[found].meta[w],
                       meta[w]
                       ));
      copies_checked++;
    end

    env.checks.check(records.size() == copies_expected && copies_checked == REQUESTS / 2, $sformatf(
                     "%0d records in the software queue, %0d copies checked, %0d expected",
                     records.size(),
                     copies_checked,
                     copies_expected
                     ));
    env.checks.check(responses_checked == REQUESTS + DROPPED, $sformatf(
                     "%0d Delay_Resps for %0d Delay_Reqs", responses_checked, REQUESTS + DROPPED));
    writer.read_counters(NUM_PORTS);
    run_until_idle(100_000);
    begin
      logic [31:0] rate_drops = counter_value(1000 + 100 * PORT + CNT_SW_RATE_DROP);
      logic [31:0] queue_drops = counter_value(1000 + 100 * PORT + CNT_SW_QUEUE_DROP);
      env.checks.check(rate_drops == DROPPED && queue_drops == 0, $sformatf(
                       "SW_RATE_DROP reads %0d and SW_QUEUE_DROP %0d, model %0d and 0",
                       rate_drops,
                       queue_drops,
                       DROPPED
                       ));
    end
    env.checks.note($sformatf(
                    "%0d Delay_Resps, %0d copies with TLVs", responses_checked, copies_checked));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
