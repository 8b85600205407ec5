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
      .o_events              (events)
  );

  int checks;
  int errors;
  int seen[7];
  int expected[7];

  localparam int RESP_LOST = 0;
  localparam int RESP_LATE = 1;
  localparam int RESP_DUPLICATE = 2;
  localparam int FU_LOST = 3;
  localparam int FU_LATE = 4;
  localparam int FU_DUPLICATE = 5;
  localparam int FOREIGN = 6;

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
    repeat (3) @(posedge clk);
  endtask

  task automatic send(input fz_msg_type_e kind, input logic [15:0] sequence_id, input bit two_step,
                      input longint correction, input longint t4,
                      input logic [15:0] requesting_port, input logic [63:0] responder);
    msg = '0;
    msg.port = '0;
    msg.tb = '0;
    msg.msg_type = kind;
    msg.sequence_id = sequence_id;
    msg.source = '{clock_id: responder, port_num: 16'd3};
    msg.flags = two_step ? 16'(1 << FLAG_TWO_STEP) : '0;
    msg.correction = correction;
    msg.requesting = '{clock_id: CLOCK_ID, port_num: requesting_port};
    msg.rx_valid = (kind == MSG_PDELAY_RESP);
    msg.rx.count = t4;
    msg_valid = 1'b1;
    @(posedge clk);
    while (!msg_ready) @(posedge clk);
    msg_valid = 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_delay(input longint value, input string text);
    repeat (20) @(posedge clk);
    check(link_valid[0] && $signed(link_delay[0]) == value, $sformatf(
          "%s: link delay %0d, expected %0d", text, $signed(link_delay[0]), value));
  endtask

  initial begin
    logic [15:0] sequence_id;
    longint t1;
    longint t4;
    longint turnaround;
    checks = 0;
    errors = 0;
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
