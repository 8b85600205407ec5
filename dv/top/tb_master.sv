module tb_master;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  `include "fz_tb_state.svh"

  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd0;
  localparam int MASTER_PORTS = 4;
  localparam int SYNC_INTERVAL = 3000;
  localparam int RUN_CYCLES = 40_000;
  localparam int DELAY_REQ_SPACING = 2500;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;
  int invariant_checked;
  int one_step_checked;
  int responses_checked;

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    for (int p = 0; p < MASTER_PORTS; p++) begin
      fz_template_t tpl = cfg.port[p].template_hdr;
      tpl.encap = (p == 3) ? ENCAP_IPV6 : fz_encap_e'(1 + p % 3);
      tpl.vlans = 2'(p % 3);
      tpl.outer_tpid = 16'h8100;
      tpl.outer_tci = 16'(100 + p);
      tpl.inner_tci = 16'(200 + p);
      tpl.src_mac = 48'h0200_00AA_BB00 | p;
      tpl.ipv4_src = 32'hC0A8_0A10 + p;
      tpl.ipv6_src = 128'hFE80_0000_0000_0000_0000_0000_00AA_BB00 | p;
      tpl.ttl = 8'd1;
      cfg.port[p].template_hdr = tpl;
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.ctx[p][TB].role = ROLE_MASTER;
      cfg.ctx[p][TB].two_step = p % 2 == 0;
      cfg.ctx[p][TB].sync_interval = SYNC_INTERVAL;
      cfg.ctx[p][TB].sync_phase = 500 + 700 * p;
      cfg.ctx[p][TB].log_sync_interval = 8'hFD;
      cfg.ctx[p][TB].log_delay_req_interval = 8'h01;
    end
  endfunction

  // Delay_Req from a slave link partner on port p
  function automatic fz_bytes_t partner_delay_req(int port, int seq_number);
    fz_frame frame = new();
    frame.enc = fz_enc_e'($urandom_range(2));
    frame.vlans = $urandom_range(2);
    frame.ipv6_trailer = frame.enc == ENC_IPV6;
    frame.src_mac = 48'h0200_0077_0000 | port;
    frame.ptp = new(4'h1);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = 64'h0011_22FF_FE77_0000 | port;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(seq_number);
    frame.ptp.correction = (seq_number % 3 == 0) ? -64'sd123_456 : 64'($urandom_range(0, 1 << 24));
    frame.ptp.log_interval = 8'h7F;
    return frame.build_with_fcs();
  endfunction

  // frames of one port: generated Sync and Follow_Up on the stream and the link, Delay_Resp
  function automatic void check_port(int port);
    fz_ts_t sync_egress[int];
    fz_gen_desc_t desc;
    int sync_count = 0;
    int follow_count = 0;
    fz_ts_t t4[$];
    fz_bytes_t requests[$];

    // Delay_Req from the partner as they entered, with the model's RX timestamp
    foreach (env.rx_in_mon[port].frames[i]) begin
      fz_bytes_t   data = env.rx_in_mon[port].frames[i].data;
      fz_rx_result rx = rx_model.predict(port, data, 0, cfg, env.rx_in_mon[port].frames[i].capture, 0);
      if (!rx.is_ptp || rx.ptp.msg_type != 4'h1) continue;
      env.checks.check(rx.insert, $sformatf("port %0d Delay_Req inserted for the responder", port));
      t4.push_back(rx.entry.ts);
      repeat (4) void'(data.pop_back());
      requests.push_back(data);
    end

    // transmit frames: each against the model, and the Sync egress times
    foreach (env.pcs_tx_mon[port].frames[i]) begin
      fz_xgmii_frame sent = env.tx_in_mon[port].frames[i];
      fz_xgmii_frame seen = env.pcs_tx_mon[port].frames[i];
      fz_bytes_t data = sent.data;
      fz_bytes_t out;
      fz_drain_t drain = '0;
      fz_tx_result tx = tx_model.predict(port, data, 0, cfg, seen.capture, drain);
      fz_parsed parsed;
      env.checks.check(seen.data == tx.out, $sformatf("pcs_tx[%0d] frame %0d equals the model", port, i));
      out = seen.data;
      repeat (4) void'(out.pop_back());
      parsed = parse_frame(out);
      if (!parsed.is_ptp) continue;
      if (parsed.ptp.msg_type == 4'h0) begin
        sync_egress[parsed.ptp.sequence_id] = tx.egress;
        if (!parsed.ptp.two_step()) begin
          // one-step: originTimestamp plus correctionField is the egress time
          s128_t total = (s128_t'(parsed.ptp.ts_sec) * 1_000_000_000 + s128_t'(parsed.ptp.ts_ns)) * 65536 +
                         s128_t'(parsed.ptp.correction);
          env.checks.check(total == ts_units(tx.egress), $sformatf(
                           "port %0d one-step Sync %0d carries its egress time", port, parsed.ptp.sequence_id));
          one_step_checked++;
        end
      end else if (parsed.ptp.msg_type == 4'h8) begin
        s128_t total = (s128_t'(parsed.ptp.ts_sec) * 1_000_000_000 + s128_t'(parsed.ptp.ts_ns)) * 65536 +
                       s128_t'(parsed.ptp.correction);
        env.checks.check(sync_egress.exists(parsed.ptp.sequence_id) && total == ts_units(
                         sync_egress[parsed.ptp.sequence_id]), $sformatf(
                         "port %0d Follow_Up %0d: preciseOriginTimestamp plus correctionField is the Sync egress time",
                         port,
                         parsed.ptp.sequence_id
                         ));
        invariant_checked++;
      end
    end

    // generated frames of this port in order
    foreach (env.cpu_out.frames[i]) begin
      fz_stream_frame frame = env.cpu_out.frames[i];
      fz_bytes_t data = frame.data;
      fz_parsed parsed;
      if (frame.port != port) continue;
      parsed = parse_frame(data);
      if (!parsed.is_ptp) continue;
      desc = '0;
      desc.port = fz_port_t'(port);
      desc.tb = TB;
      case (parsed.ptp.msg_type)
        4'h0: begin
          desc.kind = GEN_SYNC;
          desc.sequence_id = 16'(sync_count++);
          desc.two_step = cfg.ctx[port][TB].two_step;
          desc.log_interval = cfg.ctx[port][TB].log_sync_interval;
        end
        4'h8: begin
          desc.kind = GEN_FOLLOW_UP;
          desc.sequence_id = 16'(follow_count++);
          desc.log_interval = cfg.ctx[port][TB].log_sync_interval;
          if (sync_egress.exists(desc.sequence_id)) desc.timestamp = sync_egress[desc.sequence_id];
        end
        4'h9: begin
          fz_parsed request;
          int index = -1;
          foreach (requests[k]) begin
            fz_bytes_t candidate = requests[k];
            request = parse_frame(candidate);
            if (request.ptp.sequence_id == parsed.ptp.sequence_id) begin
              index = k;
              break;
            end
          end
          env.checks.check(index >= 0, $sformatf(
                           "port %0d Delay_Resp %0d answers a Delay_Req", port, parsed.ptp.sequence_id));
          if (index < 0) continue;
          desc.kind = GEN_DELAY_RESP;
          desc.sequence_id = request.ptp.sequence_id;
          desc.log_interval = cfg.ctx[port][TB].log_delay_req_interval;
          desc.correction = request.ptp.correction;
          desc.timestamp = t4[index];
          desc.requesting = {request.ptp.clock_id, request.ptp.port_num};
          responses_checked++;
        end
        default: continue;
      endcase
      env.checks.check(
          data == gen_frame(cfg, desc), $sformatf(
          "port %0d generated type %0h seq %0d equals the model", port, parsed.ptp.msg_type, parsed.ptp.sequence_id));
    end
    env.checks.check(responses_checked > 0 || requests.size() == 0, "Delay_Resp seen");
  endfunction

  task automatic run_test();
    int seq_number[NUM_PORTS];
    harness_setup("tb_master");
    watchdog_edges = RESET_DRAIN_CYCLES + 200_000;
    rx_model = new();
    tx_model = new();
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    for (int p = 0; p < MASTER_PORTS; p++) cfg.ctx[p][TB].role = ROLE_DISABLED;
    writer.all(cfg, NUM_PORTS);
    run_until_idle(30_000);
    wait_reset_drain();

    // masters start together, partners send Delay_Req
    for (int p = 0; p < MASTER_PORTS; p++) begin
      cfg.ctx[p][TB].role = ROLE_MASTER;
      env.host.write(ctx_reg(p, TB, 16'h00), ROLE_MASTER);
    end
    for (int t = 0; t < RUN_CYCLES / DELAY_REQ_SPACING; t++) begin
      for (int p = 0; p < MASTER_PORTS; p++)
      env.queue_rx(p, partner_delay_req(p, seq_number[p]++), 0, 0, env.edge_count + $urandom_range(0, 400));
      run_edges(DELAY_REQ_SPACING);
    end
    for (int p = 0; p < MASTER_PORTS; p++) env.host.write(ctx_reg(p, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(5_000);

    for (int p = 0; p < MASTER_PORTS; p++) check_port(p);
    // every Delay_Req and two-step Sync entry has been fetched, and nothing else was stored
    begin
      int none[] = new[NUM_PORTS];
      check_occupancy(none, "traffic ended");
    end
    env.checks.check(invariant_checked > 0 && one_step_checked > 0, "two-step and one-step Syncs checked");
    env.checks.note($sformatf(
                    "%0d Follow_Up, %0d one-step Sync, %0d Delay_Resp checked",
                    invariant_checked,
                    one_step_checked,
                    responses_checked
                    ));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
