`ifndef PROTO_TOP
`define PROTO_TOP tb_proto
`endif

module `PROTO_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

`ifndef PROTO_CASE
  `define PROTO_CASE 1
`endif

  localparam int CASE = `PROTO_CASE;
  localparam logic [7:0] DOMAIN_BASE = 8'd50;
  localparam logic [15:0] REG_SWTX_SEND = 16'h0100;
  // the switch sends a frame from the CPU port at most one maximum-size frame late
  localparam int SWITCH_HOLD = 385;
  localparam int BANK_DEPTH = 64;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;

  `include "fz_tb_tasks.svh"
  `include "tb_irq.svh"
  `include "tb_swq_host.svh"

  // common set-up

  function automatic void base_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].map_valid = 1;
      cfg.tb[t].domain = DOMAIN_BASE + 8'(t);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | 48'(p);
      for (int t = 0; t < NUM_DOMAINS; t++) cfg.ctx[p][t].sync_phase = 32'h7FFF_FFFF;
    end
  endfunction

  function automatic fz_frame ptp_frame(logic [3:0] msg_type, logic [7:0] domain, int seq_number,
                                        logic [63:0] clock_id);
    fz_frame frame = new();
    frame.enc = ENC_L2;
    frame.src_mac = 48'h0200_0000_0F00 | 48'(clock_id[7:0]);
    frame.dst_mac = msg_type inside {4'h2, 4'h3, 4'hA} ? 48'h0180_C200_000E : 48'h011B_1900_0000;
    frame.ptp = new(msg_type);
    frame.ptp.domain = domain;
    frame.ptp.clock_id = clock_id;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(seq_number);
    frame.ptp.log_interval = 8'h7F;
    frame.ptp.correction = 64'($urandom_range(0, 1 << 20));
    return frame;
  endfunction

  function automatic string message_name(logic [3:0] msg_type);
    case (msg_type)
      4'h0: return "Sync";
      4'h1: return "Delay_Req";
      4'h2: return "Pdelay_Req";
      4'h3: return "Pdelay_Resp";
      4'h8: return "Follow_Up";
      4'h9: return "Delay_Resp";
      4'hA: return "Pdelay_Resp_Follow_Up";
      default: return $sformatf("type %0h", msg_type);
    endcase
  endfunction

  function automatic string ptp_name(logic [3:0] msg_type, int port, logic [7:0] domain,
                                     int seq_number);
    return $sformatf("%s port %0d domain %0d seq %0d", message_name(msg_type), port, domain,
                     seq_number);
  endfunction

  function automatic int kind_of(logic [3:0] msg_type);
    case (msg_type)
      4'h0: return GEN_SYNC;
      4'h1: return GEN_DELAY_REQ;
      4'h2: return GEN_PDELAY_REQ;
      4'h3: return GEN_PDELAY_RESP;
      4'h8: return GEN_FOLLOW_UP;
      4'h9: return GEN_DELAY_RESP;
      4'hA: return GEN_PDELAY_RESP_FU;
      default: return -1;
    endcase
  endfunction

  // Follow_Ups of the Syncs that left a port, against the frames on the generated stream; returns the
  // number matched and counts those with a body other than the model's
  function automatic int match_follow_ups(int port, int tb, longint unsigned from_edge,
                                          ref bit used[int], ref int wrong, ref int missing,
                                          input longint unsigned until_edge);
    int matched = 0;
    foreach (env.pcs_tx_mon[port].frames[i]) begin
      fz_xgmii_frame sync = env.pcs_tx_mon[port].frames[i];
      fz_drain_t drain = '0;
      fz_tx_result predicted;
      fz_gen_desc_t desc = '0;
      fz_bytes_t expected;
      bit found = 0;
      if (sync.start_cycle < from_edge || sync.start_cycle > until_edge) continue;
      predicted = tx_model.predict(port, sync.data, 0, cfg, sync.capture, drain);
      if (!predicted.parsed.is_ptp || predicted.parsed.ptp.msg_type != 4'h0 || predicted.parsed.tb != tb)
        continue;
      desc.kind = GEN_FOLLOW_UP;
      desc.port = fz_port_t'(port);
      desc.tb = fz_tb_t'(tb);
      desc.sequence_id = predicted.parsed.ptp.sequence_id;
      desc.log_interval = cfg.ctx[port][tb].log_sync_interval;
      desc.correction = predicted.parsed.ptp.correction;
      desc.timestamp = predicted.egress;
      expected = gen_frame(cfg, desc);
      foreach (env.cpu_out.frames[j]) begin
        fz_bytes_t body = env.cpu_out.frames[j].data;
        fz_parsed  parsed = parse_frame(body);
        if (used.exists(
                j
            ) || env.cpu_out.frames[j].port != port || !parsed.is_ptp ||
                parsed.ptp.msg_type != 4'h8 || parsed.ptp.sequence_id != desc.sequence_id ||
                parsed.ptp.domain != cfg.tb[tb].domain)
          continue;
        used[j] = 1;
        found   = 1;
        if (env.cpu_out.frames[j].data != expected) wrong++;
        break;
      end
      if (found) matched++;
      else missing++;
    end
    return matched;
  endfunction

  // class order of the frame generator on one port

  localparam int ORDER_PORT = 0;
  localparam int REQUEST_PORT = 1;
  localparam logic [63:0] PEER_CLOCK = 64'h0050_C2FF_FE99_0001;
  localparam logic [63:0] SLAVE_CLOCK = 64'h0050_C2FF_FE55_0002;

  fz_bytes_t software_data[2];

  // both software frames, numbered from the source address, into the transmit buffers
  task automatic fill_software_frames(int length, logic [47:0] source);
    foreach (software_data[k]) begin
      push_be(software_data[k], 48'h0200_0000_00EE, 6);
      push_be(software_data[k], 48'(source + k), 6);
      push_be(software_data[k], 16'h88B5, 2);
      while (software_data[k].size() < length) software_data[k].push_back(8'($urandom));
      for (int w = 0; w < length / 4; w++) begin
        logic [31:0] word = 0;
        for (int b = 0; b < 4; b++) word[8*b+:8] = software_data[k][4*w+b];
        env.host.write(16'(16'h8000 + 16'h200 * k + 4 * w), word);
      end
    end
  endtask

  function automatic string frame_name(fz_stream_frame frame);
    fz_bytes_t body = frame.data;
    fz_parsed  parsed = parse_frame(body);
    if (!parsed.is_ptp) begin
      foreach (software_data[k])
      if (frame.data == software_data[k]) return $sformatf("software %0d", k);
      return "unknown frame";
    end
    return ptp_name(parsed.ptp.msg_type, frame.port, parsed.ptp.domain, parsed.ptp.sequence_id);
  endfunction

  function automatic int frame_kind(fz_stream_frame frame);
    fz_bytes_t body = frame.data;
    fz_parsed  parsed = parse_frame(body);
    if (!parsed.is_ptp) return GEN_SOFTWARE;
    return kind_of(parsed.ptp.msg_type);
  endfunction

  task automatic wait_for_frame(string name, longint unsigned limit);
    longint unsigned deadline = env.edge_count + limit;
    bit seen = 0;
    while (!seen && env.edge_count < deadline) begin
      run_edges(1);
      foreach (env.cpu_out.frames[j]) if (frame_name(env.cpu_out.frames[j]) == name) seen = 1;
    end
    env.checks.check(seen, $sformatf("%s left within %0d cycles", name, limit));
  endtask

  task automatic case_order();
    localparam int SYNC_PHASE = 1_500;
    localparam int SYNC_INTERVAL = 2_500;
    localparam int DELAY_REQ_PHASE = 2_400;
    localparam int PDELAY_INTERVAL = 4_500;
    localparam int SOFTWARE_AT = 3_300;
    localparam int RELEASE_AT = 3_600;
    localparam int SOFTWARE_LENGTH = 60;
    localparam int OTHER_CLASS_LIMIT = 64;
    localparam int PEER_SEQ = 700;
    localparam int DELAY_REQ_SEQ = 900;
    logic [7:0] domain[NUM_DOMAINS];
    fz_gen_order_model model = new();
    string expected[$];
    string seen[$];
    string name;
    longint unsigned roles_edge;
    longint unsigned hold_edge;
    longint unsigned release_edge;
    int frames_at_hold;
    int mismatches = 0;
    int syncs = 0;
    int follow_ups = 0;
    int wrong = 0;
    int missing = 0;
    int unknown = 0;
    bit used[int];
    logic [31:0] value;

    base_config();
    foreach (domain[t]) domain[t] = cfg.tb[t].domain;
    cfg.port[ORDER_PORT].peer_two_step   = 1;
    cfg.port[ORDER_PORT].pdelay_interval = PDELAY_INTERVAL;
    for (int t = 0; t < 2; t++) begin
      cfg.ctx[ORDER_PORT][t].two_step = 1;
      cfg.ctx[ORDER_PORT][t].sync_interval = SYNC_INTERVAL;
      cfg.ctx[ORDER_PORT][t].sync_phase = SYNC_PHASE;
    end
    for (int t = 2; t < 4; t++) begin
      cfg.ctx[REQUEST_PORT][t].sync_interval = 1_000_000;
      cfg.ctx[REQUEST_PORT][t].sync_phase = DELAY_REQ_PHASE;
      cfg.ctx[REQUEST_PORT][t].delay_req_interval = 1_000_000;
    end
    configure_and_wait_drain();
    env.switch_model.generated_delay = SWITCH_HOLD;

    // two software frames in the transmit buffers, sent later
    fill_software_frames(SOFTWARE_LENGTH, 48'h0200_0000_3300);

    // peer delay on the port, masters of time bases 0 and 1 on it, slaves of 2 and 3 on the next port
    cfg.port[ORDER_PORT].peer_enable = 1;
    env.host.write(port_reg(ORDER_PORT, 16'h00), {28'd0, 1'b1, 1'b1, 1'b0, 1'b1});
    for (int t = 0; t < 2; t++) begin
      cfg.ctx[ORDER_PORT][t].role = ROLE_MASTER;
      env.host.write(ctx_reg(ORDER_PORT, t, 16'h00), ROLE_MASTER);
    end
    for (int t = 2; t < 4; t++) begin
      cfg.ctx[REQUEST_PORT][t].role = ROLE_SLAVE;
      env.host.write(ctx_reg(REQUEST_PORT, t, 16'h00), ROLE_SLAVE);
    end
    run_until_idle(5_000);
    roles_edge = env.edge_count;

    // the first Syncs leave, then a two-step Pdelay_Resp; the switch holds each for SWITCH_HOLD cycles
    wait_for_frame(ptp_name(4'h0, ORDER_PORT, domain[1], 0), SYNC_PHASE + 1_000);
    begin
      fz_frame request = ptp_frame(4'h2, domain[0], PEER_SEQ, PEER_CLOCK);
      env.queue_rx(ORDER_PORT, request.build_with_fcs(), 0, 0, env.edge_count + 1);
    end
    wait_for_frame(ptp_name(4'h3, ORDER_PORT, domain[0], PEER_SEQ), 1_000);

    // the stream is held while every class gets a descriptor waiting. Later Pdelay_Reqs are answered
    // one-step, because two-step records of the port would push out the waiting one.
    env.cpu_out.ready_percent = 0;
    hold_edge = env.edge_count;
    cfg.port[ORDER_PORT].peer_two_step = 0;
    env.host.write(port_reg(ORDER_PORT, 16'h00), {28'd0, 1'b0, 1'b1, 1'b0, 1'b1});
    run_edges(2);
    frames_at_hold = env.cpu_out.frames.size();
    foreach (env.cpu_out.frames[j])
      if (frame_kind(env.cpu_out.frames[j]) >= 0) model.served(frame_kind(env.cpu_out.frames[j]));
    for (int k = 0; k < 2; k++) begin
      fz_frame request = ptp_frame(4'h2, domain[0], PEER_SEQ + 1 + k, PEER_CLOCK);
      env.queue_rx(ORDER_PORT, request.build_with_fcs(), 0, 0, hold_edge + 1 + 40 * k);
    end
    for (int t = 0; t < 2; t++) begin
      fz_frame request = ptp_frame(4'h1, domain[t], DELAY_REQ_SEQ + t, SLAVE_CLOCK);
      env.queue_rx(ORDER_PORT, request.build_with_fcs(), 0, 0, hold_edge + 81 + 40 * t);
    end
    run_edges(SOFTWARE_AT);
    for (int k = 0; k < 2; k++) begin
      int first = env.host.done.size();
      env.host.write(REG_SWTX_SEND, {13'd0, 3'(ORDER_PORT), 3'd0, 1'(k), 2'd0, 10'(SOFTWARE_LENGTH)
                     });
      run_until_idle(5_000);
      env.checks.check(env.host.done[first].resp == 2'b00, $sformatf(
                       "software request %0d accepted", k));
      do begin
        read_register(REG_SWTX_SEND, value);
        if (value[31]) run_edges(10);
      end while (value[31] && env.edge_count < hold_edge + RELEASE_AT - 50);
      env.checks.check(!value[31], $sformatf("software request %0d taken by the generator", k));
    end
    run_edges(hold_edge + RELEASE_AT - env.edge_count);
    env.checks.check(
        env.cpu_out.frames.size() == frames_at_hold, $sformatf(
        "%0d frames left while the stream was held", env.cpu_out.frames.size() - frames_at_hold));

    // what the model expects: three taken while the stream is held, in arrival order, then the rest
    // by class once it is released
    model.offer(GEN_PDELAY_RESP, ptp_name(4'h3, ORDER_PORT, domain[0], PEER_SEQ + 1));
    void'(model.pick(name));
    expected.push_back(name);
    model.offer(GEN_PDELAY_RESP, ptp_name(4'h3, ORDER_PORT, domain[0], PEER_SEQ + 2));
    void'(model.pick(name));
    expected.push_back(name);
    model.offer(GEN_DELAY_RESP, ptp_name(4'h9, ORDER_PORT, domain[0], DELAY_REQ_SEQ));
    void'(model.pick(name));
    expected.push_back(name);
    model.offer(GEN_DELAY_RESP, ptp_name(4'h9, ORDER_PORT, domain[1], DELAY_REQ_SEQ + 1));
    for (int t = 0; t < 2; t++)
      model.offer(GEN_FOLLOW_UP, ptp_name(4'h8, ORDER_PORT, domain[t], 0));
    model.offer(GEN_PDELAY_RESP_FU, ptp_name(4'hA, ORDER_PORT, domain[0], PEER_SEQ));
    for (int t = 2; t < 4; t++)
      model.offer(GEN_DELAY_REQ, ptp_name(4'h1, REQUEST_PORT, domain[t], 0));
    for (int t = 0; t < 2; t++) model.offer(GEN_SYNC, ptp_name(4'h0, ORDER_PORT, domain[t], 1));
    model.offer(GEN_PDELAY_REQ, ptp_name(4'h2, ORDER_PORT, domain[0], 0));
    for (int k = 0; k < 2; k++) model.offer(GEN_SOFTWARE, $sformatf("software %0d", k));
    while (model.pick(name) >= 0) expected.push_back(name);
    env.checks.check(expected.size() < OTHER_CLASS_LIMIT,
                     "fewer than 64 frames pass the software requests");

    env.cpu_out.ready_percent = 100;
    release_edge = env.edge_count;
    env.checks.note(
        $sformatf(
        "stream held from cycle %0d to %0d", env.cycle_of(hold_edge), env.cycle_of(release_edge)));
    run_edges(3_000);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int t = 0; t < NUM_DOMAINS; t++)
        if (cfg.ctx[p][t].role != ROLE_DISABLED) begin
          cfg.ctx[p][t].role = ROLE_DISABLED;
          env.host.write(ctx_reg(p, t, 16'h00), ROLE_DISABLED);
        end
    run_until_idle(5_000);
    run_edges(2_000);

    foreach (env.cpu_out.frames[j])
      if (env.cpu_out.frames[j].first_cycle > roles_edge)
        env.checks.note($sformatf(
                        "%s: first beat in cycle %0d, %0d after the roles were written",
                        frame_name(
                            env.cpu_out.frames[j]
                        ),
                        env.cycle_of(
                            env.cpu_out.frames[j].first_cycle
                        ),
                        env.cpu_out.frames[j].first_cycle - roles_edge
                        ));

    // order of the frames that left after the hold began
    for (
        int j = frames_at_hold; j < env.cpu_out.frames.size() && seen.size() < expected.size(); j++
    ) begin
      seen.push_back(frame_name(env.cpu_out.frames[j]));
      env.checks.note($sformatf(
                      "after the hold: %s, first beat %0d cycles after the release",
                      seen[$],
                      longint'(env.cpu_out.frames[j].first_cycle) - longint'(release_edge)
                      ));
    end
    env.checks.check(seen.size() == expected.size(), $sformatf(
                     "%0d frames left after the release, %0d expected", seen.size(), expected.size()
                     ));
    foreach (expected[i]) begin
      string got = i < seen.size() ? seen[i] : "nothing";
      if (got != expected[i]) mismatches++;
      env.checks.check(got == expected[i], $sformatf(
                       "frame %0d after the hold: %s, model %s", i, got, expected[i]));
    end
    env.checks.check(mismatches == 0, $sformatf("%0d frames out of the model's order", mismatches));

    // contents: Syncs from the descriptor rules, Follow_Ups from the egress times, software as written
    foreach (env.cpu_out.frames[j]) begin
      fz_stream_frame frame = env.cpu_out.frames[j];
      fz_bytes_t body = frame.data;
      fz_parsed parsed = parse_frame(body);
      if (!parsed.is_ptp) begin
        string label = frame_name(frame);
        if (label == "unknown frame") unknown++;
        else
          env.checks.check(frame.port == ORDER_PORT, $sformatf(
                           "%s leaves to port %0d", label, frame.port));
      end else if (parsed.ptp.msg_type == 4'h0) begin
        fz_gen_desc_t desc = '0;
        desc.kind = GEN_SYNC;
        desc.port = fz_port_t'(frame.port);
        desc.tb = fz_tb_t'(parsed.ptp.domain - DOMAIN_BASE);
        desc.sequence_id = parsed.ptp.sequence_id;
        desc.two_step = 1;
        desc.log_interval = cfg.ctx[frame.port][desc.tb].log_sync_interval;
        syncs++;
        env.checks.check(frame.data == gen_frame(cfg, desc), $sformatf(
                         "%s equals the model", frame_name(frame)));
      end else if (parsed.ptp.msg_type == 4'h8) begin
        follow_ups++;
      end
    end
    for (int t = 0; t < 2; t++) begin
      int matched = match_follow_ups(
          ORDER_PORT, t, hold_edge - 2_000, used, wrong, missing, release_edge + 2_500
      );
      env.checks.check(matched >= 2, $sformatf(
                       "time base %0d: %0d Follow_Ups matched to their Syncs", t, matched));
    end
    env.checks.check(wrong == 0 && missing == 0 && unknown == 0, $sformatf(
                     "%0d Follow_Ups with a wrong body, %0d Syncs without one, %0d unknown frames",
                     wrong,
                     missing,
                     unknown
                     ));
    env.checks.note($sformatf(
                    "%0d frames checked in order after the hold, %0d Syncs and %0d Follow_Ups in the run",
                    expected.size(),
                    syncs,
                    follow_ups
                    ));
  endtask

  // a software request behind a generator that is never idle: one-step masters on every context and
  // Delay_Reqs from partners on every port keep the second and third classes offered

  task automatic software_request(int buffer);
    logic [31:0] value;
    int first = env.host.done.size();
    env.host.write(REG_SWTX_SEND, {13'd0, 3'(ORDER_PORT), 3'd0, 1'(buffer), 2'd0, 10'(software_data[buffer].size())});
    run_until_idle(5_000);
    env.checks.check(env.host.done[first].resp == 2'b00, $sformatf("software request %0d accepted", buffer));
    read_register(REG_SWTX_SEND, value);
    while (value[31] && env.edge_count < watchdog_edges - 1_000) begin
      run_edges(10);
      read_register(REG_SWTX_SEND, value);
    end
    env.checks.check(!value[31], $sformatf("software request %0d passed to the generator", buffer));
  endtask

  task automatic case_software_wait();
    localparam int SYNC_INTERVAL = 256;
    localparam int SOFTWARE_LENGTH = 64;
    localparam int REQUESTS_PER_PORT = 30;
    localparam int REQUEST_SPACING = 40;
    localparam int HOLD = 2_000;
    localparam int DELAY_REQ_SEQ = 2_000;
    fz_gen_order_model model = new();
    string expected[$];
    string seen[$];
    string name;
    int hold_first;
    int software_first = -1;
    int software_second = -1;
    int gaps = 0;
    int mismatches = 0;
    longint unsigned release_edge;

    base_config();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.ctx[p][t].two_step = 0;
        cfg.ctx[p][t].sync_interval = SYNC_INTERVAL;
        cfg.ctx[p][t].sync_phase = 8 * (NUM_DOMAINS * p + t);
      end
    configure_and_wait_drain();

    fill_software_frames(SOFTWARE_LENGTH, 48'h0200_0000_3400);
    run_until_idle(5_000);

    // With the stream held and nothing else offered, the first request is taken at once and the
    // second waits behind it, so its count starts from the first one's take. SWTX_SEND shows only that
    // the generator holds a request, not that the request was taken.
    env.cpu_out.ready_percent = 0;
    hold_first = env.cpu_out.frames.size();
    software_request(0);
    run_edges(50);
    software_request(1);

    // then the load, while the stream is still held
    for (int p = 0; p < NUM_PORTS; p++)
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.ctx[p][t].role = ROLE_MASTER;
        env.host.write(ctx_reg(p, t, 16'h00), ROLE_MASTER);
      end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < REQUESTS_PER_PORT; k++) begin
        fz_frame request = ptp_frame(4'h1, cfg.tb[k % NUM_DOMAINS].domain, DELAY_REQ_SEQ + k, SLAVE_CLOCK);
        env.queue_rx(p, request.build_with_fcs(), 0, 0, env.edge_count + 64'(100 + REQUEST_SPACING * k));
      end
    run_edges(HOLD);
    env.cpu_out.ready_percent = 100;
    release_edge = env.edge_count;
    // the masters keep the links busy, so the run is timed rather than waited out
    run_edges(6_000);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.ctx[p][t].role = ROLE_DISABLED;
        env.host.write(ctx_reg(p, t, 16'h00), ROLE_DISABLED);
      end
    run_until_idle(5_000);
    run_edges(2_000);

    // the order that the model gives: the first software frame, then every frame in the order it left,
    // each offered just before its take, with the second request waiting from the start
    for (int j = hold_first; j < env.cpu_out.frames.size(); j++) begin
      string label = frame_name(env.cpu_out.frames[j]);
      seen.push_back(label);
      if (label == "software 0" && software_first < 0) software_first = seen.size() - 1;
      if (label == "software 1" && software_second < 0) software_second = seen.size() - 1;
    end
    env.checks.check(software_first == 0 && software_second > 0, $sformatf(
                     "software frames at places %0d and %0d after the hold", software_first, software_second));
    if (software_first != 0 || software_second <= 0) return;
    model.served(GEN_SOFTWARE);
    model.offer(GEN_SOFTWARE, "software 1");
    // one take per frame offered, since the generator never stood idle; the waiting request goes
    // first once the model's count allows it
    expected.push_back("software 0");
    for (int i = 1; i < seen.size() && expected.size() <= software_second + 1; i++) begin
      if (i == software_second) continue;
      model.offer(frame_kind(env.cpu_out.frames[hold_first+i]), seen[i]);
      if (model.pick(name) >= 0) expected.push_back(name);
      if (name == "software 1" && model.pick(name) >= 0) expected.push_back(name);
    end
    env.checks.check(expected.size() > GEN_SOFTWARE_WAIT + 1, $sformatf(
                     "%0d frames in the model's order, more than %0d pass the second request", expected.size(),
                     GEN_SOFTWARE_WAIT));
    foreach (expected[i]) begin
      string got = i < seen.size() ? seen[i] : "nothing";
      if (got != expected[i]) begin
        mismatches++;
        if (mismatches <= 5)
          env.checks.check(0, $sformatf("frame %0d after the hold: %s, model %s", i, got, expected[i]));
      end
    end
    env.checks.check(mismatches == 0, $sformatf(
                     "second software frame at place %0d after the hold, %0d frames out of the model's order",
                     software_second,
                     mismatches
                     ));

    // the stream never idles before the second software frame, so the generator always held a frame
    // taken and unsent and the software rule alone can have sent it
    for (int j = hold_first; j < hold_first + software_second - 1; j++)
      if (env.cpu_out.frames[j+1].first_cycle != env.cpu_out.frames[j].last_cycle + 1) gaps++;
    env.checks.check(gaps == 0, $sformatf(
                     "stream back to back from the release to the frame before the second software frame: %0d gaps",
                     gaps));
    env.checks.note($sformatf(
                    "second software frame at place %0d, first beat %0d cycles after the release",
                    software_second,
                    longint'(env.cpu_out.frames[hold_first+software_second].first_cycle) - longint'(release_edge)
                    ));
  endtask

  // eight Syncs that reach their transmit shims in one cycle, into full banks

  localparam int OVERFLOW_TB = 0;
  localparam int FILL_TB = 1;

  task automatic fill_banks(logic [NUM_PORTS-1:0] ports, int first_seq);
    for (int p = 0; p < NUM_PORTS; p++)
      if (ports[p])
        for (int k = 0; k < BANK_DEPTH; k++) begin
          fz_frame frame = ptp_frame(
              4'h1, cfg.tb[FILL_TB].domain, first_seq + k, 64'h0050_C2FF_FE00_0100 | 64'(p)
          );
          env.queue_rx(p, frame.build_with_fcs());
        end
    run_until_idle(50_000);
    run_edges(500);
  endtask

  task automatic age_out();
    env.host.write(REG_AGE, {12'd0, 4'd1, 16'd1_000});
    run_until_idle(2_000);
    run_edges(2_500);
    env.host.write(REG_AGE, 32'd0);
    run_until_idle(2_000);
  endtask

  // waits for the eight Syncs of a round on the generated stream and lets the switch send them all
  // in one cycle, no later than SWITCH_HOLD cycles after the first one left
  task automatic send_together(int round, longint unsigned deadline,
                               output longint unsigned start_edge);
    int first = env.cpu_out.frames.size();
    longint unsigned earliest = 0;
    int count = 0;
    int moved = 0;
    int together = 0;
    while (count < NUM_PORTS && env.edge_count < deadline) begin
      run_edges(1);
      count = 0;
      for (int j = first; j < env.cpu_out.frames.size(); j++) begin
        fz_bytes_t body = env.cpu_out.frames[j].data;
        fz_parsed  parsed = parse_frame(body);
        if (parsed.is_ptp && parsed.ptp.msg_type == 4'h0 && parsed.ptp.domain == cfg.tb[OVERFLOW_TB].domain) begin
          if (count == 0) earliest = env.cpu_out.frames[j].last_cycle;
          count++;
        end
      end
    end
    start_edge = env.edge_count + 4;
    env.checks.check(
        count == NUM_PORTS && start_edge <= earliest + SWITCH_HOLD, $sformatf(
        "round %0d: %0d Syncs generated within %0d cycles", round, count, start_edge - earliest));
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.tx_gen[p].queue[i]) begin
        fz_bytes_t body = strip_fcs(env.tx_gen[p].queue[i].data);
        fz_parsed  parsed = parse_frame(body);
        if (parsed.is_ptp && parsed.ptp.msg_type == 4'h0) begin
          env.tx_gen[p].queue[i].not_before = start_edge;
          moved++;
        end
      end
    run_edges(100);
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.tx_in_mon[p].frames[i])
        if (env.tx_in_mon[p].frames[i].start_cycle == start_edge) together++;
    env.checks.check(moved == NUM_PORTS && together == NUM_PORTS, $sformatf(
                     "round %0d: %0d Syncs held in the switch, %0d entered their ports in cycle %0d",
                     round,
                     moved,
                     together,
                     env.cycle_of(
                         start_edge
                     )
                     ));
  endtask

  task automatic case_same_cycle();
    localparam int SYNC_INTERVAL = 30_000;
    localparam int FIRST_SYNC = 6_000;
    localparam int TIMEOUT = 3_000;
    localparam int ROUNDS = 4;
    // banks full at each round: all, none, even ports, none
    logic [NUM_PORTS-1:0] full[ROUNDS];
    longint unsigned round_edge[ROUNDS];
    int overflow[NUM_PORTS];
    int aged[NUM_PORTS];
    int timeouts = 0;
    int wrong = 0;
    int follow_ups = 0;
    int matched_total = 0;
    bit used[int];
    longint unsigned roles_edge;
    for (int p = 0; p < NUM_PORTS; p++) begin
      full[0][p] = 1;
      full[1][p] = 0;
      full[2][p] = p % 2 == 0;
      full[3][p] = 0;
    end
    base_config();
    cfg.global_cfg.age_tick = 0;
    cfg.global_cfg.age_limit = 0;
    cfg.global_cfg.follow_up_timeout = TIMEOUT;
    // software timestamps make the bank keep the fill, since no context consumes it
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].sw_timestamps = 1;
      cfg.port[p].tx_latency = 32'($urandom_range(0, 1 << 20));
      cfg.ctx[p][OVERFLOW_TB].two_step = 1;
      cfg.ctx[p][OVERFLOW_TB].sync_interval = SYNC_INTERVAL;
      cfg.ctx[p][OVERFLOW_TB].sync_phase = FIRST_SYNC;
    end
    configure_and_wait_drain();
    env.switch_model.flood_domain[cfg.tb[FILL_TB].domain] = 1;
    env.switch_model.flood_mask = '0;
    env.switch_model.generated_delay = SWITCH_HOLD;

    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.ctx[p][OVERFLOW_TB].role = ROLE_MASTER;
      env.host.write(ctx_reg(p, OVERFLOW_TB, 16'h00), ROLE_MASTER);
    end
    run_until_idle(2_000);
    roles_edge = env.edge_count;

    for (int r = 0; r < ROUNDS; r++) begin
      fill_banks(full[r], 1000 * r);
      read_all_counters();
      for (int p = 0; p < NUM_PORTS; p++)
      env.checks.check(counter_value(p, CNT_TS_OVERFLOW) == overflow[p], $sformatf(
                       "round %0d: port %0d bank filled, TS_OVERFLOW reads %0d, %0d expected",
                       r,
                       p,
                       counter_value(
                           p, CNT_TS_OVERFLOW
                       ),
                       overflow[p]
                       ));
      env.checks.check(env.edge_count < roles_edge + FIRST_SYNC + r * SYNC_INTERVAL - 500,
                       $sformatf("round %0d: banks ready before the Syncs are due", r));
      send_together(r, roles_edge + FIRST_SYNC + r * SYNC_INTERVAL + 2_000, round_edge[r]);
      run_edges(SWITCH_HOLD + TIMEOUT + 2_000);
      for (int p = 0; p < NUM_PORTS; p++) begin
        overflow[p] += full[r][p];
        timeouts += full[r][p];
      end
      read_all_counters();
      for (int p = 0; p < NUM_PORTS; p++)
      env.checks.check(counter_value(p, CNT_TS_OVERFLOW) == overflow[p], $sformatf(
                       "round %0d: port %0d TS_OVERFLOW reads %0d, %0d expected",
                       r,
                       p,
                       counter_value(
                           p, CNT_TS_OVERFLOW
                       ),
                       overflow[p]
                       ));
      env.checks.check(global_value(GCNT_FOLLOW_UP_TIMEOUT) == timeouts, $sformatf(
                       "round %0d: FOLLOW_UP_TIMEOUT reads %0d, %0d credits of refused Syncs",
                       r,
                       global_value(
                           GCNT_FOLLOW_UP_TIMEOUT
                       ),
                       timeouts
                       ));
      if (r == 0) irq_cycle(4, 0, "TS_OVERFLOW");
      if (full[r] != 0) begin
        age_out();
        read_all_counters();
        for (int p = 0; p < NUM_PORTS; p++) begin
          aged[p] += full[r][p] ? BANK_DEPTH : 0;
          env.checks.check(counter_value(p, CNT_TS_AGED) == aged[p], $sformatf(
                           "round %0d: port %0d TS_AGED reads %0d, %0d filled",
                           r,
                           p,
                           counter_value(
                               p, CNT_TS_AGED
                           ),
                           aged[p]
                           ));
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.ctx[p][OVERFLOW_TB].role = ROLE_DISABLED;
      env.host.write(ctx_reg(p, OVERFLOW_TB, 16'h00), ROLE_DISABLED);
    end
    run_until_idle(20_000);
    run_edges(TIMEOUT + 2_000);

    foreach (round_edge[r])
      env.checks.note($sformatf(
                      "round %0d sent in cycle %0d, %0d after the roles were written",
                      r,
                      env.cycle_of(
                          round_edge[r]
                      ),
                      round_edge[r] - roles_edge
                      ));
    foreach (env.cpu_out.frames[j]) begin
      fz_bytes_t body = env.cpu_out.frames[j].data;
      fz_parsed  parsed = parse_frame(body);
      if (parsed.is_ptp && parsed.ptp.msg_type inside {4'h0, 4'h8})
        env.checks.note($sformatf(
                        "%s: first beat %0d cycles after the roles were written",
                        ptp_name(
                            parsed.ptp.msg_type,
                            env.cpu_out.frames[j].port,
                            parsed.ptp.domain,
                            parsed.ptp.sequence_id
                        ),
                        env.cpu_out.frames[j].first_cycle - roles_edge
                        ));
    end

    // a Sync that met a full bank has no Follow_Up, every other one has its own
    for (int r = 0; r < ROUNDS; r++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        int missing = 0;
        int matched = match_follow_ups(
            p, OVERFLOW_TB, round_edge[r], used, wrong, missing, round_edge[r] + 100
        );
        matched_total += matched;
        env.checks.check(matched + missing == 1 && matched == !full[r][p], $sformatf(
                         "round %0d: port %0d Sync into a %s bank has %0d Follow_Up",
                         r,
                         p,
                         full[r][p] ? "full" : "free",
                         matched
                         ));
      end
    foreach (env.cpu_out.frames[j]) begin
      fz_bytes_t body = env.cpu_out.frames[j].data;
      fz_parsed  parsed = parse_frame(body);
      if (parsed.is_ptp && parsed.ptp.msg_type == 4'h8) follow_ups++;
    end
    env.checks.check(wrong == 0 && follow_ups == matched_total, $sformatf(
                     "%0d Follow_Ups on the generated stream, %0d matched to their Sync, %0d with a wrong body",
                     follow_ups,
                     matched_total,
                     wrong
                     ));
  endtask

  // step epochs of software's records against TB_EPOCH_LO and TB_EPOCH_HI

  localparam int EPOCH_TB = 0;
  localparam int OTHER_TB = 1;
  localparam int RX_PORT = 2;
  localparam int TS_PORT = 3;
  // age of each stage's records at the end, in phase changes of EPOCH_TB; the last stage is current
  localparam int STAGES = 22;
  localparam int AGES[STAGES] = '{
      1030, 1024, 520, 512, 264, 256, 130, 128, 64, 33, 32, 17, 16, 12, 9, 8, 5, 4, 3, 2, 1, 0
  };
  localparam logic [31:0] SLEW_AMOUNT = 32'd400 << 16;

  typedef struct {
    logic [63:0] value;
    bit ok;
  } epoch_read_t;

  // reads in one batch, in the order given; ok only if every read answered OKAY
  task automatic read_batch(input logic [15:0] addresses[$], output logic [31:0] values[$],
                            output bit ok);
    int first = env.host.done.size();
    foreach (addresses[i]) env.host.read(addresses[i], 7100 + i);
    run_until_idle(5_000);
    values.delete();
    ok = env.host.done.size() == first + addresses.size();
    foreach (addresses[i]) begin
      values.push_back(env.host.done[first+i].rdata);
      ok &= env.host.done[first+i].resp == 2'b00;
    end
  endtask

  // TB_EPOCH_LO, then TB_EPOCH_HI, as software reads a time base's epoch
  task automatic read_epoch(input int tb, output epoch_read_t epoch);
    logic [15:0] addresses[$] = '{tb_reg(tb, TB_EPOCH_LO), tb_reg(tb, TB_EPOCH_HI)};
    logic [31:0] values[$];
    read_batch(addresses, values, epoch.ok);
    epoch.value = {values[1], values[0]};
  endtask

  // one TB_COMMAND write: 0 step, 1 slew, 2 set-time, 3 step and slew together; each applies one phase
  // change to the time bases of the mask
  function automatic void phase_command(int kind, logic [NUM_DOMAINS-1:0] mask);
    logic [31:0] bits = 0;
    case (kind % 4)
      0: bits = 32'(mask) << 4;
      1: bits = 32'(mask) << 12;
      2: bits = 32'(mask);
      default: bits = (32'(mask) << 4) | (32'(mask) << 12);
    endcase
    env.host.write(REG_TB_COMMAND, bits);
  endfunction

  function automatic void load_shadows(int tb);
    env.host.write(tb_reg(tb, 16'h40), 32'd0);
    env.host.write(tb_reg(tb, 16'h44), 32'd1_000 + 32'(tb));
    env.host.write(tb_reg(tb, 16'h48), 32'd0);
    env.host.write(tb_reg(tb, 16'h4C), 32'd0);
    env.host.write(tb_reg(tb, 16'h50), {($urandom_range(1) == 1), 31'd0});
    env.host.write(tb_reg(tb, 16'h54), 32'd0);
    env.host.write(tb_reg(tb, 16'h58), 32'd0);
    env.host.write(tb_reg(tb, 16'h5C), 32'd0);
    env.host.write(tb_reg(tb, 16'h64), 32'd0);
    env.host.write(tb_reg(tb, 16'h68), SLEW_AMOUNT);
  endfunction

  task automatic case_epoch_bits();
    longint unsigned epoch[NUM_DOMAINS] = '{default: 0};
    longint unsigned epoch_at[STAGES][NUM_DOMAINS];
    epoch_read_t read_at[STAGES];
    logic [31:0] sw_words[STAGES][SW_TS_WORDS];
    logic [31:0] input_words[STAGES][INPUT_TS_WORDS];
    logic [63:0] input_epochs[STAGES][NUM_DOMAINS];
    bit sw_read_ok[STAGES];
    bit input_read_ok[STAGES];
    fz_xgmii_frame sw_frames[STAGES];
    fz_xgmii_frame rx_frames[STAGES];
    epoch_read_t final_read[NUM_DOMAINS];
    logic [31:0] status;
    int judged = 0;
    int judged_current = 0;
    int stale_passed = 0;
    int current_missed = 0;
    int stale_by_bits = 0;
    bit taken[int];
    base_config();
    cfg.port[RX_PORT].sw_timestamps = 1;
    cfg.port[TS_PORT].sw_timestamps = 1;
    // the stages come faster than the bucket's tokens
    cfg.port[RX_PORT].rate_period = 0;
    configure_and_wait_drain();
    env.time_checker.domains_follow_free = 0;

    // every 1PPS edge accepted, shadows for commands of zero effect on time bases 0 and 1
    env.host.write(REG_PPS_IN_CTRL, {16'd0, 8'd4, 7'd0, 1'b1});
    env.host.write(REG_PPS_WINDOW, 32'd0);
    load_shadows(EPOCH_TB);
    load_shadows(OTHER_TB);
    env.pps_source.width_cycles = 100;
    run_until_idle(20_000);

    for (int k = 0; k < STAGES; k++) begin
      fz_frame sync = ptp_frame(4'h0, cfg.tb[EPOCH_TB].domain, k, 64'h0050_C2FF_FE00_0700);
      fz_frame request = ptp_frame(4'h1, cfg.tb[EPOCH_TB].domain, k, 64'h0050_C2FF_FE00_0701);
      int rx_before = env.rx_in_mon[RX_PORT].frames.size();
      int tx_before = env.pcs_tx_mon[TS_PORT].frames.size();
      int edges_before = env.pps_source.edges.size();
      int burst = k + 1 < STAGES ? AGES[k] - AGES[k+1] : 0;
      epoch_at[k] = epoch;

      // a receive record, a transmit record and a 1PPS record, each taken at this epoch
      env.queue_rx(RX_PORT, sync.build_with_fcs());
      env.queue_tx(TS_PORT, request.build_with_fcs());
      env.pps_source.schedule(env.edge_count + 20);
      run_until_idle(5_000);
      run_edges(500);
      env.checks.check(
          env.rx_in_mon[RX_PORT].frames.size() == rx_before + 1 &&
          env.pcs_tx_mon[TS_PORT].frames.size() == tx_before + 1 &&
          env.pps_source.edges.size() == edges_before + 1,
          $sformatf("stage %0d: one Sync in, one Delay_Req out and one 1PPS edge", k));
      if (env.rx_in_mon[RX_PORT].frames.size() > rx_before)
        rx_frames[k] = env.rx_in_mon[RX_PORT].frames[rx_before];
      if (env.pcs_tx_mon[TS_PORT].frames.size() > tx_before)
        sw_frames[k] = env.pcs_tx_mon[TS_PORT].frames[tx_before];
      read_epoch(EPOCH_TB, read_at[k]);
      env.checks.check(read_at[k].ok && read_at[k].value == epoch[EPOCH_TB], $sformatf(
                       "stage %0d: TB_EPOCH reads %0d (%s), model %0d",
                       k,
                       read_at[k].value,
                       read_at[k].ok ? "OKAY" : "error response",
                       epoch[EPOCH_TB]
                       ));

      // the burst of phase changes, with a rate command and an ignored step that leave the epoch
      for (int n = 0; n < burst; n++) begin
        phase_command(k + n, n == 0 && k % 3 == 0 ? 4'b0011 : 4'b0001);
        epoch[EPOCH_TB]++;
        if (n == 0 && k % 3 == 0) epoch[OTHER_TB]++;
      end
      if (k % 5 == 1) begin
        env.host.write(tb_reg(EPOCH_TB, 16'h60), 32'd1_000);
        env.host.write(REG_TB_COMMAND, 32'(1 << (8 + EPOCH_TB)));
        env.host.write(tb_reg(EPOCH_TB, 16'h58), 32'd1_000_000_000);
        env.host.write(REG_TB_COMMAND, 32'(1 << (4 + EPOCH_TB)));
        env.host.write(tb_reg(EPOCH_TB, 16'h58), 32'd0);
      end
      run_until_idle(50_000);
      run_edges(50);

      // the transmit and 1PPS records waited in their buffers through the burst, each read in
      // address order
      begin
        logic [15:0] addresses[$];
        logic [31:0] values[$];
        for (int w = 0; w < SW_TS_WORDS; w++) addresses.push_back(sw_ts_reg(w));
        read_batch(addresses, values, sw_read_ok[k]);
        for (int w = 0; w < SW_TS_WORDS; w++) sw_words[k][w] = values[w];
        addresses.delete();
        for (int w = 0; w < INPUT_TS_WORDS; w++) addresses.push_back(input_ts_reg(w));
        read_batch(addresses, values, input_read_ok[k]);
        for (int w = 0; w < INPUT_TS_WORDS; w++) input_words[k][w] = values[w];
        for (int t = 0; t < NUM_DOMAINS; t++) input_epochs[k][t] = {values[13+2*t], values[14+2*t]};
      end
    end

    for (int t = 0; t < NUM_DOMAINS; t++) begin
      read_epoch(t, final_read[t]);
      env.checks.check(final_read[t].ok && final_read[t].value == epoch[t], $sformatf(
                       "time base %0d: TB_EPOCH reads %0d at the end, model %0d",
                       t,
                       final_read[t].value,
                       epoch[t]
                       ));
    end
    read_register(REG_TB_STATUS, status);
    for (int t = 0; t < NUM_DOMAINS; t++)
      env.checks.check(tb_status_epoch_bits(status, t) == 2'(epoch[t]), $sformatf(
                       "time base %0d: TB_STATUS epoch bits %0d, model %0d",
                       t,
                       tb_status_epoch_bits(status, t),
                       epoch[t] % 4
                       ));
    service_queue();

    // every record against the models, then software's judgement: current exactly when its epoch
    // equals the one read, at its own stage and at the end
    for (int k = 0; k < STAGES; k++) begin
      logic [63:0] held[3] = '{default: 'x};
      logic [1:0] bits[2] = '{default: 'x};
      string kinds[3] = '{"receive", "transmit", "1PPS"};
      longint unsigned age = epoch[EPOCH_TB] - epoch_at[k][EPOCH_TB];
      if (rx_frames[k] != null) begin
        logic [31:0] meta[SWQ_META_WORDS];
        fz_bytes_t data = rx_frames[k].data;
        fz_bytes_t body = strip_fcs(data);
        fz_rx_result rx = rx_model.predict(RX_PORT, data, 0, cfg, rx_frames[k].capture, 0);
        int found = find_record(body, taken, RX_PORT);
        swq_meta(body, RX_PORT, rx.is_ptp, rx.tb, rx.ptp.msg_type, rx.insert, rx.entry, meta);
        env.checks.check(
            found >= 0 && rx.insert && records[found].meta == meta &&
            rx.entry.epoch == epoch_at[k][EPOCH_TB], $sformatf(
            "stage %0d: receive record equals the model, entry epoch %0d", k, epoch_at[k][EPOCH_TB]));
        if (found >= 0) begin
          held[0] = {records[found].meta[6], records[found].meta[7]};
          bits[0] = swq_epoch_bits(records[found].meta[0]);
          if (records[found].meta != meta)
            env.checks.note($sformatf("stage %0d: record %p, model %p", k, records[found].meta, meta));
        end
      end
      if (sw_frames[k] != null) begin
        logic [31:0] words[SW_TS_WORDS];
        fz_drain_t drain = '0;
        fz_tx_result tx = tx_model.predict(TS_PORT, sw_frames[k].data, 0, cfg, sw_frames[k].capture,
                                           drain);
        sw_ts_record(TS_PORT, tx, words);
        env.checks.check(
            sw_read_ok[k] && sw_words[k] == words && tx.entry.epoch == epoch_at[k][EPOCH_TB],
            $sformatf("stage %0d: software timestamp record equals the model, entry epoch %0d", k,
                      epoch_at[k][EPOCH_TB]));
        held[1] = {sw_words[k][7], sw_words[k][8]};
        bits[1] = sw_ts_epoch_bits(sw_words[k][0]);
      end
      begin
        bit epochs_right = 1;
        for (int t = 0; t < NUM_DOMAINS; t++) epochs_right &= input_epochs[k][t] == epoch_at[k][t];
        env.checks.check(
            input_read_ok[k] && input_words[k][0] == 32'h8000_0000 && epochs_right, $sformatf(
            "stage %0d: 1PPS record word 0 %08h, epochs %0d %0d %0d %0d, model %0d %0d %0d %0d",
            k,
            input_words[k][0],
            input_epochs[k][0],
            input_epochs[k][1],
            input_epochs[k][2],
            input_epochs[k][3],
            epoch_at[k][0],
            epoch_at[k][1],
            epoch_at[k][2],
            epoch_at[k][3]
            ));
        held[2] = input_epochs[k][EPOCH_TB];
      end
      env.checks.check(bits[0] === 2'(epoch_at[k][EPOCH_TB]) && bits[1] === 2'(epoch_at[k][EPOCH_TB]),
                       $sformatf(
                       "stage %0d: two-bit epoch fields %0d and %0d, model %0d",
                       k,
                       bits[0],
                       bits[1],
                       epoch_at[k][EPOCH_TB] % 4
                       ));
      for (int r = 0; r < 3; r++) begin
        bit current_then = held[r] === read_at[k].value;
        bit current_now = held[r] === final_read[EPOCH_TB].value;
        env.checks.check(current_then && current_now == (age == 0), $sformatf(
                         "stage %0d: %s record epoch %0d, %0d phase changes old: %s at its stage, %s at the end",
                         k,
                         kinds[r],
                         held[r],
                         age,
                         current_then ? "current" : "stale",
                         current_now ? "current" : "stale"
                         ));
        judged++;
        if (age == 0) judged_current++;
        if (current_now && age != 0) stale_passed++;
        if (!current_now && age == 0) current_missed++;
      end
      if (age != 0 && age % 4 == 0) stale_by_bits++;
    end
    env.checks.check(judged == 3 * STAGES && judged_current == 3 && stale_passed == 0 &&
                         current_missed == 0, $sformatf(
                     "%0d records judged, %0d current: %0d stale records pass for current, %0d current ones do not",
                     judged,
                     judged_current,
                     stale_passed,
                     current_missed
                     ));
    env.checks.note($sformatf(
                    "%0d phase changes of time base %0d; %0d stages hold records that the two-bit fields would take as current",
                    epoch[EPOCH_TB],
                    EPOCH_TB,
                    stale_by_bits
                    ));
  endtask

  // two records queued in each record buffer, each read in address order

  localparam int QUEUED = 2;
  localparam logic [31:0] RECORD_IN_DELAY = 32'd52_428;

  // reads in one batch, in the order given, with their responses
  task automatic read_words(input logic [15:0] addresses[$], output logic [31:0] values[$],
                            output logic [1:0] responses[$]);
    int first = env.host.done.size();
    foreach (addresses[i]) env.host.read(addresses[i], 7300 + i);
    run_until_idle(20_000);
    values.delete();
    responses.delete();
    for (int i = 0; i < addresses.size() && first + i < env.host.done.size(); i++) begin
      values.push_back(env.host.done[first+i].rdata);
      responses.push_back(env.host.done[first+i].resp);
    end
  endtask

  // software drains a buffer: every record in address order, each followed by a read of word 0, which
  // must show the record behind it; once the last has left, every word reads zero
  task automatic drain_buffer(string name, logic [15:0] base, int words, logic [31:0] expected[$],
                              int epoch_first, int epoch_words);
    int records = expected.size() / words;
    logic [15:0] addresses[$];
    logic [31:0] values[$];
    logic [1:0] responses[$];
    int refused = 0;
    int not_zero = 0;
    for (int r = 0; r <= records; r++) begin
      for (int w = 0; w < words; w++) addresses.push_back(16'(base + 4 * w));
      addresses.push_back(base);
    end
    read_words(addresses, values, responses);
    env.checks.check(values.size() == addresses.size(), $sformatf(
                     "%s buffer: %0d of %0d reads answered", name, values.size(), addresses.size()));
    if (values.size() != addresses.size()) return;
    foreach (responses[i]) if (responses[i] !== AXIL_OKAY) refused++;
    env.checks.check(refused == 0, $sformatf("%s buffer: %0d reads not answered OKAY", name, refused));

    for (int r = 0; r < records; r++) begin
      int at = r * (words + 1);
      int wrong = 0;
      bit own_epochs = 1;
      logic [31:0] next_word = r + 1 < records ? expected[(r+1)*words] : 32'h0;
      for (int w = 0; w < words; w++) begin
        if (values[at+w] === expected[r*words+w]) continue;
        if (wrong == 0)
          env.checks.note($sformatf("%s record %0d word %0d reads %08h, model %08h", name, r, w, values[at+w],
                                    expected[r*words+w]));
        wrong++;
      end
      for (int w = epoch_first; w < epoch_first + epoch_words; w++)
        own_epochs &= values[at+w] === expected[r*words+w];
      env.checks.check(wrong == 0, $sformatf(
                       "%s record %0d read in address order equals the model (%0d of %0d words wrong)",
                       name, r, wrong, words));
      env.checks.check(own_epochs, $sformatf(
                       "%s record %0d: words %0d to %0d carry its own epochs", name, r, epoch_first,
                       epoch_first + epoch_words - 1));
      env.checks.check(values[at+words] === next_word, $sformatf(
                       "%s record %0d: word 0 after its last word reads %08h, %s %08h", name, r,
                       values[at+words], r + 1 < records ? "next record" : "empty buffer", next_word));
    end
    for (int i = records * (words + 1); i < values.size(); i++) if (values[i] !== 0) not_zero++;
    env.checks.check(not_zero == 0, $sformatf(
                     "%s buffer empty after %0d records: %0d of %0d reads not zero", name, records, not_zero,
                     words + 1));
  endtask

  task automatic case_record_order();
    localparam int TB_OF[QUEUED] = '{EPOCH_TB, OTHER_TB};
    localparam int SOURCE_OF[QUEUED] = '{0, 1};
    longint unsigned epoch[NUM_DOMAINS] = '{default: 0};
    fz_epoch_t [NUM_DOMAINS-1:0] epoch_at[QUEUED];
    fz_ts_t [NUM_DOMAINS-1:0] stamps[QUEUED];
    fz_xgmii_frame sw_frames[QUEUED];
    fz_epoch_t entry_epochs[QUEUED];
    logic [31:0] sw_expected[$];
    logic [31:0] input_expected[$];
    logic [15:0] old_input[$];
    logic [31:0] values[$];
    logic [1:0] responses[$];
    int old_wrong = 0;
    base_config();
    cfg.port[TS_PORT].sw_timestamps = 1;
    configure_and_wait_drain();
    env.time_checker.domains_follow_free = 0;

    // the 1PPS input and event 0 with every edge accepted, and shadows for the phase changes
    env.host.write(REG_PPS_IN_CTRL, {16'd0, 8'd4, 5'd0, 2'b01, 1'b1});
    env.host.write(REG_PPS_WINDOW, 32'd0);
    env.host.write(REG_PPS_IN_DELAY, RECORD_IN_DELAY);
    for (int t = 0; t < NUM_DOMAINS; t++) load_shadows(t);
    env.input_levels_on = 1;
    run_until_idle(20_000);

    for (int r = 0; r < QUEUED; r++) begin
      fz_frame request = ptp_frame(4'h1, cfg.tb[TB_OF[r]].domain, 60 + r, 64'h0050_C2FF_FE00_0900);
      int tx_before = env.pcs_tx_mon[TS_PORT].frames.size();
      longint unsigned rise;
      fz_time_bus_t bus;

      // t + 1 + r phase changes of time base t, so every epoch differs from the other record's
      for (int t = 0; t < NUM_DOMAINS; t++)
        for (int n = 0; n < t + 1 + r; n++) begin
          phase_command(n + t, 4'(1 << t));
          epoch[t]++;
        end
      run_until_idle(50_000);
      run_edges(50);
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        epoch_read_t read_now;
        read_epoch(t, read_now);
        env.checks.check(read_now.ok && read_now.value == epoch[t], $sformatf(
                         "record %0d: time base %0d TB_EPOCH reads %0d, model %0d", r, t, read_now.value,
                         epoch[t]));
        epoch_at[r][t] = epoch[t];
      end

      // an edge on the input and a Delay_Req out of the port with software timestamps
      rise = env.edge_count + 20;
      env.input_levels[rise] = 3'(1 << SOURCE_OF[r]);
      env.input_levels[rise+100] = 3'b000;
      run_edges(200);
      bus = env.time_bus.at(rise + 2);
      for (int t = 0; t < NUM_DOMAINS; t++) stamps[r][t] = input_timestamp(bus.dom[t], RECORD_IN_DELAY);
      env.queue_tx(TS_PORT, request.build_with_fcs());
      run_until_idle(5_000);
      run_edges(500);
      env.checks.check(env.pcs_tx_mon[TS_PORT].frames.size() == tx_before + 1, $sformatf(
                       "record %0d: one Delay_Req left port %0d", r, TS_PORT));
      if (env.pcs_tx_mon[TS_PORT].frames.size() > tx_before)
        sw_frames[r] = env.pcs_tx_mon[TS_PORT].frames[tx_before];
    end

    // the records as the models give them
    for (int r = 0; r < QUEUED; r++) begin
      logic [31:0] sw_words[SW_TS_WORDS];
      logic [31:0] input_words[INPUT_TS_WORDS];
      if (sw_frames[r] != null) begin
        fz_drain_t drain = '0;
        fz_tx_result tx = tx_model.predict(TS_PORT, sw_frames[r].data, 0, cfg, sw_frames[r].capture, drain);
        env.checks.check(
            tx.insert && tx.consumer == CONS_SW && tx.key.tb == TB_OF[r] && tx.entry.epoch == epoch_at[r][TB_OF[r]],
            $sformatf("record %0d: the model timestamps the Delay_Req for software on time base %0d, epoch %0d",
                      r, TB_OF[r], epoch_at[r][TB_OF[r]]));
        sw_ts_record(TS_PORT, tx, sw_words);
        entry_epochs[r] = tx.entry.epoch;
      end else begin
        sw_words = '{default: 'x};
      end
      input_ts_record(SOURCE_OF[r], stamps[r], epoch_at[r], input_words);
      foreach (sw_words[w]) sw_expected.push_back(sw_words[w]);
      foreach (input_words[w]) input_expected.push_back(input_words[w]);
    end
    env.checks.check(entry_epochs[0] != entry_epochs[1], $sformatf(
                     "the two transmit records carry epochs %0d and %0d", entry_epochs[0], entry_epochs[1]));

    // the release 1.0 input record, unmapped, with the first record held
    for (int w = 0; w < 13; w++) old_input.push_back(16'(16'h00C0 + 4 * w));
    read_words(old_input, values, responses);
    foreach (old_input[i])
      if (i >= values.size() || values[i] !== 0 || responses[i] !== AXIL_SLVERR) old_wrong++;
    begin
      int first = env.host.done.size();
      env.host.write(16'h00F0, 32'hFFFF_FFFF);
      run_until_idle(2_000);
      if (env.host.done.size() != first + 1 || env.host.done[first].resp !== AXIL_SLVERR) old_wrong++;
    end
    env.checks.check(old_wrong == 0, $sformatf(
                     "0x00C0 to 0x00F0 answer SLVERR and read zero with a record held (%0d of 14 accesses wrong)",
                     old_wrong));

    drain_buffer("transmit", REG_SW_TS, SW_TS_WORDS, sw_expected, 7, 2);
    drain_buffer("1PPS and event", REG_INPUT_TS, INPUT_TS_WORDS, input_expected, 13, 8);

    // neither buffer lost a record
    begin
      logic [31:0] value;
      int counters[3] = '{GCNT_SW_TS_OVERFLOW, GCNT_PPS_REJECTED, GCNT_EVENT_REJECTED};
      foreach (counters[i]) begin
        read_register(global_counter(counters[i]), value);
        env.checks.check(value == 0, $sformatf("global counter %0d reads %0d, model 0", counters[i], value));
      end
    end
  endtask

  task automatic run_test();
    case (CASE)
      1: begin
        start_block("tb_gen_order");
        case_order();
      end
      2: begin
        start_block("tb_overflow_same_cycle");
        case_same_cycle();
      end
      3: begin
        start_block("tb_epoch_bits");
        case_epoch_bits();
      end
      4: begin
        start_block("tb_gen_order_wait");
        case_software_wait();
      end
      5: begin
        start_block("tb_record_order");
        case_record_order();
      end
      default: $fatal(1, "tb_proto: no case %0d", CASE);
    endcase
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
