module tb_peer_copies;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  `include "tb_swq_host.svh"

  localparam int PORT = 1;
  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd30;
  localparam int PDELAY_INTERVAL = 6_000;
  localparam int TURNAROUND = 300;
  localparam logic [63:0] PEER_CLOCK = 64'h0050_C2FF_FE77_9900;
  localparam logic [15:0] PEER_PORT = 16'd3;
  localparam logic [15:0] TLV_REQUEST = 16'h4A00;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;
  fz_peer_requester_model requesters[NUM_PORTS];

  `include "fz_tb_tasks.svh"
  `include "fz_tb_peer.svh"

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | p;
      cfg.port[p].pdelay_interval = PDELAY_INTERVAL;
      cfg.port[p].peer_two_step = 1;
      cfg.port[p].rate_period = 0;
    end
  endfunction

  // a peer-delay message of the peer, with an organization extension TLV of tlv octets when not zero
  function automatic fz_frame peer_frame(logic [3:0] msg_type, logic [15:0] seq_number, int tlv);
    fz_frame frame = new();
    frame.enc = ENC_IPV4;
    frame.dst_mac = 48'h0180_C200_000E;
    frame.src_mac = 48'h0200_0099_0001;
    frame.ptp = new(msg_type);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = PEER_CLOCK;
    frame.ptp.port_num = PEER_PORT;
    frame.ptp.sequence_id = seq_number;
    frame.ptp.transport_specific = 4'd1;
    frame.ptp.log_interval = 8'h7F;
    frame.udp_dst = fz_is_event(msg_type) ? 16'd319 : 16'd320;
    frame.udp_src = frame.udp_dst;
    if (tlv > 0) frame.ptp.add_org_tlv(tlv);
    return frame;
  endfunction

  function automatic fz_ptp_msg message(fz_bytes_t data, bit with_fcs);
    fz_parsed parsed;
    if (with_fcs) repeat (4) void'(data.pop_back());
    parsed = parse_frame(data);
    return parsed.is_ptp ? parsed.ptp : null;
  endfunction

  function automatic int find_generated(logic [3:0] msg_type, logic [15:0] seq_number);
    foreach (env.cpu_out.frames[i]) begin
      fz_ptp_msg msg = message(env.cpu_out.frames[i].data, 0);
      if (env.cpu_out.frames[i].port == PORT && msg != null && msg.msg_type == msg_type &&
          msg.sequence_id == seq_number)
        return i;
    end
    return -1;
  endfunction

  function automatic int find_sent(logic [3:0] msg_type, logic [15:0] seq_number);
    foreach (env.pcs_tx_mon[PORT].frames[i]) begin
      fz_ptp_msg msg = message(env.pcs_tx_mon[PORT].frames[i].data, 1);
      if (msg != null && msg.msg_type == msg_type && msg.sequence_id == seq_number) return i;
    end
    return -1;
  endfunction

  // the copy of a received frame in the software queue, or its absence when it carries no TLV
  function automatic void check_copy(fz_xgmii_frame arrived, bit expected, ref bit taken[int], input string what);
    fz_bytes_t data = arrived.data;
    fz_rx_result rx = rx_model.predict(PORT, data, 0, cfg, arrived.capture, 0);
    fz_bytes_t body = strip_fcs(arrived.data);
    logic [31:0] meta[SWQ_META_WORDS];
    int found = find_record(body, taken, PORT);
    if (!expected) begin
      env.checks.check(found < 0, {what, " without TLVs stays out of the software queue"});
      return;
    end
    env.checks.check(found >= 0, {what, " with a TLV reached software byte for byte"});
    if (found < 0) return;
    swq_meta(body, PORT, 1, TB, rx.ptp.msg_type, rx.insert, rx.entry, meta);
    meta[0][19] = 1'b1;
    foreach (meta[w])
    env.checks.check(records[found].meta[w] == meta[w], $sformatf(
                     "%s copy: record word %0d reads %08h, model %08h", what, w, records[found].meta[w], meta[w]));
  endfunction

  // the responder's two-step answer to a received Pdelay_Req
  function automatic void check_answer(fz_xgmii_frame request, string what);
    fz_bytes_t data = request.data;
    fz_rx_result rx = rx_model.predict(PORT, data, 0, cfg, request.capture, 0);
    fz_gen_desc_t desc = '0;
    fz_gen_desc_t follow;
    int resp_index = find_generated(MSG_PDELAY_RESP, rx.ptp.sequence_id);
    int resp_sent = find_sent(MSG_PDELAY_RESP, rx.ptp.sequence_id);
    int follow_index = find_generated(MSG_PDELAY_RESP_FU, rx.ptp.sequence_id);
    fz_tx_result tx;
    env.checks.check(rx.insert, {what, ": Pdelay_Req inserted for the responder"});
    desc.kind = GEN_PDELAY_RESP;
    desc.port = fz_port_t'(PORT);
    desc.tb = fz_tb_t'(TB);
    desc.sequence_id = rx.ptp.sequence_id;
    desc.two_step = 1;
    desc.log_interval = 8'h7F;
    desc.requesting = {rx.ptp.clock_id, rx.ptp.port_num};
    env.checks.check(resp_index >= 0 && resp_sent >= 0 && follow_index >= 0, {
                     what, ": Pdelay_Resp generated and sent, and its follow-up generated"});
    if (resp_index < 0 || resp_sent < 0 || follow_index < 0) return;
    env.checks.check(env.cpu_out.frames[resp_index].data == gen_frame(cfg, desc), {
                     what, ": Pdelay_Resp equals the descriptor's frame"});
    tx = tx_model.predict(PORT, env.tx_in_mon[PORT].frames[resp_sent].data, 0, cfg,
                          env.pcs_tx_mon[PORT].frames[resp_sent].capture, '0);
    env.checks.check(tx.insert && tx.consumer == CONS_P2P, {what, ": Pdelay_Resp inserted for peer delay"});
    follow = desc;
    follow.kind = GEN_PDELAY_RESP_FU;
    follow.two_step = 0;
    follow.correction = rx.ptp.correction + tx.entry.count;
    follow.count = rx.entry.count;
    env.checks.check(env.cpu_out.frames[follow_index].data == gen_frame(cfg, follow), {
                     what, ": Pdelay_Resp_Follow_Up carries the request's correctionField and the turnaround"});
  endfunction

  task automatic run_test();
    fz_frame with_tlv;
    fz_frame plain;
    int own_index;
    int own_first;
    int rx_first;
    fz_xgmii_frame own_request;
    fz_ptp_msg own_msg;
    fz_tx_result own_tx;
    bit taken[int];
    int model_counts[8];
    logic [31:0] status;
    logic [31:0] delay_low;
    logic [31:0] expected_status;
    start_block("tb_peer_copies");
    watchdog_edges = RESET_DRAIN_CYCLES + 200_000;
    setup_config();
    foreach (requesters[p]) requesters[p] = new({cfg.global_cfg.clock_id, 16'(p + 1)});
    configure_and_wait_drain();

    // the requester's first launch comes one interval after peer delay is enabled
    own_first = env.pcs_tx_mon[PORT].frames.size();
    rx_first = env.rx_in_mon[PORT].frames.size();
    cfg.port[PORT].peer_enable = 1;
    writer.port(PORT, cfg.port[PORT]);
    run_until_idle(5_000);

    // the peer's requests, one with a TLV and one without
    with_tlv = peer_frame(MSG_PDELAY_REQ, TLV_REQUEST, 12);
    with_tlv.ptp.correction = 64'sd1_234_567;
    plain = peer_frame(MSG_PDELAY_REQ, TLV_REQUEST + 16'd1, 0);
    plain.ptp.correction = -64'sd70_000;
    env.queue_rx(PORT, with_tlv.build_with_fcs(), 0);
    env.queue_rx(PORT, plain.build_with_fcs(), 0, 0, env.edge_count + 1_500);

    // the peer answers the block's own Pdelay_Req two-step, response and follow-up with TLVs
    own_index = -1;
    while (own_index < 0 && env.edge_count < watchdog_edges - 20_000) begin
      run_edges(1);
      for (int i = own_first; i < env.pcs_tx_mon[PORT].frames.size(); i++) begin
        fz_ptp_msg msg = message(env.pcs_tx_mon[PORT].frames[i].data, 1);
        if (msg != null && msg.msg_type == MSG_PDELAY_REQ) own_index = i;
      end
    end
    env.checks.check(own_index >= 0, "own Pdelay_Req sent");
    if (own_index >= 0) begin
      fz_frame response;
      fz_frame follow_up;
      own_request = env.pcs_tx_mon[PORT].frames[own_index];
      own_msg = message(own_request.data, 1);
      response = peer_frame(MSG_PDELAY_RESP, own_msg.sequence_id, 8);
      response.ptp.set_two_step(1);
      response.ptp.req_clock_id = own_msg.clock_id;
      response.ptp.req_port_num = own_msg.port_num;
      response.ptp.ts_sec = 48'd77;
      response.ptp.ts_ns = 32'd999_999_500;
      follow_up = peer_frame(MSG_PDELAY_RESP_FU, own_msg.sequence_id, 20);
      follow_up.ptp.req_clock_id = own_msg.clock_id;
      follow_up.ptp.req_port_num = own_msg.port_num;
      follow_up.ptp.ts_sec = 48'd78;
      follow_up.ptp.ts_ns = 32'(TURNAROUND * 3 - 500);
      follow_up.ptp.correction = 64'sd40_000;
      env.queue_rx(PORT, response.build_with_fcs(), 0, 0, own_request.start_cycle + TURNAROUND);
      env.queue_rx(PORT, follow_up.build_with_fcs(), 40);
    end
    run_edges(2_000);
    read_now(port_reg(PORT, PORT_PEER_STATUS), status);
    read_now(port_reg(PORT, PORT_LINK_DELAY), delay_low);
    service_queue();
    stop_requesters_and_read_counters();

    // the models see the port as its frames saw it
    cfg.port[PORT].peer_enable = 1;

    // requester model: every own Pdelay_Req launched, its t1, and the peer's answers in arrival order
    for (int i = own_first; i < env.pcs_tx_mon[PORT].frames.size(); i++) begin
      fz_ptp_msg msg = message(env.pcs_tx_mon[PORT].frames[i].data, 1);
      if (msg == null || msg.msg_type != MSG_PDELAY_REQ) continue;
      own_tx = tx_model.predict(PORT, env.tx_in_mon[PORT].frames[i].data, 0, cfg,
                                env.pcs_tx_mon[PORT].frames[i].capture, '0);
      env.checks.check(own_tx.insert && own_tx.consumer == CONS_P2P, $sformatf(
                       "own Pdelay_Req %0d inserted for peer delay", msg.sequence_id));
      requesters[PORT].on_launch(msg.sequence_id);
      requesters[PORT].on_t1(msg.sequence_id, own_tx.insert, own_tx.entry.count);
      if (i != own_index) continue;
      for (int k = rx_first; k < env.rx_in_mon[PORT].frames.size(); k++) begin
        fz_xgmii_frame arrived = env.rx_in_mon[PORT].frames[k];
        fz_bytes_t data = arrived.data;
        fz_rx_result rx = rx_model.predict(PORT, data, 0, cfg, arrived.capture, 0);
        if (rx.ptp.msg_type == MSG_PDELAY_RESP)
          void'(requesters[PORT].on_resp(rx.ptp, rx.tb, rx.insert, rx.entry.count));
        if (rx.ptp.msg_type == MSG_PDELAY_RESP_FU) void'(requesters[PORT].on_follow_up(rx.ptp, rx.tb));
      end
    end
    env.checks.check(requesters[PORT].results == 1, $sformatf(
                     "requester model computed %0d link delays from the answers with TLVs", requesters[PORT].results));
    expected_status = {
      requesters[PORT].link_delay[39:32],
      8'd0,
      8'(requesters[PORT].results),
      6'd0,
      requesters[PORT].link_saturated,
      requesters[PORT].link_valid
    };
    env.checks.check(status == expected_status && delay_low == requesters[PORT].link_delay[31:0], $sformatf(
                     "PORT_PEER_STATUS %08h and PORT_LINK_DELAY %08h, model %08h and %08h",
                     status,
                     delay_low,
                     expected_status,
                     requesters[PORT].link_delay[31:0]
                     ));
    check_peer_discards(PORT, model_counts);

    // the responder answers both requests, and every peer message with a TLV has its copy
    for (int k = rx_first; k < env.rx_in_mon[PORT].frames.size(); k++) begin
      fz_xgmii_frame arrived = env.rx_in_mon[PORT].frames[k];
      fz_ptp_msg msg = message(arrived.data, 1);
      string what;
      if (msg == null) continue;
      what = $sformatf("peer message type %0h sequenceId %0h", msg.msg_type, msg.sequence_id);
      if (msg.msg_type == MSG_PDELAY_REQ) check_answer(arrived, what);
      check_copy(arrived, msg.msg_type != MSG_PDELAY_REQ || msg.sequence_id == TLV_REQUEST, taken, what);
    end
    env.checks.check(records.size() == 3, $sformatf(
                     "%0d records in the software queue, 3 copies expected", records.size()));
    env.checks.note($sformatf(
                    "link delay %0d (2^-16 ns) from answers with TLVs, %0d copies read",
                    $signed(
                        requesters[PORT].link_delay
                    ),
                    records.size()
                    ));
    env.close(outdir);
    env.checks.finish();
  endtask

  // register reads that do not wait for the inputs
  task automatic read_now(logic [15:0] address, output logic [31:0] value);
    int first = env.host.done.size();
    env.host.read(address, 7000);
    while (!env.host.idle()) run_edges(1);
    value = env.host.done[first].rdata;
  endtask

  initial run_test();

endmodule
