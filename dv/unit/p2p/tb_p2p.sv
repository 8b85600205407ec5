module tb_p2p;
  import fz_pkg::*;

  localparam logic [63:0] CLOCK_ID = 64'h0011_22FF_FE33_4455;
  localparam logic [63:0] PEER_ID = 64'h00AA_BBFF_FECC_DDEE;
  localparam int INTERVAL = 1024;
  localparam longint NS = 64'd65536;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  fz_cfg_t cfg;
  fz_time_bus_t time_bus;
  logic msg_valid;
  logic msg_ready;
  fz_msg_t msg;
  logic note_valid;
  logic note_ready;
  fz_ts_note_t note;
  logic lookup_valid;
  fz_ts_lookup_t lookup;
  logic result_valid;
  fz_ts_result_t result;
  logic req_valid;
  fz_gen_desc_t req_desc;
  logic resp_valid;
  fz_gen_desc_t resp_desc;
  logic fu_valid;
  fz_gen_desc_t fu_desc;
  logic [0:0] link_valid;
  fz_link_delay_t [0:0] link_delay;
  logic [0:0] link_saturated;
  fz_result_count_t [0:0] link_count;
  int results;
  fz_peer_events_t [0:0] events;

  fz_p2p #(
      .NUM_PORTS(1)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_cfg                 (cfg),
      .i_time_bus            (time_bus),
      .i_peer_msg_valid      (msg_valid),
      .o_peer_msg_ready      (msg_ready),
      .i_peer_msg            (msg),
      .i_note_valid          (note_valid),
      .o_note_ready          (note_ready),
      .i_note                (note),
      .o_lookup_valid        (lookup_valid),
      .i_lookup_ready        (1'b1),
      .o_lookup              (lookup),
      .i_result_valid        (result_valid),
      .i_result              (result),
      .o_pdelay_req_valid    (req_valid),
      .i_pdelay_req_ready    (1'b1),
      .o_pdelay_req          (req_desc),
      .o_pdelay_resp_valid   (resp_valid),
      .i_pdelay_resp_ready   (1'b1),
      .o_pdelay_resp         (resp_desc),
      .o_pdelay_resp_fu_valid(fu_valid),
      .i_pdelay_resp_fu_ready(1'b1),
      .o_pdelay_resp_fu      (fu_desc),
      .o_link_delay_valid    (link_valid),
      .o_link_delay          (link_delay),
      .o_link_delay_saturated(link_saturated),
      .o_link_delay_count    (link_count),
      .o_events              (events)
  );

  int checks;
  int errors;
  int seen[8];
  int expected[8];

  localparam int RESP_LOST = 0;
  localparam int RESP_LATE = 1;
  localparam int RESP_DUPLICATE = 2;
  localparam int FU_LOST = 3;
  localparam int FU_LATE = 4;
  localparam int FU_DUPLICATE = 5;
  localparam int FOREIGN = 6;
  localparam int BODY_DISCARD = 7;

  // counter pulses, in the order of the register map
  always @(posedge clk) begin
    if (rst_n) begin
      seen[RESP_LOST] += events[0].resp_lost;
      seen[RESP_LATE] += events[0].resp_late;
      seen[RESP_DUPLICATE] += events[0].resp_duplicate;
      seen[FU_LOST] += events[0].follow_up_lost;
      seen[FU_LATE] += events[0].follow_up_late;
      seen[FU_DUPLICATE] += events[0].follow_up_duplicate;
      seen[FOREIGN] += events[0].foreign;
      seen[BODY_DISCARD] += events[0].body_discard;
    end
  end

  // responder descriptors, always taken
  int resp_seen;
  int fu_seen;
  fz_gen_desc_t resp_last;
  fz_gen_desc_t fu_last;
  always @(posedge clk) begin
    if (rst_n && resp_valid) begin
      resp_seen++;
      resp_last = resp_desc;
    end
    if (rst_n && fu_valid) begin
      fu_seen++;
      fu_last = fu_desc;
    end
  end

  // store: one lookup answered the next cycle with the count the test chose
  logic [63:0] t1_count;
  always @(posedge clk) begin
    result_valid <= rst_n && lookup_valid;
    result <= '{hit: 1'b1, entry: '{ts: '0, epoch: '0, tc_edit: 1'b0, count: t1_count}};
  end

  task automatic check(input bit condition, input string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("tb_p2p: %s", text);
    end
  endtask

  // mean link delay from the peer delay chapter, limited to 1 ms
  function automatic longint expected_delay(input longint t1, input longint t4,
                                            input longint turnaround);
    longint doubled;
    longint mean;
    doubled = t4 - t1 - turnaround;
    mean = doubled >>> 1;
    if (mean > 64'sd65_536_000_000) mean = 64'sd65_536_000_000;
    if (mean < -64'sd65_536_000_000) mean = -64'sd65_536_000_000;
    return mean;
  endfunction

  task automatic launch(output logic [15:0] sequence_id);
    while (!req_valid) @(posedge clk);
    sequence_id = req_desc.sequence_id;
    check(req_desc.kind == GEN_PDELAY_REQ && req_desc.port == '0, "pdelay_req descriptor");
    @(posedge clk);
  endtask

  task automatic egress(input logic [15:0] sequence_id, input longint t1);
    t1_count = t1;
    note = '{
        port: '0,
        key: '{
            tx: 1'b1,
            event_type: EV_PDELAY_REQ,
            tb: '0,
            sequence_id: sequence_id,
            source: '{clock_id: CLOCK_ID, port_num: 16'd1}
        }
    };
    note_valid = 1'b1;
    @(posedge clk);
    while (!note_ready) @(posedge clk);
    note_valid = 1'b0;
    note = '0;
    repeat (3) @(posedge clk);
  endtask

  task automatic send(input fz_msg_type_e kind, input logic [15:0] sequence_id, input bit two_step,
                      input longint correction, input longint t4,
                      input logic [15:0] requesting_port, input logic [63:0] responder,
                      input logic [47:0] body_sec = '0, input logic [31:0] body_ns = '0);
    msg = '0;
    msg.port = '0;
    msg.tb = '0;
    msg.msg_type = kind;
    msg.sequence_id = sequence_id;
    msg.source = '{clock_id: responder, port_num: 16'd3};
    msg.flags = two_step ? 16'(1 << FLAG_TWO_STEP) : '0;
    msg.correction = correction;
    msg.requesting = '{clock_id: CLOCK_ID, port_num: requesting_port};
    msg.body_sec = body_sec;
    msg.body_ns = body_ns;
    msg.rx_valid = (kind == MSG_PDELAY_RESP);
    msg.rx.count = t4;
    msg_valid = 1'b1;
    @(posedge clk);
    while (!msg_ready) @(posedge clk);
    msg_valid = 1'b0;
    @(posedge clk);
  endtask

  // a pdelay_req from the peer, and the descriptors the responder table gives for it
  task automatic answer(input bit two_step, input logic [15:0] sequence_id,
                        input longint correction, input longint ingress, input longint egress);
    fz_gen_desc_t expected_resp;
    fz_gen_desc_t expected_fu;
    int resp_before = resp_seen;
    int fu_before = fu_seen;
    cfg.port[0].peer_two_step = two_step;
    msg = '0;
    msg.msg_type = MSG_PDELAY_REQ;
    msg.sequence_id = sequence_id;
    msg.source = '{clock_id: PEER_ID, port_num: 16'd3};
    msg.correction = correction;
    msg.rx_valid = 1'b1;
    msg.rx.count = ingress;
    msg_valid = 1'b1;
    @(posedge clk);
    while (!msg_ready) @(posedge clk);
    msg_valid = 1'b0;
    repeat (10) @(posedge clk);
    expected_resp = '0;
    expected_resp.kind = GEN_PDELAY_RESP;
    expected_resp.sequence_id = sequence_id;
    expected_resp.two_step = two_step;
    expected_resp.log_interval = 8'h7F;
    expected_resp.correction = two_step ? '0 : correction;
    expected_resp.count = two_step ? '0 : ingress;
    expected_resp.requesting = '{clock_id: PEER_ID, port_num: 16'd3};
    check(resp_seen == resp_before + 1 && resp_last == expected_resp, $sformatf(
          "pdelay_resp descriptor, two-step %0d: %p", two_step, resp_last));
    if (two_step) begin
      t1_count = egress;
      note = '{
          port: '0,
          key: '{
              tx: 1'b1,
              event_type: EV_PDELAY_RESP,
              tb: '0,
              sequence_id: sequence_id,
              source: '{clock_id: CLOCK_ID, port_num: 16'd1}
          }
      };
      note_valid = 1'b1;
      @(posedge clk);
      while (!note_ready) @(posedge clk);
      note_valid = 1'b0;
      note = '0;
      repeat (10) @(posedge clk);
      expected_fu = '0;
      expected_fu.kind = GEN_PDELAY_RESP_FU;
      expected_fu.sequence_id = sequence_id;
      expected_fu.log_interval = 8'h7F;
      expected_fu.correction = correction + egress;
      expected_fu.count = ingress;
      expected_fu.requesting = '{clock_id: PEER_ID, port_num: 16'd3};
      check(fu_seen == fu_before + 1 && fu_last == expected_fu, $sformatf(
            "pdelay_resp_follow_up descriptor: correction %h, expected %h",
            fu_last.correction,
            expected_fu.correction
            ));
    end
    check(fu_seen == fu_before + int'(two_step), "one follow-up for a two-step answer only");
  endtask

  task automatic expect_delay(input longint value, input string text, input bit fresh = 1'b1);
    if (fresh) results++;
    repeat (20) @(posedge clk);
    check(link_valid[0] && $signed(link_delay[0]) == value, $sformatf(
          "%s: link delay %0d, expected %0d", text, $signed(link_delay[0]), value));
    check(link_saturated[0] == (value == 64'sd65_536_000_000 || value == -64'sd65_536_000_000),
          $sformatf("%s: saturated flag %b", text, link_saturated[0]));
    check(link_count[0] == fz_result_count_t'(results), $sformatf(
          "%s: result count %0d, expected %0d", text, link_count[0], results));
  endtask

  // a two-step exchange whose bodies carry t2 and t3
  task automatic two_step_bodies(input longint t1, input longint t4, input longint resp_correction,
                                 input longint fu_correction, input logic [47:0] sec2,
                                 input logic [31:0] ns2, input logic [47:0] sec3,
                                 input logic [31:0] ns3);
    logic [15:0] sequence_id;
    launch(sequence_id);
    egress(sequence_id, t1);
    send(MSG_PDELAY_RESP, sequence_id, 1, resp_correction, t4, 16'd1, PEER_ID, sec2, ns2);
    send(MSG_PDELAY_RESP_FU, sequence_id, 0, fu_correction, 0, 16'd1, PEER_ID, sec3, ns3);
  endtask

  initial begin
    logic [15:0] sequence_id;
    longint t1;
    longint t4;
    longint turnaround;
    checks = 0;
    errors = 0;
    results = 0;
    resp_seen = 0;
    fu_seen = 0;
    foreach (seen[i]) seen[i] = 0;
    foreach (expected[i]) expected[i] = 0;
    cfg = '0;
    cfg.global_cfg.clock_id = CLOCK_ID;
    cfg.tb[0].map_valid = 1'b1;
    cfg.port[0].peer_enable = 1'b1;
    cfg.port[0].pdelay_interval = INTERVAL;
    time_bus = '0;
    msg_valid = 1'b0;
    msg = '0;
    note_valid = 1'b0;
    note = '0;
    t1_count = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // one-step exchange, then a duplicate, a foreign, a late response and a stray follow-up
    launch(sequence_id);
    t1 = 64'd1_000_000 * NS;
    turnaround = 64'd300 * NS + 64'd12345;
    t4 = t1 + 64'd2 * 64'd5000 * NS + turnaround + 64'd1;
    egress(sequence_id, t1);
    send(MSG_PDELAY_RESP, sequence_id, 0, turnaround, t4, 16'd1, PEER_ID);
    expect_delay(expected_delay(t1, t4, turnaround), "one-step 5 us");
    send(MSG_PDELAY_RESP, sequence_id, 0, turnaround, t4, 16'd1, PEER_ID);
    expected[RESP_DUPLICATE]++;
    send(MSG_PDELAY_RESP, sequence_id, 0, turnaround, t4, 16'd2, PEER_ID);
    expected[FOREIGN]++;
    send(MSG_PDELAY_RESP, sequence_id - 16'd1, 0, turnaround, t4, 16'd1, PEER_ID);
    expected[RESP_LATE]++;
    send(MSG_PDELAY_RESP_FU, sequence_id, 0, 0, 0, 16'd1, PEER_ID);
    expected[FU_LATE]++;

    // a 30 km link is exact, 3 ms and -3 ms saturate
    launch(sequence_id);
    t1 = 64'd7_000_000 * NS;
    t4 = t1 + 64'd2 * 64'd150_000 * NS + turnaround;
    egress(sequence_id, t1);
    send(MSG_PDELAY_RESP, sequence_id, 0, turnaround, t4, 16'd1, PEER_ID);
    expect_delay(expected_delay(t1, t4, turnaround), "one-step 150 us");

    launch(sequence_id);
    t4 = t1 + 64'd2 * 64'd3_000_000 * NS + turnaround;
    egress(sequence_id, t1);
    send(MSG_PDELAY_RESP, sequence_id, 0, turnaround, t4, 16'd1, PEER_ID);
    expect_delay(64'sd65_536_000_000, "3 ms saturates");

    launch(sequence_id);
    t4 = t1 - 64'd2 * 64'd3_000_000 * NS + turnaround;
    egress(sequence_id, t1);
    send(MSG_PDELAY_RESP, sequence_id, 0, turnaround, t4, 16'd1, PEER_ID);
    expect_delay(-64'sd65_536_000_000, "-3 ms saturates");

    // no response at all, then a two-step response without its follow-up
    launch(sequence_id);
    egress(sequence_id, t1);
    launch(sequence_id);
    expected[RESP_LOST]++;
    egress(sequence_id, t1);
    send(MSG_PDELAY_RESP, sequence_id, 1, 0, t1 + 64'd900 * NS, 16'd1, PEER_ID);

    // two-step exchange, its duplicate follow-up and one from another responder
    launch(sequence_id);
    expected[FU_LOST]++;
    t1 = 64'd9_000_000 * NS;
    turnaround = 64'd700 * NS;
    t4 = t1 + 64'd2 * 64'd20_000 * NS + turnaround - 64'd1;
    egress(sequence_id, t1);
    send(MSG_PDELAY_RESP, sequence_id, 1, 64'd100 * NS, t4, 16'd1, PEER_ID);
    send(MSG_PDELAY_RESP_FU, sequence_id, 0, turnaround - 64'd100 * NS, 0, 16'd1, PEER_ID);
    expect_delay(expected_delay(t1, t4, turnaround), "two-step 20 us");
    send(MSG_PDELAY_RESP_FU, sequence_id, 0, turnaround - 64'd100 * NS, 0, 16'd1, PEER_ID);
    expected[FU_DUPLICATE]++;
    send(MSG_PDELAY_RESP_FU, sequence_id, 0, turnaround - 64'd100 * NS, 0, 16'd1, ~PEER_ID);
    expected[FOREIGN]++;

    // body turnaround across a second boundary, B = (1 s - 999,999,000 ns) = 1,000 ns
    t1 = 64'd11_000_000 * NS;
    t4 = t1 + 64'd2 * 64'd40_000 * NS + 64'd50 * NS + 64'd1_000 * NS + 64'd3;
    two_step_bodies(t1, t4, 64'd20 * NS, 64'd30 * NS, 48'h1234_5678_9ABC, 32'd999_999_500,
                    48'h1234_5678_9ABD, 32'd500);
    expect_delay(expected_delay(t1, t4, 64'd50 * NS + 64'd1_000 * NS), "two-step with bodies");
    turnaround = 64'd50 * NS + 64'd1_000 * NS;

    // bodies the chapter refuses: the link delay keeps its value
    two_step_bodies(t1, t4 + 64'd8 * NS, 0, 0, 48'd5, 32'd1_000_000_000, 48'd5, 32'd10);
    expected[BODY_DISCARD]++;
    expect_delay(expected_delay(t1, t4, turnaround), "ns2 of 10^9 is discarded", 1'b0);
    two_step_bodies(t1, t4 + 64'd8 * NS, 0, 0, 48'd5, 32'd10, 48'd5, 32'hFFFF_FFFF);
    expected[BODY_DISCARD]++;
    expect_delay(expected_delay(t1, t4, turnaround), "ns3 past 10^9 is discarded", 1'b0);
    two_step_bodies(t1, t4 + 64'd8 * NS, 0, 0, 48'd5, 32'd10, 48'd7, 32'd10);
    expected[BODY_DISCARD]++;
    expect_delay(expected_delay(t1, t4, turnaround), "a span of two seconds is discarded", 1'b0);
    two_step_bodies(t1, t4 + 64'd8 * NS, 0, 0, 48'd5, 32'd10, 48'd4, 32'd10);
    expected[BODY_DISCARD]++;
    expect_delay(expected_delay(t1, t4, turnaround), "a negative span is discarded", 1'b0);
    t4 = t1 + 64'd2 * 64'd30_000 * NS + 64'd1_000_000_000 * NS + 64'd5;
    two_step_bodies(t1, t4, 0, 0, 48'h0000_FFFF_FFFF, 32'd10, 48'h0001_0000_0000, 32'd10);
    expect_delay(expected_delay(t1, t4, 64'd1_000_000_000 * NS),
                 "a span of one second across the 32-bit seconds carry");

    // saturation clears with the next result inside the limit
    launch(sequence_id);
    t4 = t1 + 64'd2 * 64'd5_000_000 * NS;
    egress(sequence_id, t1);
    send(MSG_PDELAY_RESP, sequence_id, 0, 0, t4, 16'd1, PEER_ID);
    expect_delay(64'sd65_536_000_000, "5 ms saturates");
    launch(sequence_id);
    t4 = t1 + 64'd2 * 64'd1_000_000 * NS - 64'd2;
    egress(sequence_id, t1);
    send(MSG_PDELAY_RESP, sequence_id, 0, 0, t4, 16'd1, PEER_ID);
    expect_delay(expected_delay(t1, t4, 0), "just under 1 ms is exact");

    // responder: one-step, then two-step with a carry between the halves and a wrap past 2^64
    answer(0, 16'h1234, 64'h0000_0001_FFFF_FFF0, 64'h0000_0123_4567_89AB, 0);
    answer(1, 16'h1235, 64'h0000_0001_FFFF_FFF0, 64'h0000_0123_4567_89AB, 64'h0000_0000_0000_0020);
    answer(1, 16'hFFFF, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_7777_0000_0001, 64'h0000_0000_8000_0002);

    // disabling the port clears the delay and its flag
    cfg.port[0].peer_enable = 1'b0;
    repeat (3) @(posedge clk);
    check(!link_valid[0] && link_delay[0] == '0 && !link_saturated[0] && link_count[0] == '0,
          "peer_enable clear clears the result");

    repeat (5) @(posedge clk);
    foreach (expected[i]) begin
      check(seen[i] == expected[i], $sformatf(
            "counter %0d: %0d pulses, expected %0d", 19 + i, seen[i], expected[i]));
    end
    if (errors == 0) $display("tb_p2p: %0d checks passed", checks);
    else $fatal(1, "tb_p2p: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "tb_p2p: cycle watchdog");
  end

endmodule
