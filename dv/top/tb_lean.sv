`ifndef LEAN_TOP
`define LEAN_TOP tb_lean
`endif

module `LEAN_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  `include "tb_swq_host.svh"

`ifndef LEAN_CASE
  `define LEAN_CASE 1
`endif

  localparam int CASE = `LEAN_CASE;
  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd50;
  localparam int RX_PORT = 0;
  localparam int TX_PORT = 1;
  localparam int MASTER_PORT = 2;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;
  int frames_checked;

  `include "fz_tb_tasks.svh"

  function automatic fz_frame ptp_frame(logic [3:0] msg_type, int seq_number, fz_enc_e enc,
                                        int vlans = 0);
    fz_frame frame = new();
    frame.enc = enc;
    frame.vlans = vlans;
    frame.dst_mac = 48'h011B_1900_0000;
    frame.src_mac = 48'h0200_0000_1100 | seq_number;
    frame.ipv6_trailer = enc == ENC_IPV6 && fz_is_event(msg_type);
    frame.ptp = new(msg_type);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = 64'h0050_C2FF_FE00_0300;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(seq_number);
    frame.ptp.transport_specific = (enc == ENC_IPV4) ? 4'd1 : 4'd0;
    frame.ptp.correction = 64'($urandom);
    frame.udp_dst = fz_is_event(msg_type) ? 16'd319 : 16'd320;
    frame.udp_src = frame.udp_dst;
    return frame;
  endfunction

  function automatic void base_config();
    common_config();
    random_latencies(0, 1 << 22);
    map_time_base(TB, DOMAIN);
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].sw_timestamps = 1;
  endfunction

  task automatic start(string name);
    start_block(name);
    env.cpu_out.ready_percent = 100;
    env.checks.check(!USE_TC && !USE_P2P && !USE_IPV6, $sformatf(
                     "built without the options (USE_TC %0d, USE_P2P %0d, USE_IPV6 %0d)",
                     USE_TC,
                     USE_P2P,
                     USE_IPV6
                     ));
  endtask

  // frames from first_edge on both sides of every port: the output is the input unchanged, 12 cycles later
  function automatic void check_untouched(longint unsigned first_edge, string what);
    for (int p = 0; p < NUM_PORTS; p++) begin
      check_side_untouched(env.rx_in_mon[p], env.mac_rx_mon[p], first_edge, $sformatf(
                           "into port %0d left the receive side", p), what);
      check_side_untouched(env.tx_in_mon[p], env.pcs_tx_mon[p], first_edge, $sformatf(
                           "out of port %0d left the transmit side", p), what);
    end
  endfunction

  function automatic void check_side_untouched(fz_xgmii_mon entering, fz_xgmii_mon leaving,
                                               longint unsigned first_edge, string side,
                                               string what);
    int out_index = 0;
    foreach (entering.frames[i]) begin
      fz_xgmii_frame arrived = entering.frames[i];
      if (arrived.start_cycle < first_edge) continue;
      while (out_index < leaving.frames.size() && leaving.frames[out_index].start_cycle < arrived.start_cycle)
      out_index++;
      env.checks.check(
          out_index < leaving.frames.size() && leaving.frames[out_index].data == arrived.data &&
              leaving.frames[out_index].start_cycle == arrived.start_cycle + SHIM_LATENCY,
          $sformatf("%s: frame %0d %s untouched", what, i, side));
      frames_checked++;
    end
  endfunction

  // the first record not yet taken that holds the frame, its words against the model
  function automatic int match_record(const ref fz_bytes_t body, const ref logic [31:0] meta[SWQ_META_WORDS],
                                      ref bit taken[int], input string what);
    int found = find_record(body, taken);
    env.checks.check(found >= 0, $sformatf("%s reached software untouched", what));
    if (found >= 0)
      foreach (meta[w])
      env.checks.check(
          records[found].meta[w] == meta[w], $sformatf(
          "%s record word %0d reads %08h, model %08h", what, w, records[found].meta[w], meta[w]));
    return found;
  endfunction

  // a PTP frame trapped on the receive port, its record from the receive model
  function automatic int match_trapped(fz_xgmii_frame arrived, ref bit taken[int],
                                       input string what);
    fz_bytes_t data = arrived.data;
    fz_bytes_t body = strip_fcs(data);
    fz_rx_result rx = rx_model.predict(RX_PORT, data, 0, cfg, arrived.capture, 0);
    logic [31:0] meta[SWQ_META_WORDS];
    swq_meta(body, RX_PORT, 1, rx.tb, rx.ptp.msg_type, rx.insert, rx.entry, meta);
    return match_record(body, meta, taken, what);
  endfunction

  function automatic void push_frame(fz_xgmii_gen generator, fz_frame frame, int gap);
    fz_xgmii_frame word_frame = new();
    word_frame.data = frame.build_with_fcs();
    word_frame.gap_request = gap;
    generator.push(word_frame);
  endfunction

  // every counter against the values given, zero elsewhere
  task automatic check_counters(int port_expected[int], int global_expected[int], string what);
    read_all_counters();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < PORT_COUNTERS; k++) begin
        int model = port_expected.exists(100 * p + k) ? port_expected[100*p+k] : 0;
        env.checks.check(
            counter_value(p, k) === 32'(model), $sformatf(
            "%s: port %0d counter %0d reads %0d, model %0d", what, p, k, counter_value(p, k), model
            ));
      end
    for (int k = 0; k < GLOBAL_COUNTERS; k++) begin
      int model = global_expected.exists(k) ? global_expected[k] : 0;
      env.checks.check(
          global_value(k) === 32'(model), $sformatf(
          "%s: global counter %0d reads %0d, model %0d", what, k, global_value(k), model));
    end
  endtask

  // drop counters from the receive model of every frame that entered
  function automatic void model_drops(ref int port_expected[int]);
    for (int p = 0; p < NUM_PORTS; p++)
    foreach (env.rx_in_mon[p].frames[i]) begin
      fz_bytes_t   data = env.rx_in_mon[p].frames[i].data;
      fz_rx_result result = rx_model.parse(data, env.rx_in_mon[p].frames[i].error_char, cfg);
      if (result.is_ptp) begin
        int key = 100 * p + int'(result.drop);
        port_expected[key] = port_expected.exists(key) ? port_expected[key] + 1 : 1;
      end
    end
  endfunction

  // software transmit buffer: one frame out of a port
  task automatic software_send(int port, fz_bytes_t data);
    for (int k = 0; k < (data.size() + 3) / 4; k++) begin
      logic [31:0] word = 0;
      for (int b = 0; b < 4; b++) if (4 * k + b < data.size()) word[8*b+:8] = data[4*k+b];
      env.host.write(16'(16'h8000 + 4 * k), word);
    end
    env.host.write(16'h0100, {13'd0, 3'(port), 3'd0, 1'b0, 2'd0, 10'(data.size())});
    run_until_idle(5_000);
    run_edges(2_000);
  endtask

  // UDP/IPv6 PTP frames are not PTP without USE_IPV6

  task automatic case_ipv6();
    int port_expected[int];
    int global_expected[int];
    bit taken[int];
    longint unsigned first_edge;
    logic [31:0] value;
    base_config();
    cfg.ctx[RX_PORT][TB].role = ROLE_SLAVE;
    cfg.ctx[RX_PORT][TB].parent = {64'h0050_C2FF_FE00_0300, 16'd1};
    cfg.ctx[RX_PORT][TB].sync_interval = 200_000;
    cfg.ctx[MASTER_PORT][TB].two_step = 1;
    cfg.ctx[MASTER_PORT][TB].sync_interval = 50_000;
    cfg.ctx[MASTER_PORT][TB].sync_phase = 5_000;
    cfg.port[MASTER_PORT].template_hdr.encap = ENCAP_IPV6;
    cfg.port[MASTER_PORT].template_hdr.ipv6_src = 128'hFE80_0000_0000_0000_0000_0000_00AA_BB02;
    // the master starts after the post-reset drain window, which would spoil its Syncs
    cfg.ctx[MASTER_PORT][TB].role = ROLE_DISABLED;
    configure_and_wait_drain();
    cfg.ctx[MASTER_PORT][TB].role = ROLE_MASTER;
    env.host.write(ctx_reg(MASTER_PORT, TB, 16'h00), ROLE_MASTER);

    // the IPv6 template registers read zero
    env.host.write(port_reg(MASTER_PORT, 16'h48), 32'hFE80_1234);
    env.host.write(port_reg(MASTER_PORT, 16'h58), 32'hFF0E_5678);
    env.host.write(port_reg(MASTER_PORT, 16'h68), 32'hFF02_9ABC);
    run_until_idle(2_000);
    for (int k = 0; k < 3; k++) begin
      read_register(port_reg(MASTER_PORT, 16'h48 + 16'(16 * k)), value);
      env.checks.check(value == 0, $sformatf("TPL_IPV6 group %0d reads 0x%08h", k, value));
    end

    // IPv6 event and general messages on both sides of a port with software timestamps and a slave context
    first_edge = env.edge_count;
    env.cpu_in.valid_percent = 100;
    for (int k = 0; k < 3; k++) begin
      fz_frame sync = ptp_frame(MSG_SYNC, 10 + k, ENC_IPV6, k);
      fz_frame follow_up = ptp_frame(MSG_FOLLOW_UP, 10 + k, ENC_IPV6, k);
      fz_frame request = ptp_frame(MSG_DELAY_REQ, 20 + k, ENC_IPV6, k);
      sync.ptp.set_two_step(1);
      push_frame(env.rx_gen[RX_PORT], sync, 100);
      push_frame(env.rx_gen[RX_PORT], follow_up, 100);
      push_frame(env.tx_gen[TX_PORT], request, 100);
    end
    run_until_idle(20_000);
    run_edges(60_000);
    check_untouched(first_edge, "IPv6");

    // the switch traps them as PTP, the block hands them to software as frames of no protocol
    service_queue();
    foreach (env.rx_in_mon[RX_PORT].frames[i]) begin
      fz_xgmii_frame arrived = env.rx_in_mon[RX_PORT].frames[i];
      fz_bytes_t body = strip_fcs(arrived.data);
      logic [31:0] meta[SWQ_META_WORDS];
      fz_ts_entry_t none = '0;
      if (arrived.start_cycle < first_edge) continue;
      swq_meta(body, RX_PORT, 0, -1, 0, 0, none, meta);
      void'(match_record(body, meta, taken, $sformatf("IPv6 frame %0d", i)));
    end
    env.checks.check(records.size() == 6, $sformatf(
                     "%0d software records, 6 expected", records.size()));

    // no software transmit timestamp for the IPv6 Delay_Req
    read_register(REG_SW_TS, value);
    env.checks.check(value == 0, $sformatf("no software transmit timestamp (SW_TS_0 0x%08h)", value
                     ));

    // the master's IPv6 template builds Ethernet Syncs and Follow_Ups
    begin
      int syncs = 0;
      foreach (env.pcs_tx_mon[MASTER_PORT].frames[i]) begin
        fz_xgmii_frame sync = env.pcs_tx_mon[MASTER_PORT].frames[i];
        fz_drain_t drain = '0;
        fz_tx_result predicted = tx_model.predict(
            MASTER_PORT, sync.data, 0, cfg, sync.capture, drain
        );
        fz_gen_desc_t desc;
        fz_bytes_t expected;
        bit found = 0;
        if (!predicted.parsed.is_ptp || predicted.parsed.ptp.msg_type != 4'h0) continue;
        syncs++;
        env.checks.check(predicted.parsed.encap == ENCAP_L2,
                         "Sync from an IPv6 template is Ethernet");
        desc = follow_up_desc(MASTER_PORT, TB, predicted);
        expected = gen_frame(cfg, desc);
        foreach (env.cpu_out.frames[j])
        if (env.cpu_out.frames[j].port == MASTER_PORT && env.cpu_out.frames[j].data == expected)
          found = 1;
        env.checks.check(found, $sformatf(
                         "Follow_Up of Sync %0d is the model's Ethernet frame", desc.sequence_id));
      end
      env.checks.check(syncs != 0, $sformatf("%0d Syncs left the master port", syncs));
    end

    model_drops(port_expected);
    check_counters(port_expected, global_expected, "IPv6");
  endtask

  // a time base programmed transparent stays opaque without USE_TC

  task automatic case_tc();
    int port_expected[int];
    int global_expected[int];
    longint unsigned first_edge;
    logic [31:0] value;
    int copies = 0;
    base_config();
    // software timestamps on the ingress port only, so the copies fill no record queue
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].sw_timestamps = p == RX_PORT;
    configure_and_wait_drain();
    env.host.write(REG_DRAIN_CYCLES, 32'd100_000);
    env.host.write(tb_reg(TB, 16'h04), 32'(TC_E2E));
    run_until_idle(2_000);
    run_edges(20);
    read_register(tb_reg(TB, 16'h04), value);
    env.checks.check(value == 0, $sformatf("TB_TC_MODE reads %0d after a write of E2E", value));
    read_register(REG_DRAIN_STATUS, value);
    env.checks.check(value == 0, $sformatf("no drain window started (DRAIN_STATUS 0x%08h)", value));

    // Sync and Delay_Req forwarded by the switch as in a transparent domain
    env.switch_model.flood_domain[DOMAIN] = 1;
    first_edge = env.edge_count;
    for (int k = 0; k < 6; k++) begin
      fz_frame frame = ptp_frame(
          k % 2 ? MSG_DELAY_REQ : MSG_SYNC, 30 + k, fz_enc_e'(k % 2 ? ENC_IPV4 : ENC_L2), k % 3
      );
      push_frame(env.rx_gen[RX_PORT], frame, 200);
    end
    run_until_idle(20_000);
    run_edges(3_000);
    check_untouched(first_edge, "transparent");
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == RX_PORT) continue;
      foreach (env.pcs_tx_mon[q].frames[i])
      if (env.pcs_tx_mon[q].frames[i].start_cycle >= first_edge) copies++;
    end
    env.checks.check(copies == 6 * (NUM_PORTS - 1), $sformatf("%0d copies forwarded", copies));

    // the model makes no edit, and flooded frames are not trapped, so software sees none of them
    service_queue();
    foreach (env.rx_in_mon[RX_PORT].frames[i]) begin
      fz_xgmii_frame arrived = env.rx_in_mon[RX_PORT].frames[i];
      fz_bytes_t data = arrived.data;
      fz_rx_result rx;
      if (arrived.start_cycle < first_edge) continue;
      rx = rx_model.predict(RX_PORT, data, 0, cfg, arrived.capture, 0);
      env.checks.check(!rx.edited, "model makes no transparent edit");
    end
    env.checks.check(records.size() == 0, $sformatf(
                     "%0d software records for flooded frames", records.size()));

    // the same frames trapped instead: a record with tc_edit 0 and the count at capture
    env.switch_model.flood_domain[DOMAIN] = 0;
    first_edge = env.edge_count;
    records.delete();
    for (int k = 0; k < 4; k++) begin
      fz_frame frame = ptp_frame(k % 2 ? MSG_DELAY_REQ : MSG_SYNC, 40 + k, ENC_L2, k % 3);
      push_frame(env.rx_gen[RX_PORT], frame, 200);
    end
    run_until_idle(20_000);
    run_edges(1_000);
    service_queue();
    begin
      bit taken[int];
      int stamped = 0;
      foreach (env.rx_in_mon[RX_PORT].frames[i]) begin
        fz_xgmii_frame arrived = env.rx_in_mon[RX_PORT].frames[i];
        int found;
        if (arrived.start_cycle < first_edge) continue;
        found = match_trapped(arrived, taken, $sformatf("trapped frame %0d", i));
        if (found < 0) continue;
        if (records[found].meta[0][24]) stamped++;
        env.checks.check(records[found].meta[0][25] == 1'b0, "store entry has tc_edit 0");
      end
      env.checks.check(stamped == 4, $sformatf("%0d of 4 records carry a receive timestamp", stamped
                       ));
    end

    model_drops(port_expected);
    check_counters(port_expected, global_expected, "transparent");
  endtask

  // peer-delay messages and registers without USE_P2P

  task automatic case_p2p();
    int port_expected[int];
    int global_expected[int];
    longint unsigned first_edge;
    logic [31:0] value;
    int cpu_first;
    bit taken[int];
    base_config();
    cfg.port[RX_PORT].pdelay_interval = 32'd1_000;
    configure_and_wait_drain();

    // PORT_CTRL bits 2 and 3 read zero, the interval and the peer template keep their storage
    env.host.write(port_reg(RX_PORT, 16'h00), 32'h0000_000F);
    env.host.write(port_reg(RX_PORT, 16'h04), 32'd2_000);
    env.host.write(port_reg(RX_PORT, 16'h34), 32'h0000_0180);
    env.host.write(port_reg(RX_PORT, 16'h38), 32'hC200_0077);
    env.host.write(port_reg(RX_PORT, 16'h44), 32'hE000_0077);
    run_until_idle(2_000);
    read_register(port_reg(RX_PORT, 16'h00), value);
    env.checks.check(value == 32'h3, $sformatf("PORT_CTRL reads 0x%08h after a write of 0xF", value
                     ));
    read_register(port_reg(RX_PORT, 16'h04), value);
    env.checks.check(value == 32'd2_000, $sformatf("PORT_PDELAY_INTERVAL keeps %0d", value));
    read_register(port_reg(RX_PORT, 16'h38), value);
    env.checks.check(value == 32'hC200_0077, $sformatf("TPL_PEER_MAC_LO keeps 0x%08h", value));
    read_register(port_reg(RX_PORT, 16'h44), value);
    env.checks.check(value == 32'hE000_0077, $sformatf("TPL_IPV4_PEER keeps 0x%08h", value));
    read_register(REG_BUILD, value);
    env.checks.check(value == {12'd0, 4'd4, 5'd0, 3'b000, 8'(NUM_PORTS)}, $sformatf(
                     "BUILD reads 0x%08h", value));

    // peer-delay messages in, with the port's peer delay written on: no response, no link delay
    cpu_first  = env.cpu_out.frames.size();
    first_edge = env.edge_count;
    for (int k = 0; k < 3; k++) begin
      fz_frame frame = ptp_frame(
          k == 0 ? MSG_PDELAY_REQ : (k == 1 ? MSG_PDELAY_RESP : MSG_PDELAY_RESP_FU), 60 + k, ENC_L2
      );
      frame.dst_mac = 48'h0180_C200_000E;
      frame.ptp.req_clock_id = cfg.global_cfg.clock_id;
      frame.ptp.req_port_num = 16'(RX_PORT + 1);
      push_frame(env.rx_gen[RX_PORT], frame, 300);
    end
    run_until_idle(20_000);
    run_edges(20_000);
    service_queue();
    foreach (env.rx_in_mon[RX_PORT].frames[i]) begin
      fz_xgmii_frame arrived = env.rx_in_mon[RX_PORT].frames[i];
      if (arrived.start_cycle < first_edge) continue;
      void'(match_trapped(arrived, taken, $sformatf("peer-delay message %0d", i)));
    end
    env.checks.check(env.cpu_out.frames.size() == cpu_first, $sformatf(
                     "%0d frames generated, none expected", env.cpu_out.frames.size() - cpu_first));

    // an own Pdelay_Req sent by software is not own: untouched, timestamped for software
    begin
      fz_frame request = ptp_frame(MSG_PDELAY_REQ, 70, ENC_L2);
      fz_bytes_t data;
      int tx_first = env.pcs_tx_mon[TX_PORT].frames.size();
      int first = env.host.done.size();
      request.dst_mac = 48'h0180_C200_000E;
      request.ptp.clock_id = cfg.global_cfg.clock_id;
      request.ptp.port_num = 16'(TX_PORT + 1);
      data = request.build();
      software_send(TX_PORT, data);
      env.checks.check(env.pcs_tx_mon[TX_PORT].frames.size() == tx_first + 1,
                       "own Pdelay_Req left once");
      if (env.pcs_tx_mon[TX_PORT].frames.size() > tx_first) begin
        fz_xgmii_frame seen = env.pcs_tx_mon[TX_PORT].frames[tx_first];
        fz_bytes_t sent = data;
        fz_drain_t drain = '0;
        fz_tx_result tx;
        append_fcs(sent);
        tx = tx_model.predict(TX_PORT, sent, 0, cfg, seen.capture, drain);
        env.checks.check(seen.data == sent && !tx.own && tx.insert && tx.consumer == CONS_SW,
                         "own Pdelay_Req leaves untouched and is timestamped for software");
        first = env.host.done.size();
        for (int i = 0; i < SW_TS_WORDS; i++) env.host.read(sw_ts_reg(i), 6000 + i);
        run_until_idle(5_000);
        begin
          logic [31:0] words[SW_TS_WORDS];
          sw_ts_record(TX_PORT, tx, words);
          for (int i = 0; i < SW_TS_WORDS; i++)
          env.checks.check(env.host.done[first+i].rdata == words[i], $sformatf(
                           "software timestamp word %0d reads %08h, model %08h",
                           i,
                           env.host.done[first+i].rdata,
                           words[i]
                           ));
        end
      end
    end

    model_drops(port_expected);
    check_counters(port_expected, global_expected, "peer delay");
  endtask

  task automatic run_test();
    case (CASE)
      1: begin
        start("tb_lean_ipv6");
        case_ipv6();
      end
      2: begin
        start("tb_lean_tc");
        case_tc();
      end
      3: begin
        start("tb_lean_p2p");
        case_p2p();
      end
      default: $fatal(1, "tb_lean: no case %0d", CASE);
    endcase
    env.checks.check(frames_checked != 0 || CASE == 3, $sformatf(
                     "%0d frames checked untouched", frames_checked));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
