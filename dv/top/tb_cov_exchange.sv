module tb_cov_exchange;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int TB_SLAVE = 1;
  localparam int TB_MASTER = 2;
  localparam int TB_EVENT = 3;
  localparam logic [7:0] DOMAINS[NUM_DOMAINS] = '{8'd20, 8'd21, 8'd22, 8'd23};
  localparam int SLAVE_PORT = 3;
  localparam int MASTER_PORT = 4;
  localparam int INTERVAL = 4096;
  localparam logic [63:0] PARENT_CLOCK = 64'h0011_22FF_FE33_4400;
  localparam logic [63:0] REQUESTER_CLOCK = 64'h0011_22FF_FE99_0000;
  localparam logic [15:0] REG_SWTX_SEND = 16'h0100;
  localparam int SOFTWARE_LENGTH = 512;
  localparam int SOFTWARE_SENDS = 6;

  fz_cfg_t cfg;
  fz_config_writer writer;

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].map_valid = 1;
      cfg.tb[t].domain = DOMAINS[t];
    end
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].enable = 1;
    cfg.ctx[SLAVE_PORT][TB_SLAVE].role = ROLE_SLAVE;
    cfg.ctx[SLAVE_PORT][TB_SLAVE].sync_interval = INTERVAL;
    cfg.ctx[SLAVE_PORT][TB_SLAVE].delay_req_interval = INTERVAL;
    cfg.ctx[SLAVE_PORT][TB_SLAVE].sync_phase = 1_500;
    cfg.ctx[SLAVE_PORT][TB_SLAVE].parent = {PARENT_CLOCK, 16'd1};
    cfg.ctx[MASTER_PORT][TB_MASTER].role = ROLE_MASTER;
    cfg.ctx[MASTER_PORT][TB_MASTER].sync_phase = 32'h7FFF_FFFF;
  endfunction

  function automatic fz_frame partner_frame(logic [3:0] msg_type, int tb, logic [63:0] clock_id,
                                            logic [15:0] sequence_id);
    fz_frame frame = new();
    frame.enc = ENC_L2;
    frame.src_mac = {16'h0200, clock_id[15:0], 16'h0001};
    frame.ptp = new(msg_type);
    frame.ptp.domain = DOMAINS[tb];
    frame.ptp.clock_id = clock_id;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = sequence_id;
    frame.ptp.ts_sec = 48'd100;
    frame.ptp.ts_ns = 32'd5_000;
    return frame;
  endfunction

  function automatic fz_xgmii_frame on_wire(fz_frame frame);
    fz_xgmii_frame word_frame = new();
    word_frame.data = frame.build_with_fcs();
    return word_frame;
  endfunction

  task automatic read_globals(output logic [31:0] values[GLOBAL_COUNTERS]);
    int first = env.host.done.size();
    for (int k = 0; k < GLOBAL_COUNTERS; k++) env.host.read(global_counter(k));
    run_until_idle(10_000);
    for (int k = 0; k < GLOBAL_COUNTERS; k++) values[k] = env.host.done[first+k].rdata;
  endtask

  // the first Delay_Req of the slave context that leaves after an edge
  task automatic next_delay_req(longint unsigned since, output fz_ptp_msg request);
    request = null;
    while (request == null) begin
      run_edges(1);
      foreach (env.pcs_tx_mon[SLAVE_PORT].frames[i]) begin
        fz_xgmii_frame left = env.pcs_tx_mon[SLAVE_PORT].frames[i];
        fz_bytes_t body = left.data;
        fz_parsed parsed;
        if (left.start_cycle <= since) continue;
        repeat (4) void'(body.pop_back());
        parsed = parse_frame(body);
        if (parsed.is_ptp && parsed.ptp.msg_type == MSG_DELAY_REQ && parsed.ptp.domain == DOMAINS[TB_SLAVE]) begin
          request = parsed.ptp;
          break;
        end
      end
      if (env.edge_count > since + 4 * INTERVAL) $fatal(1, "tb_cov_exchange: no Delay_Req from the slave context");
    end
  endtask

  // a one-step Sync from the parent, then a Delay_Req of the slave answered by the parent
  task automatic exchange(bit step_between, logic [15:0] sync_sequence);
    fz_ptp_msg request;
    fz_frame answer;
    longint unsigned sent_at;
    env.rx_gen[SLAVE_PORT].push(on_wire(partner_frame(4'h0, TB_SLAVE, PARENT_CLOCK, sync_sequence)));
    run_until_idle(5_000);
    run_edges(100);
    if (step_between) begin
      env.host.write(REG_TB_COMMAND, 32'(1) << (4 + TB_SLAVE));
      run_until_idle(1_000);
    end
    sent_at = env.edge_count;
    next_delay_req(sent_at, request);
    run_edges(200);
    answer = partner_frame(4'h9, TB_SLAVE, PARENT_CLOCK, request.sequence_id);
    answer.ptp.req_clock_id = cfg.global_cfg.clock_id;
    answer.ptp.req_port_num = 16'(SLAVE_PORT + 1);
    env.rx_gen[SLAVE_PORT].push(on_wire(answer));
    run_until_idle(5_000);
    run_edges(500);
  endtask

  task automatic run_test();
    logic [31:0] counts_before[GLOBAL_COUNTERS];
    logic [31:0] counts_after[GLOBAL_COUNTERS];
    fz_frame stray;
    int responses = 0;
    int first_tx;
    logic [15:0] wrap_sequences[2] = '{16'hFFFF, 16'h0000};

    harness_setup("tb_cov_exchange");
    writer = new(env.host);
    env.use_switch = 1;
    env.time_checker.domains_follow_free = 0;
    setup_config();
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    read_globals(counts_before);

    // a Delay_Resp from the parent for another requester is an identity discard
    stray = partner_frame(4'h9, TB_SLAVE, PARENT_CLOCK, 16'd7);
    stray.ptp.req_clock_id = REQUESTER_CLOCK;
    stray.ptp.req_port_num = 16'd2;
    env.rx_gen[SLAVE_PORT].push(on_wire(stray));
    run_until_idle(5_000);
    run_edges(500);

    // an exchange whose t2 and t3 straddle a step is discarded, one without a step is not
    exchange(1, 16'd100);
    exchange(0, 16'd101);
    read_globals(counts_after);
    env.checks.check(counts_after[GCNT_IDENTITY_DISCARD] - counts_before[GCNT_IDENTITY_DISCARD] == 1, $sformatf(
                     "IDENTITY_DISCARD gained %0d, one response for another requester sent",
                     counts_after[GCNT_IDENTITY_DISCARD] - counts_before[GCNT_IDENTITY_DISCARD]));
    env.checks.check(counts_after[GCNT_EPOCH_DISCARD] - counts_before[GCNT_EPOCH_DISCARD] == 1, $sformatf(
                     "EPOCH_DISCARD gained %0d, one exchange straddled a step",
                     counts_after[GCNT_EPOCH_DISCARD] - counts_before[GCNT_EPOCH_DISCARD]));

    // a master answers a requester whose sequenceId wraps
    first_tx = env.pcs_tx_mon[MASTER_PORT].frames.size();
    foreach (wrap_sequences[i]) begin
      env.rx_gen[MASTER_PORT].push(on_wire(partner_frame(4'h1, TB_MASTER, REQUESTER_CLOCK, wrap_sequences[i])));
      run_until_idle(5_000);
      run_edges(1_000);
    end
    for (int i = first_tx; i < env.pcs_tx_mon[MASTER_PORT].frames.size(); i++) begin
      fz_bytes_t body = env.pcs_tx_mon[MASTER_PORT].frames[i].data;
      fz_parsed parsed;
      repeat (4) void'(body.pop_back());
      parsed = parse_frame(body);
      if (!parsed.is_ptp || parsed.ptp.msg_type != MSG_DELAY_RESP) continue;
      env.checks.check(parsed.ptp.sequence_id == wrap_sequences[responses] && parsed.ptp.req_clock_id == REQUESTER_CLOCK,
                       $sformatf("Delay_Resp %0d answers Delay_Req %04h of the requester", responses,
                                 wrap_sequences[responses]));
      responses++;
      if (responses == 2) break;
    end
    env.checks.check(responses == 2, $sformatf("%0d Delay_Resps across the wrap", responses));

    // software frames of 64 beats on the generated stream while Delay_Resps are due, so that a
    // response follows a software frame on the stream
    begin
      fz_bytes_t software;
      int software_seen = 0;
      int answers_seen = 0;
      int first_generated = env.cpu_out.frames.size();
      for (int i = 0; i < SOFTWARE_LENGTH; i++) software.push_back(8'(i < 12 ? 8'h02 : (i == 12 ? 8'h88 : (i == 13 ? 8'hB5 : i))));
      for (int k = 0; k < SOFTWARE_LENGTH / 4; k++)
        env.host.write(16'(16'h8000 + 4 * k), {software[4*k+3], software[4*k+2], software[4*k+1], software[4*k]});
      run_until_idle(20_000);
      for (int i = 0; i < SOFTWARE_SENDS; i++) begin
        fz_xgmii_frame request = on_wire(partner_frame(4'h1, TB_MASTER, REQUESTER_CLOCK, 16'(200 + i)));
        // the send request follows the Delay_Req by 10 to 60 cycles
        env.rx_gen[MASTER_PORT].push(request);
        run_edges(10 + 10 * i);
        env.host.write(REG_SWTX_SEND, {13'd0, 3'(MASTER_PORT), 3'd0, 1'b0, 2'd0, 10'(SOFTWARE_LENGTH)});
        run_until_idle(5_000);
        run_edges(1_500);
      end
      for (int i = first_generated; i < env.cpu_out.frames.size(); i++) begin
        fz_bytes_t body = env.cpu_out.frames[i].data;
        fz_parsed parsed = parse_frame(body);
        if (body == software) software_seen++;
        else if (parsed.is_ptp && parsed.ptp.msg_type == MSG_DELAY_RESP && parsed.ptp.sequence_id >= 200) answers_seen++;
      end
      env.checks.check(software_seen == SOFTWARE_SENDS, $sformatf("%0d of %0d software frames generated as written",
                                                                  software_seen, SOFTWARE_SENDS));
      env.checks.check(answers_seen == SOFTWARE_SENDS, $sformatf("%0d of %0d Delay_Reqs answered beside them",
                                                                 answers_seen, SOFTWARE_SENDS));
    end

    // a Delay_Resp taken while a Sync waits on a stalled generated stream leaves right behind it
    begin
      int first_generated = env.cpu_out.frames.size();
      int sync_index = -1;
      int answer_index = -1;
      env.cpu_out.ready_percent = 0;
      cfg.ctx[MASTER_PORT][TB_EVENT].role = ROLE_MASTER;
      cfg.ctx[MASTER_PORT][TB_EVENT].sync_interval = 100_000;
      cfg.ctx[MASTER_PORT][TB_EVENT].sync_phase = 100;
      writer.port_context(MASTER_PORT, TB_EVENT, cfg.ctx[MASTER_PORT][TB_EVENT]);
      run_until_idle(5_000);
      run_edges(3_000);
      env.rx_gen[MASTER_PORT].push(on_wire(partner_frame(4'h1, TB_MASTER, REQUESTER_CLOCK, 16'd300)));
      run_until_idle(5_000);
      run_edges(1_000);
      env.cpu_out.ready_percent = 100;
      run_edges(1_000);
      cfg.ctx[MASTER_PORT][TB_EVENT].role = ROLE_DISABLED;
      env.host.write(ctx_reg(MASTER_PORT, TB_EVENT, 16'h00), ROLE_DISABLED);
      run_until_idle(5_000);
      for (int i = first_generated; i < env.cpu_out.frames.size(); i++) begin
        fz_bytes_t body = env.cpu_out.frames[i].data;
        fz_parsed parsed = parse_frame(body);
        if (!parsed.is_ptp) continue;
        if (parsed.ptp.msg_type == MSG_SYNC && parsed.ptp.domain == DOMAINS[TB_EVENT] && sync_index < 0) sync_index = i;
        if (parsed.ptp.msg_type == MSG_DELAY_RESP && parsed.ptp.sequence_id == 16'd300) answer_index = i;
      end
      env.checks.check(sync_index >= 0 && answer_index == sync_index + 1 &&
                       env.cpu_out.frames[answer_index].first_cycle == env.cpu_out.frames[sync_index].last_cycle + 1,
                       $sformatf("Delay_Resp taken behind a stalled Sync leaves right after it (frames %0d and %0d)",
                                 sync_index, answer_index));
    end

    for (int p = 0; p < NUM_PORTS; p++)
    foreach (env.pcs_tx_mon[p].frames[i])
    if (!fcs_ok(env.pcs_tx_mon[p].frames[i].data))
      env.mark_bad_xgmii(env.pcs_tx_mon[p].frames[i].tag, "FCS spoiled in the post-reset drain window");
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
