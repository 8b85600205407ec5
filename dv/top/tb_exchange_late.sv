module tb_exchange_late;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

  localparam int SLAVE_PORT = 0;
  localparam int MASTER_PORT = 1;
  localparam int TB = 0;
  localparam int MASTER_TB = 1;
  localparam logic [7:0] DOMAIN = 8'd20;
  localparam logic [7:0] MASTER_DOMAIN = 8'd21;

  // Own two-step Syncs sent through the master port while the generated stream is held. Their
  // Follow_Ups cannot leave, so they hold the exchange unit's four lookups and the generator's three
  // frames, and every later notification for the exchange unit waits in its bank.
  localparam int SYNCS = 12;
  localparam int SYNC_GAP = 30;
  localparam int FIRST_DELAY_REQ = 1_500;
  localparam int LONG_INTERVAL = 12_000;
  localparam int SHORT_INTERVAL = 3_000;
  localparam longint unsigned SWITCH_HOLD = 64'd1_000_000_000;

  typedef enum int {
    CASE_LATE_T3,
    CASE_T3_MISS,
    CASE_STALE_T3
  } case_e;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_master master;
  fz_config_writer writer;

  fz_meas_t seen_meas[$];
  fz_meas_t expected_meas[$];
  int identity_expected;
  int syncs_injected;

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running && dut.u_servo.i_meas_valid && dut.u_servo.o_meas_ready) seen_meas.push_back(dut.u_servo.i_meas);
  end
`endif

  `include "fz_tb_tasks.svh"

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    cfg.tb[TB].source_port = SLAVE_PORT;
    cfg.tb[MASTER_TB].map_valid = 1;
    cfg.tb[MASTER_TB].domain = MASTER_DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 16, 1 << 22));
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | p;
      for (int t = 0; t < NUM_DOMAINS; t++) cfg.ctx[p][t].sync_phase = 32'h7FFF_FFFF;
    end
    cfg.port[SLAVE_PORT].asymmetry = 32'($signed($urandom_range(0, 1 << 20)) - (1 << 19));

    // the master context only makes the injected Syncs own, and launches nothing itself
    cfg.ctx[MASTER_PORT][MASTER_TB].role = ROLE_MASTER;
    cfg.ctx[MASTER_PORT][MASTER_TB].two_step = 1;

    cfg.ctx[SLAVE_PORT][TB].role = ROLE_DISABLED;
    cfg.ctx[SLAVE_PORT][TB].sync_interval = 200_000;
    cfg.ctx[SLAVE_PORT][TB].sync_phase = FIRST_DELAY_REQ;
    cfg.ctx[SLAVE_PORT][TB].delay_req_interval = LONG_INTERVAL;
    cfg.ctx[SLAVE_PORT][TB].parent = {master.clock_id, master.port_num};
  endfunction

  function automatic fz_bytes_t expected_delay_req(int seq_number);
    fz_gen_desc_t desc = '0;
    desc.kind = GEN_DELAY_REQ;
    desc.port = fz_port_t'(SLAVE_PORT);
    desc.tb = fz_tb_t'(TB);
    desc.sequence_id = 16'(seq_number);
    desc.log_interval = 8'h7F;
    return gen_frame(cfg, desc);
  endfunction

  // register access that waits for the host only, since a frame held in the switch keeps the
  // inputs busy
  task automatic wait_host();
    longint unsigned start = env.edge_count;
    while (!env.host.idle()) begin
      run_edges(1);
      if (env.edge_count - start > 5_000) $fatal(1, "tb_exchange_late: register access not answered");
    end
  endtask

  task automatic read_now(logic [15:0] address, output logic [31:0] value);
    int first = env.host.done.size();
    env.host.read(address, 7000);
    wait_host();
    value = env.host.done[first].rdata;
  endtask

  task automatic check_occupancy(int expected, string what);
    logic [31:0] value;
    read_now(store_occupancy(SLAVE_PORT), value);
    env.checks.check(value[7:0] == 8'(expected), $sformatf(
                     "%s: STORE_OCCUPANCY of port %0d reads %0d, expected %0d", what, SLAVE_PORT, value[7:0], expected
                     ));
  endtask

  task automatic write_enable(bit enable);
    fz_port_cfg_t port_cfg = cfg.port[SLAVE_PORT];
    env.host.write(port_reg(SLAVE_PORT, 16'h00), {
                   28'd0, port_cfg.peer_two_step, port_cfg.peer_enable, port_cfg.sw_timestamps, enable});
    wait_host();
  endtask

  // the first frame of one message type on a monitor from index first, or -1
  function automatic int find_frame(fz_xgmii_mon monitor, int first, logic [3:0] msg_type);
    for (int i = first; i < monitor.frames.size(); i++) begin
      fz_parsed parsed = parse_with_fcs(monitor.frames[i].data);
      if (parsed.is_ptp && parsed.ptp.msg_type == msg_type) return i;
    end
    return -1;
  endfunction

  task automatic wait_frame(fz_xgmii_mon monitor, int first, logic [3:0] msg_type, longint unsigned limit,
                            output int index);
    longint unsigned start = env.edge_count;
    index = find_frame(monitor, first, msg_type);
    while (index < 0 && env.edge_count - start < limit) begin
      run_edges(1);
      index = find_frame(monitor, first, msg_type);
    end
  endtask

  task automatic wait_generated_delay_req(int first, longint unsigned limit, output int index);
    longint unsigned start = env.edge_count;
    index = -1;
    while (index < 0) begin
      for (int i = first; i < env.cpu_out.frames.size(); i++) begin
        fz_bytes_t data = env.cpu_out.frames[i].data;
        fz_parsed  parsed = parse_frame(data);
        if (parsed.is_ptp && parsed.ptp.msg_type == MSG_DELAY_REQ && env.cpu_out.frames[i].port == SLAVE_PORT) begin
          index = i;
          break;
        end
      end
      if (index >= 0) break;
      run_edges(1);
      if (env.edge_count - start > limit) break;
    end
  endtask

  function automatic void release_switch(int port);
    foreach (env.tx_gen[port].queue[i]) env.tx_gen[port].queue[i].not_before = env.edge_count;
  endfunction

  function automatic fz_ptp_msg sent_message(fz_xgmii_frame frame);
    fz_parsed parsed = parse_with_fcs(frame.data);
    return parsed.ptp;
  endfunction

  // the slave context model fed in the order in which the context meets the events
  function automatic void model_sync(fz_slave_model slave, fz_xgmii_frame frame);
    fz_rx_result sync = rx_model.predict(SLAVE_PORT, frame.data, 0, cfg, frame.capture, 0);
    slave.on_sync(sync.ptp, sync.insert, sync.entry);
  endfunction

  function automatic void model_t3(fz_slave_model slave, fz_xgmii_frame frame, bit hit);
    fz_drain_t   drain = '0;
    fz_tx_result request = tx_model.predict(SLAVE_PORT, frame.data, 0, cfg, frame.capture, drain);
    env.checks.check(request.insert, $sformatf(
                     "Delay_Req %0d inserted for the exchange unit", request.parsed.ptp.sequence_id));
    slave.on_t3(request.parsed.ptp.sequence_id, hit && request.insert, request.entry.ts, request.entry.epoch);
  endfunction

  // every injected Sync has its Follow_Up, as the model builds it, after the stream moves again
  function automatic void check_follow_ups(int first_sync, longint unsigned release_edge, string what);
    int found = 0;
    for (int i = first_sync; i < env.pcs_tx_mon[MASTER_PORT].frames.size(); i++) begin
      fz_xgmii_frame sync = env.pcs_tx_mon[MASTER_PORT].frames[i];
      fz_tx_result predicted = tx_model.predict(MASTER_PORT, sync.data, 0, cfg, sync.capture, '0);
      fz_gen_desc_t desc = '0;
      fz_bytes_t expected;
      bit match = 0;
      if (!predicted.parsed.is_ptp || predicted.parsed.ptp.msg_type != MSG_SYNC) continue;
      desc.kind = GEN_FOLLOW_UP;
      desc.port = fz_port_t'(MASTER_PORT);
      desc.tb = fz_tb_t'(MASTER_TB);
      desc.sequence_id = predicted.parsed.ptp.sequence_id;
      desc.log_interval = cfg.ctx[MASTER_PORT][MASTER_TB].log_sync_interval;
      desc.correction = predicted.parsed.ptp.correction;
      desc.timestamp = predicted.egress;
      expected = gen_frame(cfg, desc);
      foreach (env.cpu_out.frames[j])
      if (env.cpu_out.frames[j].port == MASTER_PORT && env.cpu_out.frames[j].data == expected &&
          env.cpu_out.frames[j].first_cycle > release_edge)
        match = 1;
      found += match;
    end
    env.checks.check(found == SYNCS, $sformatf(
                     "%s: %0d of %0d held Syncs have their Follow_Up after the release", what, found, SYNCS));
  endfunction

  function automatic fz_slave_model new_slave();
    fz_slave_model slave = new();
    slave.parent = {master.clock_id, master.port_num};
    slave.own = {cfg.global_cfg.clock_id, 16'(SLAVE_PORT + 1)};
    slave.asymmetry = cfg.port[SLAVE_PORT].asymmetry;
    slave.tb = TB;
    return slave;
  endfunction

  task automatic run_case(case_e kind);
    string what = kind.name();
    fz_slave_model slave = new_slave();
    int rx_first = env.rx_in_mon[SLAVE_PORT].frames.size();
    int tx_first = env.pcs_tx_mon[SLAVE_PORT].frames.size();
    int sync_first = env.pcs_tx_mon[MASTER_PORT].frames.size();
    int cpu_first = env.cpu_out.frames.size();
    int meas_first = seen_meas.size();
    int generated;
    int request_index;
    int later_index = -1;
    fz_xgmii_frame syncs[$];
    fz_ptp_msg responses[$];
    longint unsigned launch_seen;
    longint unsigned release_edge;
    longint unsigned interval = kind == CASE_STALE_T3 ? SHORT_INTERVAL : LONG_INTERVAL;
    fz_xgmii_frame request;

    // the context restarts, so its Delay_Req sequenceIds start at zero
    cfg.ctx[SLAVE_PORT][TB].delay_req_interval = 32'(interval);
    env.host.write(ctx_reg(SLAVE_PORT, TB, 16'h10), 32'(interval));
    env.host.write(ctx_reg(SLAVE_PORT, TB, 16'h00), ROLE_SLAVE);
    wait_host();
    env.switch_model.generated_delay = SWITCH_HOLD;
    master.send_sync(env.rx_gen[SLAVE_PORT], env.edge_count + 300);

    // Delay_Req 0 waits in the switch
    wait_generated_delay_req(cpu_first, FIRST_DELAY_REQ + 1_000, generated);
    env.checks.check(generated >= 0, $sformatf("%s: Delay_Req 0 generated", what));
    if (generated < 0) return;
    launch_seen = env.cpu_out.frames[generated].first_cycle;
    env.checks.check(env.cpu_out.frames[generated].data == expected_delay_req(0), $sformatf(
                     "%s: Delay_Req 0 equals the model", what));

    // the generated stream is held and the exchange unit's lookups fill with Follow_Ups
    env.cpu_out.ready_percent = 0;
    for (int i = 0; i < SYNCS; i++)
      env.queue_tx(MASTER_PORT, own_sync_frame(cfg, MASTER_PORT, MASTER_TB, 16'(syncs_injected++)), SYNC_GAP);
    run_edges(SYNCS * (SYNC_GAP + 30) + 200);

    release_switch(SLAVE_PORT);
    env.switch_model.generated_delay = 1;
    wait_frame(env.pcs_tx_mon[SLAVE_PORT], tx_first, MSG_DELAY_REQ, 2_000, request_index);
    env.checks.check(request_index >= 0, $sformatf("%s: Delay_Req 0 on the link", what));
    if (request_index < 0) return;
    request = env.pcs_tx_mon[SLAVE_PORT].frames[request_index];
    run_edges(200);
    check_occupancy(1, {what, ", t3 held in the store"});

    case (kind)
      CASE_LATE_T3: begin
        fz_slave_model early = new();
        fz_xgmii_frame copy = new();
        logic [31:0] identity;
        master.response_cycles = 100;
        void'(master.answer(env.rx_gen[SLAVE_PORT], request.data, request.start_cycle));
        copy.data = env.rx_gen[SLAVE_PORT].queue[$].data;
        copy.not_before = env.edge_count + 250;
        env.rx_gen[SLAVE_PORT].push(copy);
        run_edges(1_000);
        check_occupancy(1, {what, ", Delay_Resp taken and t3 still held"});

        // the copy counts as a second response only if the first was taken before t3
        early.parent = slave.parent;
        early.own = slave.own;
        early.on_launch(16'd0);
        for (int i = rx_first; i < env.rx_in_mon[SLAVE_PORT].frames.size(); i++) begin
          fz_ptp_msg message = sent_message(env.rx_in_mon[SLAVE_PORT].frames[i]);
          if (message.msg_type == MSG_DELAY_RESP) early.on_delay_resp(message);
        end
        read_now(global_counter(GCNT_IDENTITY_DISCARD), identity);
        env.checks.check(identity == identity_expected + early.identity_discards && early.identity_discards == 1,
                         $sformatf(
                         "%s: IDENTITY_DISCARD %0d while t3 is held, model %0d",
                         what,
                         identity,
                         identity_expected + early.identity_discards
                         ));
      end
      CASE_STALE_T3: begin
        master.response_cycles = 100;
        void'(master.answer(env.rx_gen[SLAVE_PORT], request.data, request.start_cycle));
        run_edges(800);
        check_occupancy(1, {what, ", Delay_Resp taken and t3 still held"});
      end
      CASE_T3_MISS: begin
        write_enable(0);
        run_edges(4);
        write_enable(1);
        check_occupancy(1, {what, ", entry held after the port disable"});
      end
      default: ;
    endcase

    // the next launch replaces the request while its t3 still waits
    if (kind == CASE_STALE_T3) begin
      longint unsigned until_edge = launch_seen + interval + 600;
      if (env.edge_count < until_edge) run_edges(until_edge - env.edge_count);
    end

    env.checks.check(seen_meas.size() == meas_first, $sformatf(
                     "%s: no measurement while t3 is held (%0d seen)", what, seen_meas.size() - meas_first));
    release_edge = env.edge_count;
    env.cpu_out.ready_percent = 100;
    run_edges(2_000);
    check_occupancy(0, {what, ", after the release"});

    case (kind)
      CASE_T3_MISS: begin
        master.response_cycles = 0;
        void'(master.answer(env.rx_gen[SLAVE_PORT], request.data, request.start_cycle));
        run_edges(800);
      end
      CASE_STALE_T3: begin
        wait_frame(env.pcs_tx_mon[SLAVE_PORT], request_index + 1, MSG_DELAY_REQ, 2_000, later_index);
        env.checks.check(later_index >= 0, $sformatf("%s: Delay_Req 1 on the link", what));
        if (later_index >= 0) begin
          fz_xgmii_frame later = env.pcs_tx_mon[SLAVE_PORT].frames[later_index];
          env.checks.check(strip_fcs(later.data) == expected_delay_req(1), $sformatf(
                           "%s: Delay_Req 1 equals the model", what));
          master.response_cycles = 100;
          void'(master.answer(env.rx_gen[SLAVE_PORT], later.data, later.start_cycle));
          run_edges(800);
        end
      end
      default: ;
    endcase
    env.host.write(ctx_reg(SLAVE_PORT, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(1_000);
    check_occupancy(0, {what, ", case ended"});
    check_follow_ups(sync_first, release_edge, what);

    // the model meets the events in the order the hold gives them
    for (int i = rx_first; i < env.rx_in_mon[SLAVE_PORT].frames.size(); i++) begin
      fz_ptp_msg message = sent_message(env.rx_in_mon[SLAVE_PORT].frames[i]);
      if (message.msg_type == MSG_SYNC && syncs.size() == 0) syncs.push_back(env.rx_in_mon[SLAVE_PORT].frames[i]);
      if (message.msg_type == MSG_DELAY_RESP) responses.push_back(message);
    end
    env.checks.check(syncs.size() == 1 && responses.size() == (kind == CASE_T3_MISS ? 1 : 2), $sformatf(
                     "%s: Sync and %0d Delay_Resp sent", what, responses.size()));
    if (syncs.size() != 1 || responses.size() == 0) return;
    model_sync(slave, syncs[0]);
    slave.on_launch(16'd0);
    case (kind)
      CASE_LATE_T3: begin
        foreach (responses[i]) slave.on_delay_resp(responses[i]);
        model_t3(slave, request, 1);
      end
      CASE_T3_MISS: begin
        model_t3(slave, request, 0);
        slave.on_delay_resp(responses[0]);
      end
      CASE_STALE_T3: begin
        slave.on_delay_resp(responses[0]);
        slave.on_launch(16'd1);
        model_t3(slave, request, 1);
        if (later_index >= 0 && responses.size() > 1) begin
          model_t3(slave, env.pcs_tx_mon[SLAVE_PORT].frames[later_index], 1);
          slave.on_delay_resp(responses[1]);
        end
      end
      default: ;
    endcase

    finish_case(what, slave, meas_first);
  endtask

  // measurements and IDENTITY_DISCARD of one case against its model
  task automatic finish_case(string what, fz_slave_model slave, int meas_first);
    logic [31:0] identity_seen;
    env.checks.check(
        seen_meas.size() - meas_first == slave.measurements.size(), $sformatf(
        "%s: %0d measurements taken, model %0d", what, seen_meas.size() - meas_first, slave.measurements.size()));
    foreach (slave.measurements[i]) begin
      if (meas_first + i >= seen_meas.size()) break;
      env.checks.check(seen_meas[meas_first+i] == slave.measurements[i], $sformatf(
                       "%s: measurement %0d seen %p model %p", what, i, seen_meas[meas_first+i], slave.measurements[i]
                       ));
    end
    foreach (slave.measurements[i]) expected_meas.push_back(slave.measurements[i]);
    identity_expected += slave.identity_discards;
    read_now(global_counter(GCNT_IDENTITY_DISCARD), identity_seen);
    env.checks.check(identity_seen == identity_expected, $sformatf(
                     "%s: IDENTITY_DISCARD %0d, model %0d", what, identity_seen, identity_expected));
    env.checks.note(
        $sformatf(
        "%s: %0d measurements, %0d identity discards", what, slave.measurements.size(), slave.identity_discards));
  endtask


  // the switch sends the Delay_Req twice, so its request gets a second TX timestamp result before
  // the Delay_Resp
  task automatic run_second_t3();
    string what = "CASE_SECOND_T3";
    fz_slave_model slave = new_slave();
    int rx_first = env.rx_in_mon[SLAVE_PORT].frames.size();
    int tx_first = env.pcs_tx_mon[SLAVE_PORT].frames.size();
    int cpu_first = env.cpu_out.frames.size();
    int meas_first = seen_meas.size();
    int generated;
    int first_index;
    int copy_index = -1;
    int sync_index;
    int response_index;
    fz_xgmii_frame copy = new();

    cfg.ctx[SLAVE_PORT][TB].delay_req_interval = LONG_INTERVAL;
    env.host.write(ctx_reg(SLAVE_PORT, TB, 16'h10), LONG_INTERVAL);
    env.host.write(ctx_reg(SLAVE_PORT, TB, 16'h00), ROLE_SLAVE);
    wait_host();
    master.send_sync(env.rx_gen[SLAVE_PORT], env.edge_count + 300);
    wait_generated_delay_req(cpu_first, FIRST_DELAY_REQ + 1_000, generated);
    env.checks.check(generated >= 0, $sformatf("%s: Delay_Req 0 generated", what));
    if (generated < 0) return;
    copy.data = with_fcs(env.cpu_out.frames[generated].data);
    copy.not_before = env.edge_count + 300;
    env.tx_gen[SLAVE_PORT].push(copy);
    wait_frame(env.pcs_tx_mon[SLAVE_PORT], tx_first, MSG_DELAY_REQ, 1_000, first_index);
    if (first_index >= 0) wait_frame(env.pcs_tx_mon[SLAVE_PORT], first_index + 1, MSG_DELAY_REQ, 1_000, copy_index);
    env.checks.check(first_index >= 0 && copy_index >= 0, $sformatf("%s: Delay_Req 0 twice on the link", what));
    if (copy_index < 0) return;
    run_edges(300);
    master.response_cycles = 0;
    void'(master.answer(
        env.rx_gen[SLAVE_PORT],
        env.pcs_tx_mon[SLAVE_PORT].frames[first_index].data,
        env.pcs_tx_mon[SLAVE_PORT].frames[first_index].start_cycle
    ));
    run_edges(800);
    env.host.write(ctx_reg(SLAVE_PORT, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(1_000);

    sync_index = find_frame(env.rx_in_mon[SLAVE_PORT], rx_first, MSG_SYNC);
    response_index = find_frame(env.rx_in_mon[SLAVE_PORT], rx_first, MSG_DELAY_RESP);
    env.checks.check(sync_index >= 0 && response_index >= 0, $sformatf("%s: Sync and Delay_Resp sent", what));
    if (sync_index < 0 || response_index < 0) return;
    model_sync(slave, env.rx_in_mon[SLAVE_PORT].frames[sync_index]);
    slave.on_launch(16'd0);
    model_t3(slave, env.pcs_tx_mon[SLAVE_PORT].frames[first_index], 1);
    model_t3(slave, env.pcs_tx_mon[SLAVE_PORT].frames[copy_index], 1);
    slave.on_delay_resp(sent_message(env.rx_in_mon[SLAVE_PORT].frames[response_index]));
    finish_case(what, slave, meas_first);
  endtask

  task automatic run_test();
    harness_setup("tb_exchange_late");
    watchdog_edges = RESET_DRAIN_CYCLES + 150_000;
    rx_model = new();
    tx_model = new();
    master = new();
    master.domain = DOMAIN;
    master.clock.offset_ns = 2.5e9 + $urandom_range(0, 999_999);
    master.clock.ppm = 15.0;
    setup_config();
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    wait_reset_drain();

    // the models read the role that the context holds while its frames pass
    cfg.ctx[SLAVE_PORT][TB].role = ROLE_SLAVE;

    run_case(CASE_LATE_T3);
    run_case(CASE_T3_MISS);
    run_case(CASE_STALE_T3);
    run_second_t3();

    writer.read_counters(NUM_PORTS);
    run_until_idle(20_000);
    env.checks.check(global_value(GCNT_IDENTITY_DISCARD) == identity_expected, $sformatf(
                     "IDENTITY_DISCARD %0d, model %0d", global_value(GCNT_IDENTITY_DISCARD), identity_expected));
    env.checks.check(global_value(GCNT_NOTE_OVERFLOW) == 0 && global_value(GCNT_EPOCH_DISCARD) == 0,
                     "NOTE_OVERFLOW and EPOCH_DISCARD read zero");
    for (int p = 0; p < NUM_PORTS; p++)
      env.checks.check(counter_value(p, CNT_TS_DUPLICATE) == 0 && counter_value(p, CNT_TS_OVERFLOW
                       ) == 0 && counter_value(p, CNT_TS_AGED) == 0, $sformatf(
                       "port %0d: no store insert refused or aged", p));
    env.checks.note($sformatf("%0d measurements in all, %0d identity discards", expected_meas.size(), identity_expected
                    ));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
