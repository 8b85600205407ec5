module tb_peer;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam logic [7:0] DOMAIN = 8'd3;
  localparam int TB = 0;
  localparam int REQUESTS = 6;
  localparam int BURST = 4;
  localparam int IRQ_TAG = 3000;
  localparam int HOLD = 1_500;
  localparam int REQUEST_GAP = 3_000;
  localparam logic [63:0] PEER_CLOCK = 64'h0050_C2FF_FE77_8800;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;

  // requests as they entered, per port
  fz_xgmii_frame requests_in[NUM_PORTS][$];

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].peer_enable = 1;
      cfg.port[p].peer_two_step = p[0];
      // the requester of every port stays quiet
      cfg.port[p].pdelay_interval = 32'hFFFF_FFFF;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].template_hdr.encap = (p % 3 == 2 && !USE_IPV6) ? ENCAP_L2 : fz_encap_e'(p % 3);
      cfg.port[p].template_hdr.vlans = 2'(p % 2);
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | p;
      cfg.port[p].template_hdr.ipv4_src = 32'hC0A8_0A00 | p;
      cfg.port[p].template_hdr.ipv6_src = 128'hFE80_0000_0000_0000_0000_0000_00AA_BB00 | p;
    end
  endfunction

  function automatic fz_bytes_t request_frame(int port, int index);
    fz_frame frame = new();
    frame.enc = fz_enc_e'($urandom_range(USE_IPV6 ? 2 : 1));
    frame.vlans = $urandom_range(1);
    frame.dst_mac = 48'h0180_C200_000E;
    frame.src_mac = {16'h0200, 16'(port), 16'(index)};
    frame.ipv6_trailer = frame.enc == ENC_IPV6;
    frame.ptp = new(MSG_PDELAY_REQ);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = PEER_CLOCK | port;
    frame.ptp.port_num = 16'($urandom_range(1, 9));
    frame.ptp.sequence_id = 16'($urandom);
    frame.ptp.transport_specific = (frame.enc == ENC_IPV4) ? 4'd1 : 4'd0;
    frame.ptp.correction = $urandom_range(2) == 0 ? -64'sd65_536_000 : {32'd0, $urandom};
    return frame.build_with_fcs();
  endfunction

  function automatic fz_ptp_msg message(fz_bytes_t data, bit with_fcs);
    fz_parsed parsed;
    if (with_fcs) repeat (4) void'(data.pop_back());
    parsed = parse_frame(data);
    return parsed.is_ptp ? parsed.ptp : null;
  endfunction

  // a generated frame on the stream and the same frame as it left the port
  function automatic int find_generated(int port, logic [3:0] msg_type, logic [15:0] seq_number);
    foreach (env.cpu_out.frames[i]) begin
      fz_ptp_msg msg = message(env.cpu_out.frames[i].data, 0);
      if (env.cpu_out.frames[i].port == port && msg != null && msg.msg_type == msg_type &&
          msg.sequence_id == seq_number)
        return i;
    end
    return -1;
  endfunction

  function automatic int find_sent(int port, logic [3:0] msg_type, logic [15:0] seq_number);
    foreach (env.pcs_tx_mon[port].frames[i]) begin
      fz_ptp_msg msg = message(env.pcs_tx_mon[port].frames[i].data, 1);
      if (msg != null && msg.msg_type == msg_type && msg.sequence_id == seq_number) return i;
    end
    return -1;
  endfunction

  function automatic void check_port(int port, ref int one_step, ref int two_step);
    foreach (requests_in[port][k]) begin
      fz_xgmii_frame request = requests_in[port][k];
      fz_bytes_t data = request.data;
      fz_rx_result rx = rx_model.predict(port, data, 0, cfg, request.capture, 0);
      fz_gen_desc_t desc = '0;
      int resp_index;
      int resp_sent;
      string what = $sformatf("port %0d request %0d", port, k);
      env.checks.check(rx.insert && rx.drop == DROP_NONE, {what, ": Pdelay_Req inserted for the responder"});
      desc.kind = GEN_PDELAY_RESP;
      desc.port = fz_port_t'(port);
      desc.tb = fz_tb_t'(TB);
      desc.sequence_id = rx.ptp.sequence_id;
      desc.two_step = k >= REQUESTS + BURST || port[0];
      desc.log_interval = 8'h7F;
      desc.correction = desc.two_step ? 64'd0 : rx.ptp.correction;
      desc.count = desc.two_step ? 64'd0 : rx.entry.count;
      desc.requesting = {rx.ptp.clock_id, rx.ptp.port_num};
      resp_index = find_generated(port, MSG_PDELAY_RESP, rx.ptp.sequence_id);
      resp_sent = find_sent(port, MSG_PDELAY_RESP, rx.ptp.sequence_id);
      env.checks.check(resp_index >= 0 && resp_sent >= 0, {what, ": Pdelay_Resp generated and sent"});
      if (resp_index < 0 || resp_sent < 0) continue;
      env.checks.check(env.cpu_out.frames[resp_index].data == gen_frame(cfg, desc), {
                       what, ": Pdelay_Resp on the stream equals the descriptor's frame"});
      begin
        fz_xgmii_frame seen = env.pcs_tx_mon[port].frames[resp_sent];
        fz_bytes_t sent = seen.data;
        fz_tx_result tx;
        sent = env.tx_in_mon[port].frames[resp_sent].data;
        tx   = tx_model.predict(port, sent, 0, cfg, seen.capture, '0);
        env.checks.check(seen.data == tx.out, {what, ": Pdelay_Resp on the link equals the transmit model"});
        env.checks.check(fcs_ok(seen.data), {what, ": Pdelay_Resp has a valid FCS"});
        if (desc.two_step) begin
          fz_gen_desc_t follow = desc;
          int follow_index = find_generated(port, MSG_PDELAY_RESP_FU, rx.ptp.sequence_id);
          env.checks.check(tx.insert && tx.consumer == CONS_P2P, {what, ": two-step Pdelay_Resp inserted for peer delay"
                           });
          follow.kind = GEN_PDELAY_RESP_FU;
          follow.two_step = 0;
          follow.correction = rx.ptp.correction + tx.entry.count;
          follow.count = rx.entry.count;
          env.checks.check(follow_index >= 0 && env.cpu_out.frames[follow_index].data == gen_frame(cfg, follow), {
                           what, ": Pdelay_Resp_Follow_Up carries the request's correctionField and the turnaround"});
          two_step++;
        end else begin
          one_step++;
        end
      end
    end
  endfunction

  function automatic int good_ptp_frames(int port);
    int count = 0;
    foreach (env.rx_in_mon[port].frames[i]) begin
      fz_bytes_t   data = env.rx_in_mon[port].frames[i].data;
      fz_rx_result rx = rx_model.parse(data, env.rx_in_mon[port].frames[i].error_char, cfg);
      if (rx.is_ptp && rx.drop == DROP_NONE) count++;
    end
    return count;
  endfunction

  task automatic run_test();
    int one_step = 0;
    int two_step = 0;
    harness_setup("tb_peer");
    watchdog_edges = RESET_DRAIN_CYCLES + 1_000_000;
    rx_model = new();
    tx_model = new();
    writer = new(env.host);
    env.use_switch = 1;
    setup_config();
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);

    // responses are event messages, spoiled until the post-reset window ends
    wait_reset_drain();

    for (int k = 0; k < REQUESTS; k++) begin
      for (int p = 0; p < NUM_PORTS; p++)
      env.queue_rx(p, request_frame(p, k), 0, 0, env.edge_count + $urandom_range(0, 50));
      run_edges(REQUEST_GAP);
    end

    // two requests at the minimum gap, with the responses held in the switch, so both two-step
    // records of a port are taken at once
    env.switch_model.generated_delay = HOLD;
    for (int k = REQUESTS; k < REQUESTS + BURST; k += 2) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.queue_rx(p, request_frame(p, k), 0);
        env.queue_rx(p, request_frame(p, k + 1), 0);
      end
      run_edges(REQUEST_GAP);
    end

    // every port two-step, two requests each, all answers leaving together, so many lookups of
    // the peer-delay unit wait at once
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].peer_two_step = 1;
      writer.port(p, cfg.port[p]);
    end
    run_until_idle(20_000);
    for (int k = REQUESTS + BURST; k < REQUESTS + BURST + 2; k++)
      for (int p = 0; p < NUM_PORTS; p++) env.queue_rx(p, request_frame(p, k), 0);
    run_edges(REQUEST_GAP);
    run_until_idle(50_000);
    run_edges(5_000);

    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (env.rx_in_mon[p].frames[i]) begin
        fz_ptp_msg msg = message(env.rx_in_mon[p].frames[i].data, 1);
        if (msg != null && msg.msg_type == MSG_PDELAY_REQ) requests_in[p].push_back(env.rx_in_mon[p].frames[i]);
      end
      env.checks.check(requests_in[p].size() == REQUESTS + BURST + 2, $sformatf(
                       "port %0d: %0d Pdelay_Req entered, %0d sent", p, requests_in[p].size(), REQUESTS + BURST + 2));
      check_port(p, one_step, two_step);
    end
    // a clean run moves no counter but the count of good PTP frames (Receive parsing chapter):
    // no drop, refusal, discard or overflow anywhere
    writer.read_counters(NUM_PORTS);
    env.host.read(REG_IRQ_STATUS, IRQ_TAG);
    run_until_idle(50_000);
    foreach (env.host.done[i]) begin
      fz_axil_done_t access = env.host.done[i];
      int expected = 0;
      // only the end of the post-reset window has raised an interrupt bit: no servo, queue or overflow
      if (!access.op.write && access.op.tag == IRQ_TAG)
        env.checks.check(access.rdata == 32'h0000_0800, $sformatf(
                         "IRQ_STATUS reads %08h, only DRAIN_DONE expected", access.rdata));
      if (access.op.write || access.op.tag < 1000 || access.op.tag == IRQ_TAG) continue;
      if (access.op.tag < 2000 && (access.op.tag - 1000) % 100 == int'(DROP_NONE))
        expected = good_ptp_frames((access.op.tag - 1000) / 100);
      env.checks.check(access.rdata == expected && access.resp == 2'b00, $sformatf(
                       "counter at %04h reads %0d, model %0d", access.op.addr, access.rdata, expected));
    end
    env.checks.check(one_step > 0 && (two_step > 0 || NUM_PORTS == 1), $sformatf(
                     "%0d one-step and %0d two-step answers checked", one_step, two_step));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
