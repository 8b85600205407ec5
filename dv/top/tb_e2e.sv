module tb_e2e;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

  localparam int PORT = 0;
  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd24;
  localparam int EXCHANGES = 2;
  localparam int DELAY_REQ_INTERVAL = 4000;
  localparam int FIRST_DELAY_REQ = 3000;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_master master;
  fz_config_writer writer;

  // measurements taken by the servo
  fz_meas_t seen_meas[$];
  fz_meas_t expected_meas[$];

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running && dut.u_servo.i_meas_valid && dut.u_servo.o_meas_ready)
      seen_meas.push_back(dut.u_servo.i_meas);
  end
`endif

  `include "fz_tb_tasks.svh"
  `include "fz_tb_exchange.svh"

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    cfg.tb[TB].source_port = PORT;
    cfg.port[PORT].enable = 1;
    cfg.port[PORT].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
    cfg.port[PORT].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
    cfg.port[PORT].template_hdr.src_mac = 48'h0200_00AA_BB01;
    cfg.port[PORT].template_hdr.ipv4_src = 32'hC0A8_0A02;
    cfg.port[PORT].template_hdr.ipv6_src = 128'hFE80_0000_0000_0000_0000_0000_00AA_BB01;
    cfg.port[PORT].template_hdr.outer_tpid = 16'h88A8;
    cfg.port[PORT].template_hdr.outer_tci = 16'h0123;
    cfg.port[PORT].template_hdr.inner_tci = 16'h0456;
    cfg.port[PORT].template_hdr.dscp = 6'd46;
    cfg.port[PORT].template_hdr.ttl = 8'd64;
    cfg.ctx[PORT][TB].role = ROLE_SLAVE;
    cfg.ctx[PORT][TB].sync_interval = 200_000;
    cfg.ctx[PORT][TB].sync_phase = FIRST_DELAY_REQ;
    cfg.ctx[PORT][TB].delay_req_interval = DELAY_REQ_INTERVAL;
    cfg.ctx[PORT][TB].parent = {master.clock_id, master.port_num};
  endfunction

  // Delay_Req as the generator builds it from the port's template
  function automatic fz_bytes_t expected_delay_req(int seq_number);
    fz_gen_desc_t desc = '0;
    desc.kind = GEN_DELAY_REQ;
    desc.port = PORT;
    desc.tb = TB;
    desc.sequence_id = 16'(seq_number);
    desc.log_interval = 8'h7F;
    return gen_frame(cfg, desc);
  endfunction

  // one phase: the slave context restarts, the master runs EXCHANGES exchanges
  task automatic run_phase(fz_enc_e enc, int vlans, bit two_step, int phase);
    int requests = 0;
    int cpu_seen = env.cpu_out.frames.size();
    int tx_seen = env.pcs_tx_mon[PORT].frames.size();
    int rx_first = env.rx_in_mon[PORT].frames.size();
    fz_xgmii_frame syncs_rx[$];
    fz_xgmii_frame follow_ups_rx[$];
    fz_xgmii_frame requests_tx[$];
    fz_xgmii_frame responses_rx[$];
    fz_xgmii_frame answered[$];
    longint unsigned deadline;

    master.enc = enc;
    master.vlans = vlans;
    master.two_step = two_step;
    master.extra_sync = (phase % 3 == 1) ? -64'sd5_000_000 : 64'($urandom_range(0, 1 << 20));
    master.extra_follow_up = (phase % 3 == 2) ? -64'sd700_000 : 0;
    master.extra_delay_resp = (phase % 4 == 3) ? 64'sd300_000_000 : 64'($urandom_range(0, 1 << 18));
    master.sent_syncs.delete();
    master.sent_follow_ups.delete();
    master.sent_delay_resps.delete();
    cfg.port[PORT].template_hdr.encap = enc == ENC_IPV4 ? ENCAP_IPV4 : (enc == ENC_IPV6 ? ENCAP_IPV6 : ENCAP_L2);
    cfg.port[PORT].template_hdr.vlans = 2'(vlans);
    cfg.port[PORT].asymmetry = (phase % 5 == 4) ? 32'sd200_000_000 :
        32'($signed($urandom_range(0, 1 << 20)) - (1 << 19));

    // context restarts under the new template
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_DISABLED);
    writer.port(PORT, cfg.port[PORT]);
    run_until_idle(20_000);
    run_edges(1_000);
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_SLAVE);
    run_until_idle(2_000);
    master.send_sync(env.rx_gen[PORT], env.edge_count + 500);

    // answer each Delay_Req, then send the next Sync well before the next request
    deadline = env.edge_count + FIRST_DELAY_REQ + (EXCHANGES + 1) * DELAY_REQ_INTERVAL;
    while (requests < EXCHANGES) begin
      run_edges(1);
      if (env.edge_count > deadline) break;
      answered.delete();
      answer_requests(PORT, tx_seen, answered);
      foreach (answered[i]) begin
        requests_tx.push_back(answered[i]);
        requests++;
        if (requests < EXCHANGES)
          master.send_sync(env.rx_gen[PORT], answered[i].start_cycle + 1_500);
      end
    end
    env.checks.check(requests == EXCHANGES, $sformatf(
                     "phase %0d: %0d Delay_Req answered of %0d", phase, requests, EXCHANGES));
    run_edges(DELAY_REQ_INTERVAL / 2);
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(DELAY_REQ_INTERVAL);

    // the frames the master sent, as they entered the block
    for (int i = rx_first; i < env.rx_in_mon[PORT].frames.size(); i++) begin
      fz_parsed parsed = parse_with_fcs(env.rx_in_mon[PORT].frames[i].data);
      if (!parsed.is_ptp) continue;
      case (parsed.ptp.msg_type)
        4'h0: syncs_rx.push_back(env.rx_in_mon[PORT].frames[i]);
        4'h8: follow_ups_rx.push_back(env.rx_in_mon[PORT].frames[i]);
        4'h9: responses_rx.push_back(env.rx_in_mon[PORT].frames[i]);
        default: ;
      endcase
    end

    // Delay_Req frames on the generated stream and on the link
    for (int k = 0; k < requests_tx.size(); k++) begin
      fz_bytes_t expected = expected_delay_req(k);
      fz_bytes_t seen_tx = strip_fcs(requests_tx[k].data);
      env.checks.check(seen_tx == expected, $sformatf(
                       "phase %0d: Delay_Req %0d on the link equals the model", phase, k));
      if (cpu_seen + k < env.cpu_out.frames.size())
        env.checks.check(
            env.cpu_out.frames[cpu_seen+k].data == expected && env.cpu_out.frames[cpu_seen+k].port == PORT,
            $sformatf("phase %0d: Delay_Req %0d on the generated stream equals the model", phase, k
            ));
    end

    void'(expect_exchanges(
        PORT, TB, syncs_rx, requests_tx, responses_rx, $sformatf("phase %0d", phase)
    ));
  endtask

  task automatic run_test();
    int phase = 0;
    // +tag_rotation runs each encapsulation and step mode with one tag count instead of all three,
    // six phases in place of eighteen, for the gate-level run
    bit tag_rotation = $test$plusargs("tag_rotation");
    harness_setup("tb_e2e");
    watchdog_edges = RESET_DRAIN_CYCLES + 1_500_000;
    rx_model = new();
    tx_model = new();
    master = new();
    master.domain = DOMAIN;
    master.clock.offset_ns = 1.7e9 + $urandom_range(0, 999_999);
    master.clock.ppm = 40.0;
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    cfg.ctx[PORT][TB].role = ROLE_DISABLED;
    writer.all(cfg, NUM_PORTS);
    cfg.ctx[PORT][TB].role = ROLE_SLAVE;
    run_until_idle(30_000);

    // Delay_Req leaves with a spoiled FCS until the post-reset drain window ends
    wait_reset_drain();

    for (int two_step = 0; two_step < 2; two_step++)
      for (int enc = 0; enc < 3; enc++) begin
        // a build without IPv6 does not time UDP/IPv6 frames
        if (!USE_IPV6 && fz_enc_e'(enc) == ENC_IPV6) continue;
        for (int vlans = 0; vlans < 3; vlans++)
        if (!tag_rotation || vlans == (two_step + enc) % 3)
          run_phase(fz_enc_e'(enc), vlans, two_step[0], phase++);
      end
    run_edges(2_000);

    env.checks.check(seen_meas.size() == expected_meas.size(), $sformatf(
                     "%0d measurements taken, model %0d", seen_meas.size(), expected_meas.size()));
    foreach (expected_meas[i]) begin
      if (i >= seen_meas.size()) break;
      env.checks.check(seen_meas[i] == expected_meas[i], $sformatf(
                       "measurement %0d: seen %p model %p", i, seen_meas[i], expected_meas[i]));
    end
    begin
      int negative_delay = 0;
      int negative_correction = 0;
      foreach (expected_meas[i]) if (expected_meas[i].delay < 0) negative_delay++;
      env.checks.note(
          $sformatf(
          "%0d exchanges, %0d with a negative path delay", expected_meas.size(), negative_delay));
      env.checks.check(negative_delay > 0, "negative path delay covered");
    end
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
