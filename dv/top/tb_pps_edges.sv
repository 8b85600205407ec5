`ifndef PPS_TOP
`define PPS_TOP tb_pps_edges
`endif

module `PPS_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  `include "tb_irq.svh"

`ifndef PPS_CASE
  `define PPS_CASE 1
`endif

  localparam int CASE = `PPS_CASE;
  localparam int TB_SERVO = 2;
  localparam int FILTER = 4;
  localparam logic [29:0] WINDOW_NS = 30'd999_950_000;
  localparam int PERIOD = 20_000;
  localparam int PULSES = 12;

  fz_cfg_t cfg;
  fz_config_writer writer;
  fz_meas_t seen_pps_meas[$];

  task automatic configure();
    harness_setup($sformatf("tb_pps_edges_%0d", CASE));
    watchdog_edges = RESET_DRAIN_CYCLES + 1_000_000;
    writer = new(env.host);
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].map_valid = 1;
      cfg.tb[t].domain = 8'(30 + t);
    end
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    env.time_checker.domains_follow_free = 0;
  endtask

  // time-base commands through the shadow registers
  task automatic set_time(int tb, longint unsigned sec, int ns);
    env.host.write(tb_reg(tb, 16'h40), 32'(sec >> 32));
    env.host.write(tb_reg(tb, 16'h44), 32'(sec));
    env.host.write(tb_reg(tb, 16'h48), 32'(ns));
    env.host.write(tb_reg(tb, 16'h4C), 32'd0);
  endtask

  task automatic step_value(int tb, bit neg, int ns);
    env.host.write(tb_reg(tb, 16'h50), {neg, 31'd0});
    env.host.write(tb_reg(tb, 16'h54), 32'd0);
    env.host.write(tb_reg(tb, 16'h58), 32'(ns));
    env.host.write(tb_reg(tb, 16'h5C), 32'd0);
  endtask

  task automatic command(logic [31:0] bits);
    env.host.write(REG_TB_COMMAND, bits);
    run_until_idle(5_000);
  endtask

  // outputs: every cycle of every output against the crossings that the time bus shows
  bit output_check_on;
  bit have_before;
  fz_time_bus_t bus_before;
  int remaining[NUM_DOMAINS];
  int crossings[NUM_DOMAINS];
  int output_cycles;
  int output_faults;

  always @(posedge clk) begin
    if (env_running && rst_n && output_check_on) begin
      for (int i = 0; i < NUM_DOMAINS; i++) begin
        automatic bit expected = remaining[i] > 0;
        automatic int width = cfg.tb[i].pps_width == 0 ? 1 : int'(cfg.tb[i].pps_width);
        if (pps_out[i] !== expected) begin
          output_faults++;
          if (output_faults <= 10)
            env.checks.check(0, $sformatf(
                             "cycle %0d: o_pps[%0d] is %b, %b expected",
                             env.cycle_of(
                                 env.edge_count
                             ),
                             i,
                             pps_out[i],
                             expected
                             ));
        end
        if (remaining[i] > 0) remaining[i]--;
        if (have_before) begin
          automatic
          int
          crossing = pps_crossing(
              bus_before.dom[i], time_bus_probe.dom[i], cfg.tb[i].pps_compensation
          );
          if (crossing != 0) begin
            remaining[i] = width;
            crossings[i]++;
          end
        end
      end
      bus_before  = time_bus_probe;
      have_before = 1;
      output_cycles++;
    end
  end

  function automatic int threshold_ns(int tb);
    longint c = cfg.tb[tb].pps_compensation >= 30'd1_000_000_000 ? 64'd999_999_999 :
        longint'(cfg.tb[tb].pps_compensation);
    return c > 0 ? int'(1_000_000_000 - c) : 0;
  endfunction

  // set every time base a given distance from its threshold, negative before it
  task automatic place_all(int from_threshold_ns, int seconds);
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      int h = threshold_ns(t);
      longint target = longint'(h) + from_threshold_ns;
      longint sec = 10 + t + seconds;
      if (target < 0) begin
        target += 1_000_000_000;
        sec -= 1;
      end else if (target >= 1_000_000_000) begin
        target -= 1_000_000_000;
        sec += 1;
      end
      set_time(t, 64'(sec), int'(target));
    end
    command(32'h0000_000F);
  endtask

  task automatic case_outputs();
    int before_step[NUM_DOMAINS];
    configure();
    cfg.tb[0].pps_compensation = 0;
    cfg.tb[1].pps_compensation = 1_000;
    cfg.tb[2].pps_compensation = 999_999_999;
    cfg.tb[3].pps_compensation = 30'h3FFF_FFFF;
    cfg.tb[0].pps_width = 1_000;
    cfg.tb[1].pps_width = 1;
    cfg.tb[2].pps_width = 0;
    cfg.tb[3].pps_width = 50_000;
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      cfg.tb[t].pps_enable = 1;
      env.host.write(tb_reg(t, 16'h2C), {2'd0, cfg.tb[t].pps_compensation});
      env.host.write(tb_reg(t, 16'h30), cfg.tb[t].pps_width);
      env.host.write(tb_reg(t, 16'h28), 32'd1);
    end
    run_until_idle(5_000);
    run_edges(20);
    output_check_on = 1;

    // set 30 us before the threshold, then the time base reaches it
    place_all(-30_000, 0);
    run_edges(20_000);

    // a step forward across the threshold
    place_all(-20_000, 1);
    run_edges(2_000);
    for (int t = 0; t < NUM_DOMAINS; t++) step_value(t, 0, 40_000);
    command(32'h0000_00F0);
    run_edges(20_000);

    // just past the threshold, a step back across it, then the threshold again. Time base 1 steps back
    // within one second, the others into the previous second, and neither starts a pulse
    place_all(-1_500, 2);
    run_edges(500);
    foreach (before_step[t]) before_step[t] = crossings[t];
    for (int t = 0; t < NUM_DOMAINS; t++) step_value(t, 1, 2_000);
    command(32'h0000_00F0);
    run_edges(20);
    for (int t = 0; t < NUM_DOMAINS; t++)
      env.checks.check((crossings[t] - before_step[t]) == 0, $sformatf(
                       "time base %0d: %0d crossings from a step back across the threshold",
                       t,
                       crossings[t] - before_step[t]
                       ));
    run_edges(20_000);

    // a fast rate word moves the edge with the time base
    for (int t = 0; t < NUM_DOMAINS; t++) env.host.write(tb_reg(t, 16'h60), 32'sd549_756 * (t + 1));
    command(32'h0000_0F00);
    place_all(-10_000, 3);
    run_edges(20_000);
    output_check_on = 0;

    for (int t = 0; t < NUM_DOMAINS; t++)
      env.checks.check(crossings[t] >= 6, $sformatf(
                       "time base %0d: %0d crossings seen", t, crossings[t]));
    env.checks.check(output_cycles > 0 && output_faults == 0, $sformatf(
                     "%0d cycles of four outputs checked, %0d wrong", output_cycles, output_faults
                     ));
    env.checks.note($sformatf("crossings %p over %0d cycles", crossings, output_cycles));
  endtask

  // inputs: pin levels drawn by the testbench, the filter, window and timestamps from the chapter
  typedef struct {
    longint unsigned edge_number;
    bit level;
  } change_t;

  typedef struct {
    int source;
    longint unsigned key;
  } edge_t;

  change_t plan[3][$];
  edge_t accepted_edges[$];

  function automatic void pulse(int source, longint unsigned start, int width);
    plan[source].push_back('{start, 1});
    plan[source].push_back('{start + 64'(width), 0});
  endfunction

  // accepted rising edges of one input from its pin changes, keyed by the edge whose bus value is the
  // edge's time: the synchronizer shows a pin level two cycles later
  function automatic void filter_edges(int source);
    bit accepted = 0;
    foreach (plan[source][i]) begin
      longint unsigned next_edge = (i + 1 < plan[source].size()) ? plan[source][i+1].edge_number : 64'hFFFF_FFFF_FFFF;
      if (plan[source][i].level == accepted) continue;
      if (next_edge - plan[source][i].edge_number < 64'(FILTER)) continue;
      accepted = plan[source][i].level;
      if (accepted) accepted_edges.push_back('{source, plan[source][i].edge_number + 2});
    end
  endfunction

  task automatic case_inputs();
    localparam logic [31:0] IN_DELAY = 32'd1_234_567;
    longint unsigned base;
    longint unsigned finish;
    bit [2:0] level = 0;
    longint unsigned points[$];
    int next_edge_index = 0;
    bit expected_flag = 0;
    logic [31:0] last_count;
    int window_rejects = 0;
    fz_ts_t [NUM_DOMAINS-1:0] expected_stamps[$];
    fz_epoch_t [NUM_DOMAINS-1:0] expected_epochs[$];
    int expected_sources[$];
    fz_meas_t expected_meas[$];
    int records = 0;
    int read_state = 0;
    int tag = 5000;
    int first_tag;
    logic [31:0] words[INPUT_TS_WORDS];

    configure();
    cfg.tb[TB_SERVO].servo_enable = 1;
    cfg.tb[TB_SERVO].source_pps   = 1;
    cfg.tb[TB_SERVO].servo.window = 7'd4;
    writer.servo(TB_SERVO, cfg.tb[TB_SERVO]);
    env.host.write(REG_PPS_IN_CTRL, {16'd0, 8'(FILTER), 5'd0, 2'b11, 1'b1});
    env.host.write(REG_PPS_WINDOW, {2'd0, WINDOW_NS});
    env.host.write(REG_PPS_IN_DELAY, IN_DELAY);
    run_until_idle(5_000);
    run_edges(100);

    // the 1PPS source with jitter, a missing pulse, glitches ahead of the edge, a low glitch inside a
    // pulse and a pulse outside the window; the events between, once all three together
    base = env.edge_count + 2_000;
    for (int k = 0; k < PULSES; k++) begin
      longint unsigned rise = base + 64'(k) * PERIOD + 64'($urandom_range(0, 20));
      case (k)
        2: ;
        3: begin
          pulse(0, rise - 50, FILTER - 1);
          pulse(0, rise, 600);
        end
        4: begin
          pulse(0, rise - 80, 2);
          pulse(0, rise, 600);
        end
        5: begin
          pulse(0, rise - 30, 8);
          pulse(0, rise, 600);
        end
        6: begin
          pulse(0, rise, 300);
          pulse(0, rise + 302, 300);
        end
        7: begin
          pulse(0, rise, 600);
          pulse(0, rise + PERIOD / 2, 600);
        end
        default: pulse(0, rise, 600);
      endcase
      if (k == 8) begin
        pulse(1, rise, 100);
        pulse(2, rise, 100);
      end else begin
        pulse(1, rise + 5_000, 100);
        pulse(2, rise + 6_900, 2);
        pulse(2, rise + 7_000, FILTER);
      end
    end
    for (int source = 0; source < 3; source++) filter_edges(source);
    accepted_edges.sort with (item.key * 4 + 64'(item.source));

    // pin levels into the environment, in edge order
    for (int source = 0; source < 3; source++)
      foreach (plan[source][i]) points.push_back(plan[source][i].edge_number);
    points.sort();
    foreach (points[i]) begin
      for (int source = 0; source < 3; source++)
      foreach (plan[source][j])
      if (plan[source][j].edge_number == points[i]) level[source] = plan[source][j].level;
      env.input_levels[points[i]] = level;
    end
    env.input_levels_on = 1;

    finish = base + 64'(PULSES + 1) * PERIOD;
    while (env.edge_count < finish || read_state != 0) begin
      run_edges(1);

      // the model's decision one edge after the bus value of an accepted edge is recorded
      while (next_edge_index < accepted_edges.size() && accepted_edges[next_edge_index].key < env.edge_count) begin
        edge_t edge_now = accepted_edges[next_edge_index];
        fz_time_bus_t bus = env.time_bus.at(edge_now.key);
        bit take = 1;
        next_edge_index++;
        if (edge_now.source == 0) begin
          logic [31:0] count_low = bus.count.ns[31:0];
          logic [31:0] distance = count_low - last_count;
          if (expected_flag && !(distance >= 1_000_000_000 - WINDOW_NS && distance <= 1_000_000_000 + WINDOW_NS)) begin
            take = 0;
            window_rejects++;
          end else begin
            expected_flag = 1;
            last_count = count_low;
          end
        end
        if (take) begin
          fz_ts_t [NUM_DOMAINS-1:0] stamps;
          for (int t = 0; t < NUM_DOMAINS; t++) stamps[t] = input_timestamp(bus.dom[t], IN_DELAY);
          expected_stamps.push_back(stamps);
          expected_epochs.push_back(bus.epoch);
          expected_sources.push_back(edge_now.source);
          if (edge_now.source == 0)
            expected_meas.push_back(pps_measurement(
                                    stamps[TB_SERVO], bus.epoch[TB_SERVO], fz_tb_t'(TB_SERVO)));
        end
      end

      // software reads every record: word 0, then the rest with the last word last
      case (read_state)
        0:
        if (env.host.idle() && env.edge_count % 64 == 0) begin
          first_tag = tag;
          env.host.read(REG_INPUT_TS, tag++);
          read_state = 1;
        end
        1:
        if (env.host.idle()) begin
          words[0] = host_value(first_tag);
          if (words[0][31]) begin
            first_tag = tag;
            for (int w = 1; w < INPUT_TS_WORDS; w++) env.host.read(input_ts_reg(w), tag++);
            read_state = 2;
          end else begin
            read_state = 0;
          end
        end
        2:
        if (env.host.idle()) begin
          for (int w = 1; w < INPUT_TS_WORDS; w++) words[w] = host_value(first_tag + w - 1);
          if (records < expected_sources.size())
            check_record(records, words, expected_sources[records], expected_stamps[records],
                         expected_epochs[records]);
          else
            env.checks.check(
                0, $sformatf(
                "record %0d from source %0d that the model does not expect", records, words[0][1:0]
                ));
          records++;
          read_state = 0;
        end
        default: ;
      endcase
    end
    run_edges(2_000);

    env.checks.check(records == expected_sources.size() && records > PULSES, $sformatf(
                     "%0d records read, model %0d", records, expected_sources.size()));
    env.checks.check(window_rejects >= 2, $sformatf(
                     "%0d 1PPS edges outside the window in the model", window_rejects));
    writer.read_counters(NUM_PORTS);
    run_until_idle(100_000);
    env.checks.check(
        host_value(2000 + GCNT_PPS_REJECTED) == 32'(window_rejects), $sformatf(
        "PPS_REJECTED reads %0d, model %0d", host_value(2000 + GCNT_PPS_REJECTED), window_rejects));
    env.checks.check(host_value(2000 + GCNT_EVENT_REJECTED) == 0, $sformatf(
                     "EVENT_REJECTED reads %0d", host_value(2000 + GCNT_EVENT_REJECTED)));

    env.checks.note($sformatf(
                    "%0d records, %0d edges accepted by the filter, %0d outside the window, %0d 1PPS measurements",
                    records,
                    accepted_edges.size(),
                    window_rejects,
                    expected_meas.size()
                    ));

    // the servo of the time base that takes its time from the input
    env.checks.check(seen_pps_meas.size() == expected_meas.size() && expected_meas.size() != 0,
                     $sformatf(
                     "%0d 1PPS measurements taken by the servo, model %0d",
                     seen_pps_meas.size(),
                     expected_meas.size()
                     ));
    foreach (expected_meas[i])
      if (i < seen_pps_meas.size())
        env.checks.check(
            seen_pps_meas[i] == expected_meas[i], $sformatf(
            "1PPS measurement %0d: seen %p model %p", i, seen_pps_meas[i], expected_meas[i]));
  endtask

  // events: no record is read while the two inputs pulse, so the register buffer holds the first
  // report, each input's report register the next one of its own, and later edges are rejected
  task automatic case_events();
    localparam logic [31:0] IN_DELAY = 32'd40_321;
    localparam int GAP = 1_000;
    longint unsigned base;
    longint unsigned finish;
    longint unsigned points[$];
    bit [2:0] level = 0;
    bit buffer_full = 0;
    int report[3] = '{-1, -1, -1};
    int expected_records[$];
    fz_ts_t [NUM_DOMAINS-1:0] stamps[int];
    fz_epoch_t [NUM_DOMAINS-1:0] epochs[int];
    int rejects = 0;
    int records = 0;
    int next_stamp = 0;
    int index = 0;
    int tag = 6000;
    int first_tag;
    logic [31:0] words[INPUT_TS_WORDS];

    configure();
    env.host.write(REG_PPS_IN_CTRL, {16'd0, 8'(FILTER), 5'd0, 2'b11, 1'b0});
    env.host.write(REG_PPS_IN_DELAY, IN_DELAY);
    run_until_idle(5_000);
    run_edges(100);

    // six pulses on event 0, three on event 1 between them, and a last pair in one cycle
    base = env.edge_count + 500;
    for (int k = 0; k < 6; k++) pulse(1, base + 64'(k * GAP), 100 + k);
    for (int k = 0; k < 3; k++) pulse(2, base + 64'(k * GAP + GAP / 2), 50);
    pulse(1, base + 64'(6 * GAP), 100);
    pulse(2, base + 64'(6 * GAP), 100);
    for (int source = 1; source < 3; source++) filter_edges(source);
    accepted_edges.sort with (item.key * 4 + 64'(item.source));

    // the chapter's report registers and the register buffer. Edges are far apart, so a report moves
    // to the empty buffer before the next edge, and the rejections of one cycle count one.
    while (index < accepted_edges.size()) begin
      longint unsigned key = accepted_edges[index].key;
      bit rejected = 0;
      while (index < accepted_edges.size() && accepted_edges[index].key == key) begin
        int source = accepted_edges[index].source;
        if (report[source] >= 0) rejected = 1;
        else report[source] = index;
        index++;
      end
      if (rejected) rejects++;
      if (!buffer_full)
        for (int source = 0; source < 3; source++)
        if (report[source] >= 0) begin
          expected_records.push_back(report[source]);
          report[source] = -1;
          buffer_full = 1;
          break;
        end
    end
    // once software reads, the buffer takes the waiting reports, lowest source first
    for (int source = 0; source < 3; source++)
      if (report[source] >= 0) expected_records.push_back(report[source]);

    // pin levels into the environment, in edge order
    for (int source = 1; source < 3; source++)
      foreach (plan[source][i]) points.push_back(plan[source][i].edge_number);
    points.sort();
    foreach (points[i]) begin
      for (int source = 1; source < 3; source++)
      foreach (plan[source][j])
      if (plan[source][j].edge_number == points[i]) level[source] = plan[source][j].level;
      env.input_levels[points[i]] = level;
    end
    env.input_levels_on = 1;

    // each accepted edge's timestamps while the bus history still holds them
    finish = base + 64'(7 * GAP);
    while (env.edge_count < finish) begin
      run_edges(1);
      while (next_stamp < accepted_edges.size() && accepted_edges[next_stamp].key < env.edge_count) begin
        fz_time_bus_t bus = env.time_bus.at(accepted_edges[next_stamp].key);
        for (int t = 0; t < NUM_DOMAINS; t++)
        stamps[next_stamp][t] = input_timestamp(bus.dom[t], IN_DELAY);
        epochs[next_stamp] = bus.epoch;
        next_stamp++;
      end
    end
    env.checks.check(
        next_stamp == accepted_edges.size() && accepted_edges.size() == 11, $sformatf(
        "%0d of %0d accepted event edges timestamped, 11 planned", next_stamp, accepted_edges.size()
        ));

    // the rejection interrupt, then every record the model keeps, then the counters
    irq_cycle(10, 1'b0, "EVENT_REJECTED");
    for (int attempt = 0; attempt < expected_records.size() + 2; attempt++) begin
      first_tag = tag;
      env.host.read(REG_INPUT_TS, tag++);
      run_until_idle(5_000);
      words[0] = host_value(first_tag);
      if (!words[0][31]) break;
      first_tag = tag;
      for (int w = 1; w < INPUT_TS_WORDS; w++) env.host.read(input_ts_reg(w), tag++);
      run_until_idle(5_000);
      run_edges(5);
      for (int w = 1; w < INPUT_TS_WORDS; w++) words[w] = host_value(first_tag + w - 1);
      if (records < expected_records.size())
        check_record(records, words, accepted_edges[expected_records[records]].source,
                     stamps[expected_records[records]], epochs[expected_records[records]]);
      else
        env.checks.check(
            0, $sformatf(
            "record %0d from source %0d that the model does not expect", records, words[0][1:0]));
      records++;
    end
    env.checks.check(records == expected_records.size() && records == 3, $sformatf(
                     "%0d records read, model %0d", records, expected_records.size()));
    writer.read_counters(NUM_PORTS);
    run_until_idle(100_000);
    env.checks.check(
        rejects == 7 && host_value(2000 + GCNT_EVENT_REJECTED) == 32'(rejects), $sformatf(
        "EVENT_REJECTED reads %0d, model %0d", host_value(2000 + GCNT_EVENT_REJECTED), rejects));
    env.checks.check(host_value(2000 + GCNT_PPS_REJECTED) == 0, $sformatf(
                     "PPS_REJECTED reads %0d", host_value(2000 + GCNT_PPS_REJECTED)));
    env.checks.note($sformatf(
                    "%0d event edges accepted by the filter, %0d records, %0d rejections",
                    accepted_edges.size(),
                    records,
                    rejects
                    ));
  endtask

  // servo commands at the time unit's boundary, labelled with the cycle in which they are presented
  bit command_probe_on;
  longint unsigned command_cycles[$];
  fz_servo_cmd_t commands[$];
  longint unsigned done_cycles[$];
  longint unsigned dropped_cycles[$];

`ifndef FZ_NO_SERVO_PROBE
  always @(negedge clk) begin
    if (env_running && rst_n && command_probe_on) begin
      if (dut.u_phc.i_servo_cmd.valid) begin
        command_cycles.push_back(env.edge_count);
        commands.push_back(dut.u_phc.i_servo_cmd);
      end
      if (dut.u_phc.o_servo_cmd_done) done_cycles.push_back(env.edge_count);
      if (dut.u_phc.o_servo_cmd_dropped) dropped_cycles.push_back(env.edge_count);
    end
  end
`endif

  // servo commands against software commands: the servo of one time base follows the 1PPS input
  // while software writes rate commands for it back to back, and the time chapter drops a servo
  // command exactly when a software command for its time base executes in the same cycle
  task automatic case_servo_drops();
    localparam int DROP_PULSES = 16;
    localparam int HAMMER = PERIOD / 2;
    longint unsigned base;
    longint unsigned points[$];
    bit [2:0] level = 0;
    bit software_cycles[longint unsigned];
    int predicted = 0;
    int answered = 0;
    int steps_taken = 0;
    int writes = 0;

    configure();
    cfg.tb[TB_SERVO].servo_enable = 1;
    cfg.tb[TB_SERVO].source_pps   = 1;
    cfg.tb[TB_SERVO].servo.window = 7'd4;
    writer.servo(TB_SERVO, cfg.tb[TB_SERVO]);
    env.host.write(REG_PPS_IN_CTRL, {16'd0, 8'(FILTER), 5'd0, 2'b00, 1'b1});
    env.host.write(REG_PPS_WINDOW, 32'd0);
    env.host.write(tb_reg(TB_SERVO, 16'h60), 32'd0);
    env.host.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    run_until_idle(5_000);
    run_edges(100);
    command_probe_on = 1;

    base = env.edge_count + 2_000;
    for (int k = 0; k < DROP_PULSES; k++) pulse(0, base + 64'(k * PERIOD), 600);
    foreach (plan[0][i]) points.push_back(plan[0][i].edge_number);
    foreach (points[i]) begin
      level[0] = plan[0][i].level;
      env.input_levels[points[i]] = level;
    end
    env.input_levels_on = 1;

    // rate commands in the first half of every period, none in the second. The writes start one
    // cycle later in each period, so they meet the servo's commands at every phase of their rhythm.
    while (env.edge_count < base + 64'(DROP_PULSES * PERIOD)) begin
      run_edges(1);
      if (env.edge_count > base && (env.edge_count - base) % PERIOD >= (env.edge_count - base) / PERIOD % 4 &&
          (env.edge_count - base) % PERIOD < HAMMER && env.host.idle()) begin
        env.host.write(REG_TB_COMMAND, 32'(1) << (8 + TB_SERVO));
        writes++;
      end
    end
    run_until_idle(5_000);
    run_edges(200);
    command_probe_on = 0;

    // a write executes in the cycle before its response rises
    foreach (env.host.done[i])
      if (env.host.done[i].op.write && env.host.done[i].op.addr == REG_TB_COMMAND &&
        env.host.done[i].op.data[8+TB_SERVO])
        software_cycles[env.host.done[i].cycle-1] = 1;

    foreach (command_cycles[i]) begin
      bit drop = software_cycles.exists(command_cycles[i]);
      bit seen_done = 0;
      bit seen_dropped = 0;
      foreach (done_cycles[j]) if (done_cycles[j] == command_cycles[i] + 1) seen_done = 1;
      foreach (dropped_cycles[j]) if (dropped_cycles[j] == command_cycles[i] + 1) seen_dropped = 1;
      env.checks.check(commands[i].tb == fz_tb_t'(TB_SERVO), $sformatf(
                       "servo command %0d names time base %0d", i, commands[i].tb));
      env.checks.check(seen_dropped == drop && seen_done == !drop, $sformatf(
                       "servo command %0d in cycle %0d: done %0d dropped %0d, the model drops %0d",
                       i,
                       command_cycles[i],
                       seen_done,
                       seen_dropped,
                       drop
                       ));
      if (drop) predicted++;
      else if (commands[i].step) steps_taken++;
      answered++;
    end
    env.checks.check(done_cycles.size() + dropped_cycles.size() == command_cycles.size(), $sformatf(
                     "%0d answers to %0d servo commands",
                     done_cycles.size() + dropped_cycles.size(),
                     command_cycles.size()
                     ));
    env.checks.check(predicted > 0, $sformatf("%0d servo commands met a software command", predicted
                     ));

    // the interrupts of the drops and of a step the servo applied
    irq_cycle(6, 1'b0, "SERVO_CMD_DROPPED");
    env.checks.check(steps_taken > 0, $sformatf("%0d servo steps taken", steps_taken));
    if (steps_taken > 0) irq_cycle(24 + TB_SERVO, 1'b0, "STEPPED");
    writer.read_counters(NUM_PORTS);
    run_until_idle(100_000);
    env.checks.check(host_value(2000 + GCNT_SERVO_CMD_DROPPED) == 32'(predicted), $sformatf(
                     "SERVO_CMD_DROPPED reads %0d, model %0d",
                     host_value(
                         2000 + GCNT_SERVO_CMD_DROPPED
                     ),
                     predicted
                     ));
    env.checks.note($sformatf(
                    "%0d servo commands, %0d dropped by the model, %0d steps taken, %0d software writes",
                    answered,
                    predicted,
                    steps_taken,
                    writes
                    ));
  endtask

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running && rst_n && dut.u_servo.i_pps_meas_valid && dut.u_servo.o_pps_meas_ready)
      seen_pps_meas.push_back(dut.u_servo.i_pps_meas);
  end
`endif

  function automatic logic [31:0] host_value(int wanted);
    logic [31:0] value = '1;
    foreach (env.host.done[i])
    if (!env.host.done[i].op.write && env.host.done[i].op.tag == wanted)
      value = env.host.done[i].rdata;
    return value;
  endfunction

  // the epochs are the bus's in the timestamp cycle, as the stamps are
  function automatic void check_record(int index, logic [31:0] words[INPUT_TS_WORDS], int source,
                                       fz_ts_t [NUM_DOMAINS-1:0] stamps, fz_epoch_t [NUM_DOMAINS-1:0] epochs);
    logic [31:0] expected[INPUT_TS_WORDS];
    input_ts_record(source, stamps, epochs, expected);
    env.checks.check(words[0] == expected[0], $sformatf(
                     "record %0d from source %0d, model %0d (word 0 %08h)", index, words[0][1:0], source, words[0]));
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      fz_ts_t seen;
      fz_epoch_t seen_epoch = {words[13+2*t], words[14+2*t]};
      seen.frac = words[1+3*t][31:16];
      seen.sec  = {words[1+3*t][15:0], words[2+3*t]};
      seen.ns   = words[3+3*t][29:0];
      env.checks.check(
          words[1+3*t] == expected[1+3*t] && words[2+3*t] == expected[2+3*t] && words[3+3*t] == expected[3+3*t],
          $sformatf("record %0d time base %0d: %p, model %p", index, t, seen, stamps[t]));
      env.checks.check(words[13+2*t] == expected[13+2*t] && words[14+2*t] == expected[14+2*t], $sformatf(
                       "record %0d time base %0d: epoch %0d, bus %0d", index, t, seen_epoch, epochs[t]));
    end
  endfunction

  task automatic run_test();
    case (CASE)
      1: case_outputs();
      2: case_inputs();
      3: case_events();
      4: case_servo_drops();
      default: $fatal(1, "tb_pps_edges: no case %0d", CASE);
    endcase
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
