module tb_xchg_ctx;
  import fz_pkg::*;
  import fz_xchg_pkg::*;

  localparam int NUM_PORTS = 2;
  localparam int NUM_CTX = NUM_PORTS * NUM_DOMAINS;
  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int DESC_W = $clog2(DESC_DEPTH + 1);
  localparam int WATCHDOG = 200_000;
  localparam int SETTLE = 12;
  localparam int PORT = 1;
  localparam int TB = 2;
  localparam logic [63:0] CLOCK_ID = 64'h00AA_BBFF_FECC_DD00;
  localparam fz_port_id_t PARENT = '{clock_id: 64'h0050_C2FF_FE00_0042, port_num: 16'd3};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [31:0] now;

  fz_cfg_t cfg;
  logic t3_valid;
  logic t3_ready;
  fz_xchg_t3_t t3;
  logic msg_valid;
  logic msg_ready;
  fz_msg_t msg;
  logic tick_valid;
  logic tick_ready;
  logic [CTX_W-1:0] tick_ctx;
  logic sync_push;
  fz_gen_desc_t sync_desc;
  logic delay_req_push;
  fz_gen_desc_t delay_req_desc;
  logic job_valid;
  fz_xchg_job_t job;
  logic meas_taken;
  logic epoch_discard;
  logic identity_discard;
  logic ns_range_discard;
  logic sync_no_ts;
  logic credit_take;

  logic resp_msg_valid;
  logic resp_msg_ready;
  fz_msg_t resp_msg;
  logic resp_desc_valid;
  fz_gen_desc_t resp_desc;
  logic resp_no_ts;

  fz_xchg_ctx #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_now             (now),
      .i_t3_valid        (t3_valid),
      .o_t3_ready        (t3_ready),
      .i_t3              (t3),
      .i_msg_valid       (msg_valid),
      .o_msg_ready       (msg_ready),
      .i_msg             (msg),
      .i_tick_valid      (tick_valid),
      .o_tick_ready      (tick_ready),
      .i_tick_ctx        (tick_ctx),
      .i_credit_full     (1'b0),
      .o_credit_take     (credit_take),
      .i_link_delay_valid('0),
      .i_link_delay      ('0),
      .i_sync_count      (DESC_W'(0)),
      .o_sync_push       (sync_push),
      .o_sync            (sync_desc),
      .i_delay_req_count (DESC_W'(0)),
      .o_delay_req_push  (delay_req_push),
      .o_delay_req       (delay_req_desc),
      .o_job_valid       (job_valid),
      .o_job             (job),
      .i_meas_taken      (meas_taken),
      .o_epoch_discard   (epoch_discard),
      .o_identity_discard(identity_discard),
      .o_ns_range_discard(ns_range_discard),
      .o_sync_no_ts      (sync_no_ts)
  );

  fz_xchg_resp u_resp (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_msg_valid (resp_msg_valid),
      .o_msg_ready (resp_msg_ready),
      .i_msg       (resp_msg),
      .o_desc_valid(resp_desc_valid),
      .i_desc_ready(1'b1),
      .o_desc      (resp_desc),
      .o_no_ts     (resp_no_ts)
  );

  always #5 clk = ~clk;

  // pulse counters, and the servo taking every measurement at once
  int jobs;
  int epoch_discards;
  int identity_discards;
  int range_discards;
  int sync_no_ts_count;
  int resp_no_ts_count;
  int resp_descs;
  int launches;
  logic [15:0] last_launch_seq;
  fz_epoch_t last_job_epoch;
  int checks;
  int failures;

  always @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      meas_taken <= 1'b0;
    end else begin
      now <= now + 32'd1;
      meas_taken <= job_valid;
      if (job_valid) begin
        jobs++;
        last_job_epoch = job.epoch;
      end
      if (epoch_discard) epoch_discards++;
      if (identity_discard) identity_discards++;
      if (ns_range_discard) range_discards++;
      if (sync_no_ts) sync_no_ts_count++;
      if (resp_no_ts) resp_no_ts_count++;
      if (resp_desc_valid) resp_descs++;
      if (delay_req_push) begin
        launches++;
        last_launch_seq = delay_req_desc.sequence_id;
      end
    end
  end

  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "tb_xchg_ctx: watchdog expired");
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("tb_xchg_ctx: %s", what);
    end
  endtask

  function automatic fz_msg_t base_msg(input logic [3:0] msg_type, input logic [15:0] sequence_id);
    fz_msg_t value = '0;
    value.port = fz_port_t'(PORT);
    value.tb = fz_tb_t'(TB);
    value.msg_type = msg_type;
    value.sequence_id = sequence_id;
    value.source = PARENT;
    value.body_sec = 48'd1000 + 48'(sequence_id);
    value.body_ns = 32'd5_000;
    return value;
  endfunction

  task automatic send_msg(input fz_msg_t value);
    @(negedge clk);
    msg = value;
    msg_valid = 1'b1;
    do @(posedge clk); while (!msg_ready);
    @(negedge clk);
    msg_valid = 1'b0;
    repeat (SETTLE) @(posedge clk);
  endtask

  task automatic send_t3(input logic [15:0] sequence_id, input fz_epoch_t epoch);
    @(negedge clk);
    t3 = '0;
    t3.port = fz_port_t'(PORT);
    t3.tb = fz_tb_t'(TB);
    t3.sequence_id = sequence_id;
    t3.hit = 1'b1;
    t3.entry.ts = '{sec: 48'd1000 + 48'(sequence_id), ns: 30'd9_000, frac: 16'h1234};
    t3.entry.epoch = epoch;
    t3_valid = 1'b1;
    do @(posedge clk); while (!t3_ready);
    @(negedge clk);
    t3_valid = 1'b0;
    repeat (SETTLE) @(posedge clk);
  endtask

  // one visit of the context, which launches a Delay_Req when it is due
  task automatic visit();
    @(negedge clk);
    tick_ctx   = CTX_W'({PORT[PORT_W-1:0], TB[TB_W-1:0]});
    tick_valid = 1'b1;
    do @(posedge clk); while (!tick_ready);
    @(negedge clk);
    tick_valid = 1'b0;
    repeat (SETTLE) @(posedge clk);
  endtask

  // a full exchange whose t2 and t3 carry the given epochs
  // halves as the specification keeps them, to predict each pairing
  bit model_sync_valid;
  fz_epoch_t model_sync_epoch;
  bit model_delay_complete;
  fz_epoch_t model_t3_epoch;
  int expected_jobs;
  int expected_discards;
  fz_epoch_t expected_job_epoch;

  function automatic void model_sync(input fz_epoch_t epoch);
    if (model_delay_complete && epoch == model_t3_epoch) begin
      expected_jobs++;
      expected_job_epoch = epoch;
      model_delay_complete = 1'b0;
      model_sync_valid = 1'b0;
    end else if (model_delay_complete) begin
      expected_discards++;
      model_delay_complete = 1'b0;
      model_sync_valid = 1'b1;
      model_sync_epoch = epoch;
    end else begin
      model_sync_valid = 1'b1;
      model_sync_epoch = epoch;
    end
  endfunction

  function automatic void model_delay(input fz_epoch_t epoch);
    model_t3_epoch = epoch;
    if (model_sync_valid && epoch == model_sync_epoch) begin
      expected_jobs++;
      expected_job_epoch = epoch;
      model_sync_valid = 1'b0;
      model_delay_complete = 1'b0;
    end else if (model_sync_valid) begin
      expected_discards++;
      model_sync_valid = 1'b0;
      model_delay_complete = 1'b1;
    end else begin
      model_delay_complete = 1'b1;
    end
  endfunction

  // one exchange whose t2 and t3 carry the given epochs, in one of four arrival orders:
  // 0 Sync, t3, Delay_Resp; 1 t3, Delay_Resp, Sync; 2 Sync, Delay_Resp, t3;
  // 3 two-step Sync, t3, Delay_Resp, Follow_Up
  task automatic exchange_once(input fz_epoch_t t2_epoch, input fz_epoch_t t3_epoch,
                               input string name, input int order);
    fz_msg_t sync;
    fz_msg_t follow_up;
    fz_msg_t response;
    int launches_before = launches;
    logic [15:0] request_seq;
    string label = $sformatf("%s, order %0d", name, order);

    visit();
    model_delay_complete = 1'b0;
    check(launches == launches_before + 1, $sformatf("%s: one Delay_Req launched", label));
    request_seq = last_launch_seq;
    sync = base_msg(MSG_SYNC, 16'(launches));
    sync.rx_valid = 1'b1;
    sync.rx.ts = '{sec: 48'd1000, ns: 30'd7_000, frac: 16'h0042};
    sync.rx.epoch = t2_epoch;
    sync.flags[FLAG_TWO_STEP] = (order == 3);
    follow_up = base_msg(MSG_FOLLOW_UP, 16'(launches));
    response = base_msg(MSG_DELAY_RESP, request_seq);
    response.requesting = '{clock_id: CLOCK_ID, port_num: 16'(PORT + 1)};
    case (order)
      0: begin
        send_msg(sync);
        model_sync(t2_epoch);
        send_t3(request_seq, t3_epoch);
        send_msg(response);
        model_delay(t3_epoch);
      end
      1: begin
        send_t3(request_seq, t3_epoch);
        send_msg(response);
        model_delay(t3_epoch);
        send_msg(sync);
        model_sync(t2_epoch);
      end
      2: begin
        send_msg(sync);
        model_sync(t2_epoch);
        send_msg(response);
        send_t3(request_seq, t3_epoch);
        model_delay(t3_epoch);
      end
      default: begin
        send_msg(sync);
        send_t3(request_seq, t3_epoch);
        send_msg(response);
        model_delay(t3_epoch);
        send_msg(follow_up);
        model_sync(t2_epoch);
      end
    endcase

    check(jobs == expected_jobs, $sformatf(
          "%s: %0d measurements, %0d expected", label, jobs, expected_jobs));
    check(epoch_discards == expected_discards, $sformatf(
          "%s: %0d epoch discards, %0d expected", label, epoch_discards, expected_discards));
    if (jobs != 0) begin
      check(
          last_job_epoch == expected_job_epoch, $sformatf(
          "%s: measurement carries epoch %h, %h expected", label, last_job_epoch, expected_job_epoch
          ));
    end
    repeat (300) @(posedge clk);
  endtask

  task automatic exchange(input fz_epoch_t t2_epoch, input fz_epoch_t t3_epoch, input string name);
    for (int order = 0; order < 4; order++) exchange_once(t2_epoch, t3_epoch, name, order);
  endtask

  initial begin
    fz_epoch_t base;
    fz_msg_t   value;
    cfg = '0;
    cfg.global_cfg.clock_id = CLOCK_ID;
    cfg.tb[TB].source_port = fz_port_t'(PORT);
    cfg.ctx[PORT][TB].role = ROLE_SLAVE;
    cfg.ctx[PORT][TB].sync_interval = 32'h7FFF_FFFF;
    cfg.ctx[PORT][TB].sync_phase = 32'd0;
    cfg.ctx[PORT][TB].delay_req_interval = 32'd256;
    cfg.ctx[PORT][TB].parent = PARENT;
    cfg.ctx[0][TB].role = ROLE_MASTER;
    msg = '0;
    msg_valid = 1'b0;
    t3 = '0;
    t3_valid = 1'b0;
    tick_valid = 1'b0;
    tick_ctx = '0;
    resp_msg = '0;
    resp_msg_valid = 1'b0;
    jobs = 0;
    epoch_discards = 0;
    identity_discards = 0;
    range_discards = 0;
    sync_no_ts_count = 0;
    resp_no_ts_count = 0;
    resp_descs = 0;
    launches = 0;
    model_sync_valid = 1'b0;
    model_delay_complete = 1'b0;
    expected_jobs = 0;
    expected_discards = 0;
    checks = 0;
    failures = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // the first visit clears the row, and the Delay_Req timer is due one visit later
    visit();
    repeat (300) @(posedge clk);

    // epochs that a two-bit epoch could not tell apart, and their neighbours
    base = {$urandom(), $urandom()};
    exchange(base, base, "equal epochs");
    foreach (base[bit_index]) begin
      if (bit_index > 3 && bit_index % 13 != 0) continue;
      exchange(base, base + (fz_epoch_t'(1) << bit_index), $sformatf(
               "t3 %0d phase changes later", 64'd1 << bit_index));
    end
    foreach (base[bit_index]) begin
      if (bit_index != 2 && bit_index != 33 && bit_index != 63) continue;
      exchange(base + (fz_epoch_t'(1) << bit_index), base, $sformatf(
               "t2 %0d phase changes later", 64'd1 << bit_index));
    end
    for (int later = 4; later <= 5; later++) begin
      exchange(base, base + fz_epoch_t'(later), $sformatf("four or five steps: %0d", later));
    end
    exchange(base + fz_epoch_t'(5), base + fz_epoch_t'(5), "equal epochs after the steps");

    check(expected_jobs >= 8 && expected_discards >= 30, $sformatf(
          "%0d measurements and %0d discards predicted", expected_jobs, expected_discards));

    // a Sync without an RX timestamp is discarded and counted, one from another source is not
    value = base_msg(MSG_SYNC, 16'd9000);
    send_msg(value);
    check(sync_no_ts_count == 1, $sformatf(
          "%0d Syncs counted without an RX timestamp, 1 expected", sync_no_ts_count));
    value.source.port_num = 16'd4;
    send_msg(value);
    check(sync_no_ts_count == 1 && identity_discards == 1, $sformatf(
          "foreign Sync: %0d no-timestamp counts, %0d identity discards",
          sync_no_ts_count,
          identity_discards
          ));

    // the nanoseconds range applies to the body of a one-step Sync, not to a two-step one
    value = base_msg(MSG_SYNC, 16'd9100);
    value.rx_valid = 1'b1;
    value.body_ns = 32'd1_000_000_000;
    value.flags[FLAG_TWO_STEP] = 1'b1;
    send_msg(value);
    check(range_discards == 0, $sformatf(
          "two-step Sync with body ns 10^9: %0d range discards", range_discards));
    value.sequence_id = 16'd9101;
    value.flags[FLAG_TWO_STEP] = 1'b0;
    send_msg(value);
    check(range_discards == 1, $sformatf(
          "one-step Sync with body ns 10^9: %0d range discards", range_discards));

    // a Delay_Req for a master context without t4 is counted and gets no answer
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      resp_msg = '0;
      resp_msg.port = '0;
      resp_msg.tb = fz_tb_t'(TB);
      resp_msg.msg_type = MSG_DELAY_REQ;
      resp_msg.sequence_id = 16'(k);
      resp_msg.rx_valid = (k == 1);
      if (k == 2) resp_msg.port = fz_port_t'(PORT);
      resp_msg_valid = 1'b1;
      do @(posedge clk); while (!resp_msg_ready);
      @(negedge clk);
      resp_msg_valid = 1'b0;
      repeat (SETTLE) @(posedge clk);
    end
    check(resp_no_ts_count == 1 && resp_descs == 1, $sformatf(
          "Delay_Req: %0d counted without t4, %0d answered (1 and 1 expected)",
          resp_no_ts_count,
          resp_descs
          ));

    if (failures != 0) $fatal(1, "tb_xchg_ctx: %0d of %0d checks failed", failures, checks);
    $display("tb_xchg_ctx: %0d checks passed, %0d measurements and %0d epoch discards", checks,
             jobs, epoch_discards);
    $finish;
  end

endmodule
