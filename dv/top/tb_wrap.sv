module tb_wrap;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

  localparam int PORT = 0;
  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd0;
  localparam int DELAY_REQ_INTERVAL = 4000;
  localparam int FIRST_DELAY_REQ = 3000;
  localparam int SYNC_INTERVAL = 6000;
  localparam int PENDING_LIMIT = 2;
  localparam int STEP = 600;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_master master;
  fz_config_writer writer;
  fz_meas_t seen_meas[$];

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running && dut.u_servo.i_meas_valid && dut.u_servo.o_meas_ready) seen_meas.push_back(dut.u_servo.i_meas);
  end
`endif

  typedef enum int {
    ACT_SYNC,
    ACT_SYNC_ONE_STEP,
    ACT_SYNC_HOLD,
    ACT_RELEASE,
    ACT_FOREIGN,
    ACT_DUPLICATE,
    ACT_SET_SEQ,
    ACT_SYNC_BAD_BODY,
    ACT_QUIET
  } action_e;

  typedef struct {
    action_e action;
    int value;
  } step_t;

  // messages sent in the window after each Delay_Req, in order
  step_t script[$][$];

  function automatic void add(int window, action_e action, int value = 0);
    step_t item = '{action: action, value: value};
    while (script.size() <= window) begin
      step_t empty[$];
      script.push_back(empty);
    end
    script[window].push_back(item);
  endfunction

  // the wrap of design review finding 8, the exchange model's cases and identity checks
  function automatic void build_script();
    add(0, ACT_SET_SEQ, 65532);
    add(0, ACT_SYNC);
    add(1, ACT_SYNC);
    add(2, ACT_SYNC_HOLD);
    add(3, ACT_SYNC);
    add(3, ACT_RELEASE);
    add(4, ACT_SYNC_HOLD);
    add(4, ACT_FOREIGN);
    add(4, ACT_RELEASE);
    add(5, ACT_SYNC_ONE_STEP);
    add(5, ACT_DUPLICATE);
    add(6, ACT_SYNC);
    add(7, ACT_SYNC_HOLD);
    add(8, ACT_QUIET);
    add(9, ACT_QUIET);
    add(10, ACT_QUIET);
    add(11, ACT_QUIET);
    add(11, ACT_RELEASE);
    add(12, ACT_SYNC);
    add(13, ACT_SYNC);
    add(14, ACT_SYNC_BAD_BODY);
    add(15, ACT_SYNC);
  endfunction

  fz_xgmii_frame last_sync_word;

  function automatic void act(step_t item, longint unsigned edge_number);
    case (item.action)
      ACT_SET_SEQ: master.sync_sequence = 16'(item.value);
      ACT_SYNC, ACT_SYNC_HOLD, ACT_SYNC_ONE_STEP, ACT_SYNC_BAD_BODY: begin
        master.two_step = item.action != ACT_SYNC_ONE_STEP;
        master.hold_follow_up = item.action == ACT_SYNC_HOLD;
        master.bad_two_step_body = item.action == ACT_SYNC_BAD_BODY;
        master.send_sync(env.rx_gen[PORT], edge_number);
        last_sync_word = env.rx_gen[PORT].queue[env.rx_gen[PORT].queue.size() -
                                                ((master.two_step && !master.hold_follow_up) ? 2 : 1)];
        master.hold_follow_up = 0;
        master.bad_two_step_body = 0;
      end
      ACT_RELEASE: master.release_held(env.rx_gen[PORT], edge_number);
      ACT_FOREIGN: master.send_foreign_follow_up(env.rx_gen[PORT], master.sync_sequence - 1, edge_number);
      ACT_DUPLICATE: begin
        fz_xgmii_frame copy = new();
        copy.data = last_sync_word.data;
        copy.not_before = edge_number;
        env.rx_gen[PORT].push(copy);
      end
      default: ;
    endcase
  endfunction

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    cfg.port[PORT].enable = 1;
    cfg.port[PORT].rx_latency = 32'h0010_0000;
    cfg.port[PORT].tx_latency = 32'h0012_0000;
    cfg.port[PORT].asymmetry = -32'sd40_000;
    cfg.ctx[PORT][TB].role = ROLE_SLAVE;
    cfg.ctx[PORT][TB].sync_interval = SYNC_INTERVAL;
    cfg.ctx[PORT][TB].pending_limit = 4'(PENDING_LIMIT);
    cfg.ctx[PORT][TB].sync_phase = FIRST_DELAY_REQ;
    cfg.ctx[PORT][TB].delay_req_interval = DELAY_REQ_INTERVAL;
    cfg.ctx[PORT][TB].parent = {master.clock_id, master.port_num};
  endfunction

  typedef struct {
    longint unsigned edge_number;
    int kind;
    fz_xgmii_frame frame;
  } event_t;

  // feeds the slave model in wire order; events are far enough apart that the order holds
  function automatic void predict(ref fz_meas_t expected[$], ref int identity);
    fz_slave_model slave = new();
    event_t events[$];
    longint unsigned last_accept = 0;
    slave.parent = {master.clock_id, master.port_num};
    slave.own = {cfg.global_cfg.clock_id, 16'(PORT + 1)};
    slave.asymmetry = cfg.port[PORT].asymmetry;
    slave.tb = TB;
    foreach (env.rx_in_mon[PORT].frames[i]) begin
      event_t item = '{
          edge_number: env.rx_in_mon[PORT].frames[i].start_cycle,
          kind: 0,
          frame: env.rx_in_mon[PORT].frames[i]
      };
      events.push_back(item);
    end
    foreach (env.pcs_tx_mon[PORT].frames[i]) begin
      event_t item = '{
          edge_number: env.pcs_tx_mon[PORT].frames[i].start_cycle,
          kind: 1,
          frame: env.pcs_tx_mon[PORT].frames[i]
      };
      events.push_back(item);
    end
    events.sort(item) with (item.edge_number);
    foreach (events[i]) begin
      fz_bytes_t data = events[i].frame.data;
      fz_bytes_t body = data;
      fz_parsed  parsed;
      if (events[i].edge_number - last_accept > 2 * SYNC_INTERVAL + 1000 && slave.last_valid) slave.clear_pending();
      repeat (4) void'(body.pop_back());
      parsed = parse_frame(body);
      if (!parsed.is_ptp || !fcs_ok(data)) continue;
      if (events[i].kind == 1) begin
        fz_drain_t   drain = '0;
        fz_tx_result request = tx_model.predict(PORT, data, 0, cfg, events[i].frame.capture, drain);
        if (parsed.ptp.msg_type != 4'h1) continue;
        slave.on_launch(parsed.ptp.sequence_id);
        slave.on_t3(parsed.ptp.sequence_id, request.insert, request.entry.ts, request.entry.epoch);
      end else begin
        case (parsed.ptp.msg_type)
          4'h0: begin
            fz_rx_result sync = rx_model.predict(PORT, data, 0, cfg, events[i].frame.capture, 0);
            bit accepted_before = slave.last_valid && slave.last_seq == parsed.ptp.sequence_id;
            slave.on_sync(parsed.ptp, sync.insert, sync.entry);
            if (slave.last_valid && slave.last_seq == parsed.ptp.sequence_id && !accepted_before)
              last_accept = events[i].edge_number;
          end
          4'h8: slave.on_follow_up(parsed.ptp);
          4'h9: slave.on_delay_resp(parsed.ptp);
          default: ;
        endcase
      end
    end
    expected = slave.measurements;
    identity = slave.identity_discards;
  endfunction

  task automatic run_test();
    int window = 0;
    int tx_seen = 0;
    fz_meas_t expected[$];
    int identity_expected;
    harness_setup("tb_wrap");
    watchdog_edges = RESET_DRAIN_CYCLES + 300_000;
    rx_model = new();
    tx_model = new();
    master = new();
    master.domain = DOMAIN;
    master.clock.offset_ns = 3.0e9 + $urandom_range(0, 999_999);
    master.clock.ppm = -25.0;
    setup_config();
    build_script();
    writer = new(env.host);
    env.use_switch = 1;
    run_edges(12);
    cfg.ctx[PORT][TB].role = ROLE_DISABLED;
    writer.all(cfg, NUM_PORTS);
    run_until_idle(30_000);
    wait_reset_drain();
    cfg.ctx[PORT][TB].role = ROLE_SLAVE;
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_SLAVE);
    run_until_idle(2_000);
    tx_seen = env.pcs_tx_mon[PORT].frames.size();

    // answer every Delay_Req and play the script window by window
    while (window < script.size()) begin
      run_edges(1);
      if (env.edge_count > watchdog_edges - 1000) break;
      while (tx_seen < env.pcs_tx_mon[PORT].frames.size()) begin
        fz_xgmii_frame request = env.pcs_tx_mon[PORT].frames[tx_seen];
        tx_seen++;
        if (master.answer(env.rx_gen[PORT], request.data, request.start_cycle)) begin
          foreach (script[window][i]) act(script[window][i], request.start_cycle + 800 + STEP * i);
          window++;
        end
      end
    end
    run_edges(2 * DELAY_REQ_INTERVAL);
    env.host.write(ctx_reg(PORT, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);
    run_edges(DELAY_REQ_INTERVAL);

    predict(expected, identity_expected);
    env.checks.check(window == script.size(), $sformatf("script played %0d windows of %0d", window, script.size()));
    env.checks.check(seen_meas.size() == expected.size(), $sformatf(
                     "%0d measurements taken, model %0d", seen_meas.size(), expected.size()));
    foreach (expected[i]) begin
      if (i >= seen_meas.size()) break;
      env.checks.check(seen_meas[i] == expected[i], $sformatf(
                       "measurement %0d: seen %p model %p", i, seen_meas[i], expected[i]));
    end
    writer.read_counters(1);
    run_until_idle(20_000);
    foreach (env.host.done[i])
      if (env.host.done[i].op.tag == 2000 + GCNT_IDENTITY_DISCARD)
        env.checks.check(env.host.done[i].rdata == identity_expected, $sformatf(
                         "IDENTITY_DISCARD %0d, model %0d", env.host.done[i].rdata, identity_expected));
    env.checks.note($sformatf("%0d exchanges predicted, %0d identity discards", expected.size(), identity_expected));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
