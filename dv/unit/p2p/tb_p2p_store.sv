module tb_p2p_store;
  import fz_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int LOOKUP_LIMIT = 4;
  localparam int PLACE_LIMIT = 4;
  localparam int RECORD_LIMIT = 2;
  localparam int RESULT_LATENCY = 4;
  localparam int WAIT_MAX = 2;
  localparam int RANDOM_CYCLES = 30_000;
  localparam int MODE_CYCLES = 1_500;
  localparam int NOTE_PATIENCE = 400;
  localparam logic [63:0] CLOCK_ID = 64'h0011_22FF_FE33_4455;
  localparam logic [63:0] PEER_ID = 64'h00AA_BBFF_FECC_DDEE;

  typedef logic [$bits(fz_ts_lookup_t)-1:0] store_index_t;
  typedef logic [PORT_W+TB_W+16-1:0] record_index_t;

  typedef struct {
    int            due;
    fz_ts_result_t result;
  } pending_t;

  typedef struct {
    fz_port_id_t requesting;
    fz_corr_t    correction;
    fz_corr_t    rx_count;
  } record_t;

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
  logic lookup_ready;
  fz_ts_lookup_t lookup;
  logic result_valid;
  fz_ts_result_t result;
  logic req_valid;
  fz_gen_desc_t req_desc;
  logic resp_valid;
  logic resp_ready;
  fz_gen_desc_t resp_desc;
  logic fu_valid;
  logic fu_ready;
  fz_gen_desc_t fu_desc;
  logic [NUM_PORTS-1:0] link_valid;
  fz_link_delay_t [NUM_PORTS-1:0] link_delay;
  logic [NUM_PORTS-1:0] link_saturated;
  fz_result_count_t [NUM_PORTS-1:0] link_count;
  fz_peer_events_t [NUM_PORTS-1:0] events;

  fz_p2p #(
      .NUM_PORTS(NUM_PORTS)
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
      .i_lookup_ready        (lookup_ready),
      .o_lookup              (lookup),
      .i_result_valid        (result_valid),
      .i_result              (result),
      .o_pdelay_req_valid    (req_valid),
      .i_pdelay_req_ready    (1'b1),
      .o_pdelay_req          (req_desc),
      .o_pdelay_resp_valid   (resp_valid),
      .i_pdelay_resp_ready   (resp_ready),
      .o_pdelay_resp         (resp_desc),
      .o_pdelay_resp_fu_valid(fu_valid),
      .i_pdelay_resp_fu_ready(fu_ready),
      .o_pdelay_resp_fu      (fu_desc),
      .o_link_delay_valid    (link_valid),
      .o_link_delay          (link_delay),
      .o_link_delay_saturated(link_saturated),
      .o_link_delay_count    (link_count),
      .o_events              (events)
  );

  int checks;
  int errors;
  int cycle;

  // traffic modes, set by the test between clock edges
  int lookup_ready_percent;
  int resp_ready_percent;
  int fu_ready_percent;
  int wait_min;
  int wait_max;
  bit hold_resp_notes;

  // store model
  fz_corr_t stored[store_index_t];
  pending_t pending[$];
  int last_due;
  int outstanding;

  // responder model
  record_t records[record_index_t];
  int answers_open[NUM_PORTS];
  logic [15:0] peer_sequence[NUM_PORTS];
  fz_gen_desc_t resp_expected[$];
  fz_gen_desc_t fu_expected[$];
  fz_ts_note_t held_notes[$];
  int places;
  int resp_lookups;
  int fu_taken;
  int resp_taken;

  // stimulus queues
  fz_ts_note_t note_queue[$];
  fz_msg_t msg_queue[$];
  int note_wait;
  int notes_taken;
  int lookups;

  task automatic check(input bit condition, input string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("tb_p2p_store: cycle %0d: %s", cycle, text);
    end
  endtask

  function automatic bit pdelay_kind(input fz_ts_key_t key);
    return key.tx && (key.event_type == EV_PDELAY_REQ || key.event_type == EV_PDELAY_RESP);
  endfunction

  function automatic bit percent(input int value);
    return $urandom_range(99) < value;
  endfunction

  function automatic record_index_t record_index(input fz_port_t port, input fz_tb_t tb,
                                                 input logic [15:0] sequence_id);
    return {port, tb, sequence_id};
  endfunction

  function automatic fz_ts_key_t own_key(input fz_event_e kind, input fz_port_t port,
                                         input fz_tb_t tb, input logic [15:0] sequence_id);
    return
    '{
        tx: 1'b1,
        event_type: kind,
        tb: tb,
        sequence_id: sequence_id,
        source: '{clock_id: CLOCK_ID, port_num: 16'(port) + 16'd1}
    }
    ;
  endfunction

  // responder descriptor of a peer request, from the peer delay chapter
  function automatic fz_gen_desc_t resp_for(input fz_msg_t request, input bit two_step);
    fz_gen_desc_t desc;
    desc = '0;
    desc.kind = GEN_PDELAY_RESP;
    desc.port = request.port;
    desc.tb = request.tb;
    desc.sequence_id = request.sequence_id;
    desc.two_step = two_step;
    desc.log_interval = 8'h7F;
    desc.requesting = request.source;
    if (!two_step) begin
      desc.correction = request.correction;
      desc.count = request.rx.count;
    end
    return desc;
  endfunction

  // bench: checks against the chapters, store and responder models, and the drivers
  always @(posedge clk) begin
    fz_ts_lookup_t note_lookup;
    bit lookup_fire;
    bit fu_fire;
    bit resp_fire;
    bit note_fire;
    bit msg_fire;

    if (!rst_n) begin
      note_valid <= 1'b0;
      note <= '0;
      msg_valid <= 1'b0;
      msg <= '0;
      lookup_ready <= 1'b0;
      result_valid <= 1'b0;
      result <= '0;
      resp_ready <= 1'b0;
      fu_ready <= 1'b0;
    end else begin
      note_lookup = '{port: note.port, key: note.key};
      lookup_fire = lookup_valid && lookup_ready;
      fu_fire = fu_valid && fu_ready;
      resp_fire = resp_valid && resp_ready;
      note_fire = note_valid && note_ready;
      msg_fire = msg_valid && msg_ready;

      // store traffic rules
      if (lookup_valid) begin
        check(note_valid && pdelay_kind(note.key) && lookup == note_lookup, $sformatf(
              "lookup %p is not the Pdelay notification %p", lookup, note));
        check(outstanding < LOOKUP_LIMIT || result_valid,
              "lookup requested while four lookups are outstanding");
        if (lookup.key.event_type == EV_PDELAY_RESP) begin
          check(places < PLACE_LIMIT || fu_fire,
                "Pdelay_Resp lookup requested with no free follow-up place");
        end
      end
      if (note_fire) begin
        check(pdelay_kind(note.key) == lookup_fire, $sformatf(
              "notification %p taken %0s a lookup", note, lookup_fire ? "with" : "without"));
      end
      if (lookup_fire) begin
        check(note_fire, "lookup issued while its notification stays");
      end
      // a wait counts only while the store is ready and lookups and places are free
      if (note_valid && !note_ready && lookup_ready && outstanding < LOOKUP_LIMIT
          && (note.key.event_type != EV_PDELAY_RESP || places < PLACE_LIMIT)) begin
        note_wait++;
        if (note_wait == NOTE_PATIENCE) begin
          check(1'b0, $sformatf("notification %p waits %0d cycles", note, NOTE_PATIENCE));
        end
      end else if (!note_valid || note_ready) begin
        note_wait = 0;
      end

      // results in order, the entry taken by a hit
      if (result_valid) begin
        outstanding--;
      end
      if (lookup_fire) begin
        pending_t entry;
        lookups++;
        outstanding++;
        check(outstanding <= LOOKUP_LIMIT, "more than four lookups outstanding");
        entry.due = cycle + RESULT_LATENCY + $urandom_range(wait_max, wait_min);
        if (entry.due <= last_due) entry.due = last_due + 1;
        last_due = entry.due;
        entry.result = '0;
        if (stored.exists(lookup)) begin
          entry.result.hit = 1'b1;
          entry.result.entry.count = stored[lookup];
          stored.delete(lookup);
        end
        pending.push_back(entry);
        if (lookup.key.event_type == EV_PDELAY_RESP) begin
          record_index_t index;
          fz_gen_desc_t  expected;
          index = record_index(lookup.port, lookup.key.tb, lookup.key.sequence_id);
          check(entry.result.hit && records.exists(index),
                "Pdelay_Resp notification with no stored entry or record in the bench");
          if (records.exists(index)) begin
            expected = '0;
            expected.kind = GEN_PDELAY_RESP_FU;
            expected.port = lookup.port;
            expected.tb = lookup.key.tb;
            expected.sequence_id = lookup.key.sequence_id;
            expected.log_interval = 8'h7F;
            expected.correction = records[index].correction + entry.result.entry.count;
            expected.count = records[index].rx_count;
            expected.requesting = records[index].requesting;
            fu_expected.push_back(expected);
            records.delete(index);
          end
          resp_lookups++;
          places++;
        end
      end

      // responder descriptors in order
      if (resp_fire) begin
        if (resp_expected.size() > 0) begin
          check(resp_desc == resp_expected[0], $sformatf(
                "pdelay_resp descriptor %p, expected %p", resp_desc, resp_expected[0]));
          void'(resp_expected.pop_front());
        end else begin
          check(1'b0, $sformatf("pdelay_resp descriptor %p not expected", resp_desc));
        end
        resp_taken++;
        if (resp_desc.two_step) begin
          fz_ts_note_t resp_note;
          resp_note = '{
              port: resp_desc.port,
              key: own_key(EV_PDELAY_RESP, resp_desc.port, resp_desc.tb, resp_desc.sequence_id)
          };
          stored[{resp_note.port, resp_note.key}] = {$urandom, $urandom};
          if (hold_resp_notes) held_notes.push_back(resp_note);
          else note_queue.push_back(resp_note);
        end
      end
      if (fu_fire) begin
        if (fu_expected.size() > 0) begin
          check(fu_desc == fu_expected[0], $sformatf(
                "follow-up descriptor %p, expected %p", fu_desc, fu_expected[0]));
          void'(fu_expected.pop_front());
        end else begin
          check(1'b0, $sformatf("follow-up descriptor %p not expected", fu_desc));
        end
        answers_open[fu_desc.port]--;
        places--;
        fu_taken++;
      end
      if (msg_fire) begin
        bit two_step;
        two_step = cfg.port[msg.port].peer_two_step;
        resp_expected.push_back(resp_for(msg, two_step));
        if (two_step) begin
          records[record_index(msg.port, msg.tb, msg.sequence_id)] = '{
              requesting: msg.source, correction: msg.correction, rx_count: msg.rx.count};
        end
      end

      // drivers, data zero while valid is low as the store gives it
      if (note_fire) notes_taken++;
      if (!note_valid || note_fire) begin
        if (note_queue.size() > 0) begin
          note_valid <= 1'b1;
          note <= note_queue.pop_front();
        end else begin
          note_valid <= 1'b0;
          note <= '0;
        end
      end
      if (!msg_valid || msg_fire) begin
        if (msg_queue.size() > 0) begin
          msg_valid <= 1'b1;
          msg <= msg_queue.pop_front();
        end else begin
          msg_valid <= 1'b0;
          msg <= '0;
        end
      end
      if (pending.size() > 0 && pending[0].due == cycle + 1) begin
        pending_t head;
        head = pending.pop_front();
        result_valid <= 1'b1;
        result <= head.result;
      end else begin
        result_valid <= 1'b0;
        result <= '0;
      end
      lookup_ready <= percent(lookup_ready_percent);
      resp_ready <= percent(resp_ready_percent);
      fu_ready <= percent(fu_ready_percent);
    end
    cycle++;
  end

  // tests run between clock edges
  task automatic idle(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic push_note(input fz_event_e kind, input bit tx, input fz_port_t port,
                           input logic [15:0] sequence_id, input bit store);
    fz_ts_note_t item;
    item = '{port: port, key: own_key(kind, port, '0, sequence_id)};
    item.key.tx = tx;
    if (store) stored[{item.port, item.key}] = {$urandom, $urandom};
    note_queue.push_back(item);
  endtask

  task automatic push_request(input fz_port_t port, input bit two_step);
    fz_msg_t item;
    item = '0;
    item.port = port;
    item.tb = fz_tb_t'($urandom_range(NUM_DOMAINS - 1));
    item.msg_type = MSG_PDELAY_REQ;
    item.sequence_id = peer_sequence[port];
    item.source = '{
        clock_id: PEER_ID ^ 64'($urandom_range(3)),
        port_num: 16'($urandom_range(1, 9))
    };
    item.correction = {$urandom, $urandom};
    item.rx_valid = 1'b1;
    item.rx.count = {$urandom, $urandom};
    peer_sequence[port]++;
    cfg.port[port].peer_two_step = two_step;
    if (two_step) answers_open[port]++;
    msg_queue.push_back(item);
    // peer_two_step is read when the request is taken
    while (msg_queue.size() > 0 || msg_valid) @(negedge clk);
  endtask

  task automatic wait_quiet(input int limit);
    int count = 0;
    while ((note_queue.size() > 0 || note_valid || msg_queue.size() > 0 || msg_valid
           || outstanding > 0 || resp_expected.size() > 0 || fu_expected.size() > 0)
           && count < limit) begin
      @(negedge clk);
      count++;
    end
    repeat (10) @(negedge clk);
  endtask

  initial begin
    int count;
    int taken_before;
    int lookups_before;
    checks = 0;
    errors = 0;
    cycle = 0;
    last_due = 0;
    outstanding = 0;
    places = 0;
    resp_lookups = 0;
    fu_taken = 0;
    resp_taken = 0;
    note_wait = 0;
    notes_taken = 0;
    lookups = 0;
    foreach (answers_open[port]) answers_open[port] = 0;
    foreach (peer_sequence[port]) peer_sequence[port] = 16'(port * 4096);
    lookup_ready_percent = 100;
    resp_ready_percent = 100;
    fu_ready_percent = 100;
    wait_min = 0;
    wait_max = 0;
    hold_resp_notes = 1'b0;
    cfg = '0;
    cfg.global_cfg.clock_id = CLOCK_ID;
    cfg.tb[0].map_valid = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg.port[port].peer_enable = 1'b1;
      cfg.port[port].pdelay_interval = 32'd1024;
    end
    time_bus = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(5);

    // notifications of other kinds are taken without a lookup
    taken_before   = notes_taken;
    lookups_before = lookups;
    push_note(EV_SYNC, 1'b1, 3'd0, 16'h0100, 1'b1);
    push_note(EV_DELAY_REQ, 1'b1, 3'd1, 16'h0101, 1'b1);
    push_note(EV_PDELAY_REQ, 1'b0, 3'd2, 16'h0102, 1'b1);
    push_note(EV_PDELAY_RESP, 1'b0, 3'd3, 16'h0103, 1'b1);
    push_note(EV_PDELAY_REQ, 1'b1, 3'd1, 16'h0104, 1'b1);
    push_note(EV_SYNC, 1'b0, 3'd0, 16'h0105, 1'b0);
    push_note(EV_DELAY_REQ, 1'b0, 3'd3, 16'h0106, 1'b0);
    wait_quiet(200);
    check(notes_taken == taken_before + 7 && lookups == lookups_before + 1, $sformatf(
          "other kinds: %0d notifications taken, %0d lookups",
          notes_taken - taken_before,
          lookups - lookups_before
          ));

    // four lookups in flight whose results wait two cycles, then two more notifications
    wait_min = WAIT_MAX;
    wait_max = WAIT_MAX;
    taken_before = notes_taken;
    lookups_before = lookups;
    for (int index = 0; index < 6; index++) begin
      push_note(EV_PDELAY_REQ, 1'b1, fz_port_t'(index % NUM_PORTS), 16'(16'h0200 + index),
                index % 2 == 0);
    end
    wait_quiet(200);
    check(notes_taken == taken_before + 6 && lookups == lookups_before + 6,
          "six Pdelay_Req notifications behind a full set of lookups");

    // no follow-up place: a Pdelay_Req notification passes, the fifth Pdelay_Resp waits
    wait_min = 0;
    wait_max = 0;
    fu_ready_percent = 0;
    hold_resp_notes = 1'b1;
    push_request(3'd0, 1'b1);
    push_request(3'd0, 1'b1);
    push_request(3'd1, 1'b1);
    push_request(3'd1, 1'b1);
    push_request(3'd2, 1'b1);
    count = 0;
    while (held_notes.size() < 5 && count < 100) begin
      @(negedge clk);
      count++;
    end
    check(held_notes.size() == 5, "five two-step Pdelay_Resp descriptors");
    hold_resp_notes = 1'b0;
    for (int index = 0; index < 4; index++) note_queue.push_back(held_notes.pop_front());
    push_note(EV_PDELAY_REQ, 1'b1, 3'd3, 16'h0300, 1'b1);
    while (held_notes.size() > 0) note_queue.push_back(held_notes.pop_front());
    taken_before = notes_taken;
    idle(40);
    check(places == PLACE_LIMIT && fu_valid && !fu_ready, "four follow-ups held by the generator");
    check(notes_taken == taken_before + 5 && note_valid && note.key.event_type == EV_PDELAY_RESP,
          $sformatf(
          "with no follow-up place %0d notifications taken, the Pdelay_Resp waits",
          notes_taken - taken_before
          ));
    fu_ready_percent = 100;
    wait_quiet(200);
    check(notes_taken == taken_before + 6 && fu_taken == 5, "the fifth follow-up once places free");

    // random traffic
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      if (step % MODE_CYCLES == 0) begin
        lookup_ready_percent = $urandom_range(3) == 0 ? 100 : $urandom_range(20, 100);
        resp_ready_percent = $urandom_range(1) == 0 ? 100 : $urandom_range(10, 100);
        fu_ready_percent = $urandom_range(2) == 0 ? 100 : $urandom_range(0, 60);
        wait_min = 0;
        wait_max = $urandom_range(WAIT_MAX);
      end
      if (note_queue.size() < 8 && percent(3)) begin
        fz_event_e kind;
        kind = fz_event_e'($urandom_range(3));
        if (percent(50)) begin
          push_note(EV_PDELAY_REQ, 1'b1, fz_port_t'($urandom_range(NUM_PORTS - 1)), 16'($urandom),
                    percent(70));
        end else begin
          push_note(kind, kind == EV_PDELAY_REQ || kind == EV_PDELAY_RESP ? 1'b0 : 1'($urandom),
                    fz_port_t'($urandom_range(NUM_PORTS - 1)), 16'($urandom), percent(50));
        end
      end
      if (percent(4)) begin
        fz_port_t port;
        port = fz_port_t'($urandom_range(NUM_PORTS - 1));
        if (answers_open[port] < RECORD_LIMIT) push_request(port, percent(70));
      end
      @(negedge clk);
    end
    lookup_ready_percent = 100;
    resp_ready_percent = 100;
    fu_ready_percent = 100;
    wait_quiet(2000);

    check(note_queue.size() == 0 && !note_valid && msg_queue.size() == 0 && !msg_valid,
          "stimulus drained");
    check(outstanding == 0 && pending.size() == 0, "every lookup has its result");
    check(resp_expected.size() == 0 && fu_expected.size() == 0 && places == 0, $sformatf(
          "%0d responses and %0d follow-ups missing, %0d places held",
          resp_expected.size(),
          fu_expected.size(),
          places
          ));
    check(fu_taken == resp_lookups, "one follow-up for each Pdelay_Resp lookup");
    if (errors == 0) $display("tb_p2p_store: %0d checks passed", checks);
    else $fatal(1, "tb_p2p_store: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  initial begin
    #5_000_000;
    $fatal(1, "tb_p2p_store: cycle watchdog");
  end

endmodule
