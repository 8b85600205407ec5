module tb_ts_store;
  import fz_pkg::*;

  parameter int NUM_PORTS = 8;
  localparam int TS_DEPTH = 64;
  localparam int QUEUE_DEPTH = 4;
  localparam int WATCHDOG = 400_000;
  localparam int KEYS_PER_PORT = 48;

  typedef logic [$bits(fz_ts_key_t)-1:0] key_bits_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  fz_cfg_t cfg;
  logic [NUM_PORTS-1:0] rx_valid;
  fz_ts_insert_t [NUM_PORTS-1:0] rx_ins;
  logic [NUM_PORTS-1:0] tx_valid;
  fz_ts_insert_t [NUM_PORTS-1:0] tx_ins;
  logic [NUM_LOOKUPS-1:0] lookup_valid;
  logic [NUM_LOOKUPS-1:0] lookup_ready;
  fz_ts_lookup_t [NUM_LOOKUPS-1:0] lookup;
  logic [NUM_LOOKUPS-1:0] result_valid;
  fz_ts_result_t [NUM_LOOKUPS-1:0] result;
  logic note_xchg_valid;
  logic note_xchg_ready;
  fz_ts_note_t note_xchg;
  logic note_p2p_valid;
  logic note_p2p_ready;
  fz_ts_note_t note_p2p;
  logic sw_valid;
  logic sw_ready;
  fz_ts_sw_t sw;
  logic [NUM_PORTS-1:0] duplicate;
  logic [NUM_PORTS-1:0] overflow;
  logic [NUM_PORTS-1:0] aged;
  logic note_overflow;
  logic sw_overflow;
  fz_ts_occupancy_t [NUM_PORTS-1:0] occupancy;

  fz_ts_store #(
      .NUM_PORTS(NUM_PORTS),
      .TS_DEPTH (TS_DEPTH)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_rx_ins_valid   (rx_valid),
      .i_rx_ins         (rx_ins),
      .i_tx_ins_valid   (tx_valid),
      .i_tx_ins         (tx_ins),
      .i_lookup_valid   (lookup_valid),
      .o_lookup_ready   (lookup_ready),
      .i_lookup         (lookup),
      .o_result_valid   (result_valid),
      .o_result         (result),
      .o_note_xchg_valid(note_xchg_valid),
      .i_note_xchg_ready(note_xchg_ready),
      .o_note_xchg      (note_xchg),
      .o_note_p2p_valid (note_p2p_valid),
      .i_note_p2p_ready (note_p2p_ready),
      .o_note_p2p       (note_p2p),
      .o_sw_valid       (sw_valid),
      .i_sw_ready       (sw_ready),
      .o_sw             (sw),
      .o_duplicate      (duplicate),
      .o_overflow       (overflow),
      .o_aged           (aged),
      .o_note_overflow  (note_overflow),
      .o_sw_overflow    (sw_overflow),
      .o_occupancy      (occupancy)
  );

  always #5 clk = ~clk;

  // reference model, written from the timestamp store chapter
  typedef struct {
    fz_ts_entry_t entry;
    int           age;
    int           id;
  } stored_t;

  typedef struct {
    bit            valid;
    fz_ts_insert_t ins;
    bit            dup;
    bit            full;
  } ins_stage_t;

  typedef struct {
    bit           valid;
    int           client;
    int           port;
    fz_ts_key_t   key;
    bit           hit;
    fz_ts_entry_t entry;
  } look_stage_t;

  stored_t stored[NUM_PORTS][key_bits_t];
  int reserved[NUM_PORTS];

  // entries by write number: taken and not yet read, with a notification not yet taken, and
  // freed while their notification was still pending
  int taken_ids[NUM_PORTS][$];
  bit pending[NUM_PORTS][int];
  bit held[NUM_PORTS][int];
  int release_now[$];
  int release_port_now[$];
  int release_due[$];
  int release_port_due[$];
  int next_id;
  int most_pending;
  ins_stage_t skid[NUM_PORTS];
  ins_stage_t stage1[NUM_PORTS];
  ins_stage_t stage2[NUM_PORTS];
  look_stage_t cmp_stage;
  look_stage_t read_stage;
  look_stage_t data_stage;
  look_stage_t result_stage;
  int last_client;
  int tick_count;
  bit tick;

  fz_ts_note_t exp_note_xchg[NUM_PORTS][$];
  fz_ts_note_t exp_note_p2p[NUM_PORTS][$];
  int exp_note_xchg_id[NUM_PORTS][$];
  int exp_note_p2p_id[NUM_PORTS][$];
  fz_ts_sw_t exp_sw[NUM_PORTS][$];

  int exp_dup[NUM_PORTS];
  int exp_ovf[NUM_PORTS];
  int exp_aged[NUM_PORTS];
  int seen_dup[NUM_PORTS];
  int seen_ovf[NUM_PORTS];
  int seen_aged[NUM_PORTS];
  bit exp_dup_pulse[NUM_PORTS];
  bit exp_ovf_pulse[NUM_PORTS];
  int lost_notes;
  int lost_sw;

  // occupancy the block shows in the next cycle, and what it has shown
  int exp_occupancy[NUM_PORTS];
  int seen_occupancy[NUM_PORTS];
  int full_seen;
  int multi_free_seen;
  int flush_seen;
  int seen_note_overflow;
  int seen_sw_overflow;

  // collision counters for the directed cases
  int hits;
  int misses;
  int compare_waits;
  int consume_at_expiry;
  int dup_against_lookup;
  int stored_same_cycle_pairs;

  int checks;
  int resets;
  int cycle_count;
  int seed;

  // stimulus state
  int last_rx[NUM_PORTS];
  int last_tx[NUM_PORTS];
  fz_ts_key_t key_pool[NUM_PORTS][KEYS_PER_PORT];
  int rx_rate;
  int tx_rate;
  int lookup_rate;
  int ready_rate;
  int sw_share;
  int known_lookup_share;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      $error("tb_ts_store: cycle %0d: %s", cycle_count, what);
    end
  endfunction

  // the directed cases name ports of the eight-port build, folded into a smaller one
  function automatic int case_port(int port);
    return port % NUM_PORTS;
  endfunction

  function automatic int count_at_start(int port);
    return stored[port].num() + reserved[port] + held[port].num();
  endfunction

  // an entry that leaves the stored and taken sets stays held while its notification is pending
  function automatic void leave(int port, int id);
    if (pending[port].exists(id)) begin
      held[port][id] = 1'b1;
    end
  endfunction

  // crc-16/ccitt of a sourcePortIdentity, used to build colliding identities
  function automatic logic [15:0] crc16(fz_port_id_t id);
    logic [79:0] bits;
    logic [15:0] crc;
    bits = id;
    crc  = 16'hFFFF;
    for (int i = 79; i >= 0; i--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ bits[i]) ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  function automatic fz_ts_entry_t random_entry();
    fz_ts_entry_t entry;
    entry.ts.sec  = {$urandom(), $urandom()};
    entry.ts.ns   = 30'($urandom_range(999_999_999, 0));
    entry.ts.frac = 16'($urandom());
    entry.epoch   = {$urandom(), $urandom()};
    entry.tc_edit = 1'($urandom());
    entry.count   = {$urandom(), $urandom()};
    return entry;
  endfunction

  function automatic fz_ts_key_t random_key();
    fz_ts_key_t key;
    key.tx = 1'($urandom());
    key.event_type = fz_event_e'($urandom_range(3, 0));
    key.tb = 2'($urandom());
    key.sequence_id = 16'($urandom());
    key.source.clock_id = {$urandom(), $urandom()};
    key.source.port_num = 16'($urandom_range(4, 1));
    return key;
  endfunction

  // one model cycle, with the inputs and handshakes of this cycle
  task automatic model_step(input logic [NUM_LOOKUPS-1:0] accepted);
    bit write[NUM_PORTS];
    int write_id[NUM_PORTS];
    bit consumed_port[NUM_PORTS];
    key_bits_t consumed_key[NUM_PORTS];
    bit cmp_fire;
    int free_next[NUM_PORTS];
    look_stage_t new_result;
    look_stage_t new_data;
    look_stage_t new_read;
    look_stage_t new_cmp;
    ins_stage_t new_stage2[NUM_PORTS];
    ins_stage_t new_stage1[NUM_PORTS];
    ins_stage_t new_skid[NUM_PORTS];
    stored_t start[NUM_PORTS][key_bits_t];
    int start_count[NUM_PORTS];
    fz_ts_note_t note;
    fz_ts_sw_t swe;

    for (int p = 0; p < NUM_PORTS; p++) begin
      start[p] = stored[p];
      start_count[p] = count_at_start(p);
      exp_occupancy[p] = start_count[p];
      write[p] = 1'b0;
      consumed_port[p] = 1'b0;
      free_next[p] = 0;
      exp_dup_pulse[p] = 1'b0;
      exp_ovf_pulse[p] = 1'b0;
    end

    // insert stage 2
    for (int p = 0; p < NUM_PORTS; p++) begin
      new_stage2[p].valid = 1'b0;
      if (stage2[p].valid && cfg.port[p].enable) begin
        fz_ts_insert_t ins;
        ins = stage2[p].ins;
        if (ins.consumer == CONS_SW) begin
          swe = '{port: fz_port_t'(p), key: ins.key, entry: ins.entry};
          exp_sw[p].push_back(swe);
        end else if (stage2[p].dup) begin
          exp_dup[p]++;
          exp_dup_pulse[p] = 1'b1;
        end else if (stage2[p].full) begin
          exp_ovf[p]++;
          exp_ovf_pulse[p] = 1'b1;
        end else begin
          write[p] = 1'b1;
          write_id[p] = next_id++;
          note = '{port: fz_port_t'(p), key: ins.key};
          if (ins.consumer == CONS_XCHG) begin
            exp_note_xchg[p].push_back(note);
            exp_note_xchg_id[p].push_back(write_id[p]);
          end else if (ins.consumer == CONS_P2P) begin
            exp_note_p2p[p].push_back(note);
            exp_note_p2p_id[p].push_back(write_id[p]);
          end
        end
      end
    end

    // insert stage 1, against the bank as it was at the start of the cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      new_stage2[p] = stage1[p];
      if (stage1[p].valid) begin
        new_stage2[p].dup  = start[p].exists(stage1[p].ins.key);
        new_stage2[p].full = start_count[p] + int'(write[p]) >= TS_DEPTH;
        if (new_stage2[p].dup && cmp_stage.valid && cmp_stage.port == p
            && cmp_stage.key == stage1[p].ins.key) begin
          dup_against_lookup++;
        end
      end
    end

    // insert select
    for (int p = 0; p < NUM_PORTS; p++) begin
      new_skid[p].valid   = 1'b0;
      new_stage1[p].valid = 1'b0;
      if (skid[p].valid) begin
        check(!rx_valid[p] && !tx_valid[p], "stimulus broke insert spacing");
        new_stage1[p] = skid[p];
      end else if (rx_valid[p]) begin
        new_stage1[p].valid = 1'b1;
        new_stage1[p].ins   = rx_ins[p];
        if (tx_valid[p]) begin
          new_skid[p].valid = 1'b1;
          new_skid[p].ins   = tx_ins[p];
        end
      end else if (tx_valid[p]) begin
        new_stage1[p].valid = 1'b1;
        new_stage1[p].ins   = tx_ins[p];
      end
    end

    // lookup pipeline: result, data, read, compare
    new_result.valid = data_stage.valid;
    if (data_stage.valid) begin
      new_result = data_stage;
      if (data_stage.hit) begin
        free_next[data_stage.port]++;
      end
    end

    if (read_stage.valid) begin
      new_data = read_stage;
    end else begin
      new_data.valid = 1'b0;
    end

    // the bank's one comparator serves insert stage 1 first
    cmp_fire = cmp_stage.valid && !(cmp_stage.port < NUM_PORTS && stage1[cmp_stage.port].valid);
    if (cmp_stage.valid && !cmp_fire) begin
      compare_waits++;
    end
    if (cmp_fire) begin
      new_read = cmp_stage;
      new_read.hit = 1'b0;
      new_read.entry = '0;
      if (cmp_stage.port < NUM_PORTS && cfg.port[cmp_stage.port].enable
          && start[cmp_stage.port].exists(
              cmp_stage.key
          )) begin
        new_read.hit = 1'b1;
        new_read.entry = start[cmp_stage.port][cmp_stage.key].entry;
        consumed_port[cmp_stage.port] = 1'b1;
        consumed_key[cmp_stage.port] = cmp_stage.key;
        hits++;
      end else begin
        misses++;
      end
    end else begin
      new_read.valid = 1'b0;
    end

    // arbiter
    if (!cmp_stage.valid || cmp_fire) begin
      new_cmp.valid = 1'b0;
      for (int step = 1; step <= NUM_LOOKUPS; step++) begin
        int client;
        client = (last_client + step) % NUM_LOOKUPS;
        if (!new_cmp.valid && lookup_valid[client]) begin
          new_cmp.valid = 1'b1;
          new_cmp.client = client;
          new_cmp.port = int'(lookup[client].port);
          new_cmp.key = lookup[client].key;
        end
      end
      for (int client = 0; client < NUM_LOOKUPS; client++) begin
        check(accepted[client] == (new_cmp.valid && new_cmp.client == client), $sformatf(
              "lookup ready of client %0d", client));
      end
      if (new_cmp.valid) begin
        last_client = new_cmp.client;
      end
    end else begin
      new_cmp = cmp_stage;
      check(accepted == '0, "lookup taken while the compare stage is held");
    end

    // consume, flush and aging on the stored set
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (consumed_port[p]) begin
        taken_ids[p].push_back(stored[p][consumed_key[p]].id);
        stored[p].delete(consumed_key[p]);
        reserved[p]++;
      end
      if (!cfg.port[p].enable) begin
        foreach (stored[p][k]) begin
          leave(p, stored[p][k].id);
        end
        stored[p].delete();
      end else if (tick && cfg.global_cfg.age_limit != 0) begin
        key_bits_t k;
        key_bits_t expired[$];
        if (stored[p].first(k)) begin
          do begin
            if (pending[p].exists(stored[p][k].id)) begin
              // waits for its notification to be taken
            end else if (stored[p][k].age == int'(cfg.global_cfg.age_limit) - 1) begin
              expired.push_back(k);
            end else begin
              stored[p][k].age++;
            end
          end while (stored[p].next(
              k
          ));
        end
        foreach (expired[i]) begin
          leave(p, stored[p][expired[i]].id);
          stored[p].delete(expired[i]);
          exp_aged[p]++;
        end
        if (consumed_port[p] && start[p][consumed_key[p]].age == int'(cfg.global_cfg.age_limit) - 1) begin
          consume_at_expiry++;
        end
      end
      reserved[p] -= free_next[p];
      repeat (free_next[p]) leave(p, taken_ids[p].pop_front());
      if (write[p]) begin
        stored[p][stage2[p].ins.key] = '{entry: stage2[p].ins.entry, age: 0, id: write_id[p]};
        if (stage2[p].ins.consumer != CONS_STORE) begin
          pending[p][write_id[p]] = 1'b1;
        end
        if (stage1[p].valid && new_stage2[p].valid && !new_stage2[p].dup && !new_stage2[p].full) begin
          stored_same_cycle_pairs++;
        end
      end
      check(count_at_start(p) <= TS_DEPTH, "model bank over capacity");
      if (pending[p].num() > most_pending) begin
        most_pending = pending[p].num();
      end
    end

    // a notification taken in the cycle before releases its entry at the end of this one
    foreach (release_due[i]) begin
      pending[release_port_due[i]].delete(release_due[i]);
      held[release_port_due[i]].delete(release_due[i]);
    end
    release_due = release_now;
    release_port_due = release_port_now;
    release_now.delete();
    release_port_now.delete();

    // tick counter
    if (cfg.global_cfg.age_tick == 0) begin
      tick_count = 0;
      tick = 1'b0;
    end else if (tick_count + 1 >= int'(cfg.global_cfg.age_tick)) begin
      tick_count = 0;
      tick = 1'b1;
    end else begin
      tick_count++;
      tick = 1'b0;
    end

    result_stage = new_result;
    data_stage = new_data;
    read_stage = new_read;
    cmp_stage = new_cmp;
    stage2 = new_stage2;
    stage1 = new_stage1;
    skid = new_skid;
  endtask

  // state after a reset edge; pulses still pending in the block are dropped
  task automatic model_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      stored[p].delete();
      reserved[p] = 0;
      taken_ids[p].delete();
      pending[p].delete();
      held[p].delete();
      exp_note_xchg_id[p].delete();
      exp_note_p2p_id[p].delete();
      skid[p].valid = 1'b0;
      stage1[p].valid = 1'b0;
      stage2[p].valid = 1'b0;
      exp_note_xchg[p].delete();
      exp_note_p2p[p].delete();
      exp_sw[p].delete();
      exp_dup_pulse[p] = 1'b0;
      exp_ovf_pulse[p] = 1'b0;
      exp_dup[p] = seen_dup[p];
      exp_ovf[p] = seen_ovf[p];
      exp_aged[p] = seen_aged[p];
      exp_occupancy[p] = 0;
      seen_occupancy[p] = 0;
    end
    release_now.delete();
    release_port_now.delete();
    release_due.delete();
    release_port_due.delete();
    cmp_stage.valid = 1'b0;
    read_stage.valid = 1'b0;
    data_stage.valid = 1'b0;
    result_stage.valid = 1'b0;
    last_client = NUM_LOOKUPS - 1;
    tick_count = 0;
    tick = 1'b0;
    lost_notes = seen_note_overflow;
    lost_sw = seen_sw_overflow;
    resets++;
  endtask

  // checks of the registered outputs, before new inputs are driven
  task automatic check_outputs();
    for (int client = 0; client < NUM_LOOKUPS; client++) begin
      bit exp_valid;
      exp_valid = result_stage.valid && result_stage.client == client;
      check(result_valid[client] === exp_valid, $sformatf("result valid of client %0d", client));
      if (exp_valid && result_valid[client] === 1'b1) begin
        check(result[client].hit === result_stage.hit, $sformatf("result hit of client %0d", client
              ));
        check(result[client].entry === result_stage.entry, $sformatf(
              "result entry of client %0d", client));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(duplicate[p] === exp_dup_pulse[p], $sformatf("duplicate pulse of port %0d", p));
      check(overflow[p] === exp_ovf_pulse[p], $sformatf("overflow pulse of port %0d", p));
      seen_dup[p] += int'(duplicate[p] === 1'b1);
      seen_ovf[p] += int'(overflow[p] === 1'b1);
      seen_aged[p] += int'(aged[p] === 1'b1);
      check(seen_aged[p] <= exp_aged[p], $sformatf("aged pulse ahead of the model on port %0d", p));
      check(occupancy[p] === fz_ts_occupancy_t'(exp_occupancy[p]), $sformatf(
            "occupancy of port %0d: %0d against %0d", p, occupancy[p], exp_occupancy[p]));
      if (exp_occupancy[p] == TS_DEPTH) begin
        full_seen++;
      end
      if (exp_occupancy[p] + 1 < seen_occupancy[p]) begin
        multi_free_seen++;
        if (!cfg.port[p].enable) begin
          flush_seen++;
        end
      end
      seen_occupancy[p] = exp_occupancy[p];
    end
    seen_note_overflow += int'(note_overflow === 1'b1);
    seen_sw_overflow += int'(sw_overflow === 1'b1);
  endtask

  // a popped item must come from its port's expected queue; skipped ones were lost
  task automatic pop_note(fz_ts_note_t got, bit p2p);
    int p;
    int position;
    p = int'(got.port);
    position = -1;
    if (p < NUM_PORTS) begin
      if (p2p) begin
        for (int i = 0; i < exp_note_p2p[p].size(); i++) begin
          if (position < 0 && exp_note_p2p[p][i] == got) begin
            position = i;
          end
        end
      end else begin
        for (int i = 0; i < exp_note_xchg[p].size(); i++) begin
          if (position < 0 && exp_note_xchg[p][i] == got) begin
            position = i;
          end
        end
      end
    end
    check(position >= 0, $sformatf("notification for %s not expected", p2p ? "p2p" : "xchg"));
    if (position >= 0) begin
      lost_notes += position;
      repeat (position + 1) begin
        int id;
        if (p2p) begin
          void'(exp_note_p2p[p].pop_front());
          id = exp_note_p2p_id[p].pop_front();
        end else begin
          void'(exp_note_xchg[p].pop_front());
          id = exp_note_xchg_id[p].pop_front();
        end
        release_now.push_back(id);
        release_port_now.push_back(p);
      end
    end
  endtask

  task automatic pop_sw(fz_ts_sw_t got);
    int p;
    int position;
    p = int'(got.port);
    position = -1;
    if (p < NUM_PORTS) begin
      for (int i = 0; i < exp_sw[p].size(); i++) begin
        if (position < 0 && exp_sw[p][i] == got) begin
          position = i;
        end
      end
    end
    check(position >= 0, "software timestamp not expected");
    if (position >= 0) begin
      lost_sw += position;
      repeat (position + 1) void'(exp_sw[p].pop_front());
    end
  endtask

  // one clock cycle: check, drive, handshake, model
  task automatic cycle();
    logic [NUM_LOOKUPS-1:0] accepted;
    @(negedge clk);
    cycle_count++;
    if (cycle_count > WATCHDOG) begin
      $fatal(1, "tb_ts_store: watchdog after %0d cycles", cycle_count);
    end
    check_outputs();
    #1;
    accepted = lookup_valid & lookup_ready;
    if (!rst_n) begin
      check(accepted == '0 && !note_xchg_valid && !note_p2p_valid && !sw_valid,
            "transfer offered in reset");
      model_reset();
    end else begin
      if (note_xchg_valid && note_xchg_ready) begin
        pop_note(note_xchg, 1'b0);
      end
      if (note_p2p_valid && note_p2p_ready) begin
        pop_note(note_p2p, 1'b1);
      end
      if (sw_valid && sw_ready) begin
        pop_sw(sw);
      end
      model_step(accepted);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rx_valid[p]) begin
        last_rx[p] = cycle_count;
      end
      if (tx_valid[p]) begin
        last_tx[p] = cycle_count;
      end
    end
    @(posedge clk);
    #1;
    rx_valid = '0;
    tx_valid = '0;
    lookup_valid = lookup_valid & ~accepted;
  endtask

  function automatic bit rx_free(int p);
    return cycle_count - last_rx[p] >= 3 && !skid[p].valid;
  endfunction

  function automatic bit tx_free(int p);
    return cycle_count - last_tx[p] >= 3 && !skid[p].valid;
  endfunction

  function automatic fz_ts_insert_t make_insert(fz_ts_key_t key, bit tx);
    fz_ts_insert_t ins;
    ins.key = key;
    ins.key.tx = tx;
    ins.entry = random_entry();
    if (tx && $urandom_range(99, 0) < sw_share) begin
      ins.consumer = CONS_SW;
    end else begin
      ins.consumer = fz_consumer_e'($urandom_range(2, 0));
    end
    return ins;
  endfunction

  // a key stored in the model, or a random one from the pool
  function automatic fz_ts_key_t pick_lookup_key(int port);
    key_bits_t k;
    int skip;
    if (stored[port].num() > 0 && $urandom_range(99, 0) < known_lookup_share) begin
      skip = $urandom_range(stored[port].num() - 1, 0);
      void'(stored[port].first(k));
      repeat (skip) void'(stored[port].next(k));
      return fz_ts_key_t'(k);
    end
    return key_pool[port][$urandom_range(KEYS_PER_PORT-1, 0)];
  endfunction

  task automatic random_inputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rx_free(p) && $urandom_range(99, 0) < rx_rate) begin
        rx_valid[p] = 1'b1;
        rx_ins[p]   = make_insert(key_pool[p][$urandom_range(KEYS_PER_PORT-1, 0)], 1'b0);
      end
      if (tx_free(p) && $urandom_range(99, 0) < tx_rate) begin
        tx_valid[p] = 1'b1;
        tx_ins[p]   = make_insert(key_pool[p][$urandom_range(KEYS_PER_PORT-1, 0)], 1'b1);
      end
    end
    for (int client = 0; client < NUM_LOOKUPS; client++) begin
      if (!lookup_valid[client] && $urandom_range(99, 0) < lookup_rate) begin
        int port;
        port = $urandom_range(NUM_PORTS - 1, 0);
        lookup_valid[client] = 1'b1;
        lookup[client].port = fz_port_t'(port);
        lookup[client].key = pick_lookup_key(port);
        // a build with fewer ports also sees lookups for the ports it lacks
        if (NUM_PORTS < MAX_PORTS && $urandom_range(99, 0) < 5) begin
          lookup[client].port = fz_port_t'($urandom_range(MAX_PORTS - 1, NUM_PORTS));
        end
      end
    end
    note_xchg_ready = $urandom_range(99, 0) < ready_rate;
    note_p2p_ready = $urandom_range(99, 0) < ready_rate;
    sw_ready = $urandom_range(99, 0) < ready_rate;
  endtask

  task automatic run_random(int cycles);
    repeat (cycles) begin
      random_inputs();
      cycle();
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) cycle();
  endtask

  task automatic drain();
    rx_rate = 0;
    tx_rate = 0;
    lookup_rate = 0;
    ready_rate = 100;
    note_xchg_ready = 1'b1;
    note_p2p_ready = 1'b1;
    sw_ready = 1'b1;
    while (lookup_valid != '0) cycle();
    idle(80);
  endtask

  task automatic wait_lookup_done(int client);
    while (lookup_valid[client]) cycle();
    idle(6);
  endtask

  task automatic insert_rx(int port, fz_ts_key_t key, fz_consumer_e consumer);
    rx_valid[port] = 1'b1;
    rx_ins[port] = '{key: key, entry: random_entry(), consumer: consumer};
    rx_ins[port].key.tx = 1'b0;
  endtask

  task automatic insert_tx(int port, fz_ts_key_t key, fz_consumer_e consumer);
    tx_valid[port] = 1'b1;
    tx_ins[port] = '{key: key, entry: random_entry(), consumer: consumer};
    tx_ins[port].key.tx = 1'b1;
  endtask

  task automatic request(int client, int port, fz_ts_key_t key);
    lookup_valid[client] = 1'b1;
    lookup[client] = '{port: fz_port_t'(port), key: key};
  endtask

  // murphi: an rx and a tx insert one cycle apart both find a free entry
  task automatic case_free_bypass();
    fz_ts_key_t a;
    fz_ts_key_t b;
    fz_ts_key_t c;
    fz_ts_key_t d;
    int first;
    int second;
    int first_before;
    int second_before;
    int pairs_before;
    first = case_port(2);
    second = case_port(3);
    first_before = stored[first].num();
    second_before = stored[second].num();
    pairs_before = stored_same_cycle_pairs;
    a = random_key();
    a.tx = 1'b0;
    b = a;
    b.tx = 1'b1;
    c = random_key();
    c.tx = 1'b1;
    // one bank would refuse a second copy of a
    d = a;
    if (first == second) begin
      d = random_key();
      d.tx = 1'b0;
    end
    insert_rx(first, a, CONS_STORE);
    cycle();
    insert_tx(first, b, CONS_STORE);
    cycle();
    idle(4);
    insert_rx(second, d, CONS_STORE);
    insert_tx(second, c, CONS_STORE);
    cycle();
    idle(4);
    if (first == second) begin
      check(stored[first].num() == first_before + 4, "directed inserts not stored");
    end else begin
      check(stored[first].num() == first_before + 2 && stored[second].num() == second_before + 2,
            "directed inserts not stored");
    end
    check(stored_same_cycle_pairs > pairs_before, "back-to-back insert case did not meet");
    request(LOOKUP_MSG_RX, first, a);
    request(LOOKUP_XCHG, first, b);
    request(LOOKUP_P2P, second, c);
    cycle();
    while (lookup_valid != '0) cycle();
    request(LOOKUP_MSG_RX, second, d);
    wait_lookup_done(LOOKUP_MSG_RX);
  endtask

  // murphi: a lookup whose compare waits behind an rx and a tx insert of its bank
  task automatic case_compare_wait();
    fz_ts_key_t keys[4];
    int port;
    int waits_before;
    port = case_port(4);
    waits_before = compare_waits;
    for (int i = 0; i < 4; i++) begin
      keys[i] = random_key();
      keys[i].tx = 1'(i);
    end
    insert_rx(port, keys[0], CONS_STORE);
    cycle();
    idle(4);
    request(LOOKUP_MSG_RX, port, keys[0]);
    insert_rx(port, keys[2], CONS_STORE);
    insert_tx(port, keys[3], CONS_STORE);
    cycle();
    idle(8);
    check(compare_waits >= waits_before + 2, "compare wait case did not meet");
    request(LOOKUP_XCHG, port, keys[2]);
    wait_lookup_done(LOOKUP_XCHG);
    request(LOOKUP_P2P, 4, keys[3]);
    wait_lookup_done(LOOKUP_P2P);
  endtask

  // murphi: a lookup and the tick that expires its entry in one cycle
  task automatic case_consume_at_expiry();
    fz_ts_key_t key;
    int port;
    int count_before;
    port = case_port(5);
    count_before = consume_at_expiry;
    cfg.global_cfg.age_tick = 16'd12;
    cfg.global_cfg.age_limit = 4'd1;
    for (int attempt = 0; attempt < 3 && consume_at_expiry == count_before; attempt++) begin
      key = random_key();
      key.tx = 1'b0;
      while (tick_count != 0) cycle();
      insert_rx(port, key, CONS_STORE);
      cycle();
      // accept the request in the cycle count_before the tick, so it compares in the tick cycle
      while (tick_count != int'(cfg.global_cfg.age_tick) - 1) cycle();
      request(LOOKUP_MSG_RX, port, key);
      wait_lookup_done(LOOKUP_MSG_RX);
    end
    check(consume_at_expiry > count_before, "lookup at expiry case did not meet");
    cfg.global_cfg.age_tick  = 16'd0;
    cfg.global_cfg.age_limit = 4'd0;
    idle(4);
  endtask

  // a lookup of a stored key that waits for a duplicate insert of that key
  task automatic case_dup_against_lookup();
    fz_ts_key_t key;
    int port;
    int count_before;
    port = case_port(6);
    count_before = dup_against_lookup;
    for (int attempt = 0; attempt < 6 && dup_against_lookup == count_before; attempt++) begin
      key = random_key();
      key.tx = 1'b0;
      insert_rx(port, key, CONS_STORE);
      cycle();
      idle(4);
      request(LOOKUP_MSG_RX, port, key);
      idle(attempt);
      insert_rx(port, key, CONS_STORE);
      cycle();
      wait_lookup_done(LOOKUP_MSG_RX);
      idle(4);
    end
    check(dup_against_lookup > count_before, "duplicate against lookup case did not meet");
    drain();
  endtask

  // equal sequenceIds from 32 sources on one port, two of them colliding in crc-16
  task automatic case_equal_sequence_ids();
    fz_port_id_t ids[32];
    fz_port_id_t seen[logic [15:0]];
    fz_port_id_t candidate;
    fz_ts_key_t key;
    bit found;
    int port;
    int stored_before;
    port = case_port(7);
    stored_before = stored[port].num();
    found = 1'b0;
    while (!found) begin
      candidate.clock_id = {$urandom(), $urandom()};
      candidate.port_num = 16'd1;
      if (seen.exists(crc16(candidate)) && seen[crc16(candidate)] != candidate) begin
        ids[0] = seen[crc16(candidate)];
        ids[1] = candidate;
        found  = 1'b1;
      end else begin
        seen[crc16(candidate)] = candidate;
      end
    end
    check(crc16(ids[0]) == crc16(ids[1]) && ids[0] != ids[1], "crc-16 collision");
    for (int i = 2; i < 32; i++) begin
      ids[i].clock_id = ids[0].clock_id;
      ids[i].port_num = 16'(i);
    end
    key = random_key();
    key.tx = 1'b0;
    key.event_type = EV_DELAY_REQ;
    for (int i = 0; i < 32; i++) begin
      key.source = ids[i];
      insert_rx(port, key, CONS_STORE);
      cycle();
      idle(2);
    end
    idle(4);
    check(stored[port].num() == stored_before + 32,
          "equal sequenceIds from 32 sources not all stored");
    for (int i = 31; i >= 0; i--) begin
      key.source = ids[i];
      request(i % NUM_LOOKUPS, port, key);
      wait_lookup_done(i % NUM_LOOKUPS);
    end
  endtask

  // fill one bank past its depth
  task automatic case_overflow();
    fz_ts_key_t key;
    int port;
    int overflows_before;
    port = case_port(1);
    overflows_before = exp_ovf[port];
    for (int i = 0; i < TS_DEPTH + 6; i++) begin
      key = random_key();
      key.sequence_id = 16'(i);
      if (i % 2 == 0) begin
        insert_rx(port, key, CONS_STORE);
      end else begin
        insert_tx(port, key, CONS_STORE);
      end
      cycle();
      idle(2);
    end
    idle(4);
    check(exp_ovf[port] >= overflows_before + 6, "overflow case did not overflow");
  endtask

  task automatic case_flush();
    cfg.port[0].enable = 1'b0;
    cfg.port[case_port(3)].enable = 1'b0;
    run_random(30);
    cfg.port[0].enable = 1'b1;
    cfg.port[case_port(3)].enable = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    cfg = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1'b1;
      last_rx[p] = -10;
      last_tx[p] = -10;
      reserved[p] = 0;
      skid[p].valid = 1'b0;
      stage1[p].valid = 1'b0;
      stage2[p].valid = 1'b0;
      for (int k = 0; k < KEYS_PER_PORT; k++) begin
        key_pool[p][k] = random_key();
        // equal sequenceIds from other sources
        if (k % 4 == 1) begin
          key_pool[p][k] = key_pool[p][k-1];
          key_pool[p][k].source.port_num = key_pool[p][k].source.port_num + 16'd1;
        end
      end
    end
    cmp_stage.valid = 1'b0;
    read_stage.valid = 1'b0;
    data_stage.valid = 1'b0;
    result_stage.valid = 1'b0;
    last_client = NUM_LOOKUPS - 1;
    tick_count = 0;
    tick = 1'b0;
    rx_valid = '0;
    tx_valid = '0;
    rx_ins = '0;
    tx_ins = '0;
    lookup_valid = '0;
    lookup = '0;
    note_xchg_ready = 1'b1;
    note_p2p_ready = 1'b1;
    sw_ready = 1'b1;
    sw_share = 10;
    known_lookup_share = 60;

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // directed cases
    case_free_bypass();
    case_compare_wait();
    case_consume_at_expiry();
    case_dup_against_lookup();
    case_equal_sequence_ids();
    drain();
    case_overflow();
    drain();

    // random traffic, no aging
    rx_rate = 20;
    tx_rate = 20;
    lookup_rate = 40;
    ready_rate = 80;
    run_random(6000);

    // heavy inserts and backpressure on the queues, with as many software timestamps per cycle
    // in a smaller build
    rx_rate = 60;
    tx_rate = 60;
    lookup_rate = 20;
    ready_rate = 5;
    sw_share = 80 / NUM_PORTS;
    run_random(3000);
    sw_share = 10;
    drain();

    // aging
    cfg.global_cfg.age_tick = 16'd25;
    cfg.global_cfg.age_limit = 4'd3;
    rx_rate = 25;
    tx_rate = 25;
    lookup_rate = 30;
    ready_rate = 70;
    run_random(6000);

    // reset in mid-traffic, with requests waiting for the first cycle after it
    run_random(500);
    rst_n = 1'b0;
    run_random(3);
    rst_n = 1'b1;
    run_random(1000);
    for (int client = 0; client < NUM_LOOKUPS; client++) begin
      request(client, client, key_pool[case_port(client)][0]);
    end
    rst_n = 1'b0;
    cycle();
    rst_n = 1'b1;
    run_random(1000);

    // port disable under traffic
    case_flush();
    run_random(2000);
    case_flush();
    drain();

    // everything left ages out
    cfg.global_cfg.age_tick  = 16'd4;
    cfg.global_cfg.age_limit = 4'd2;
    idle(200);

    // a lost item that no later item of its port passed is still queued
    for (int p = 0; p < NUM_PORTS; p++) begin
      lost_notes += exp_note_xchg[p].size() + exp_note_p2p[p].size();
      lost_sw += exp_sw[p].size();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(seen_dup[p] == exp_dup[p], $sformatf("duplicate count of port %0d", p));
      check(seen_ovf[p] == exp_ovf[p], $sformatf("overflow count of port %0d", p));
      check(seen_aged[p] == exp_aged[p], $sformatf(
            "aged count of port %0d: %0d against %0d", p, seen_aged[p], exp_aged[p]));
      check(stored[p].num() == 0 && held[p].num() == 0, "entries left after aging");
    end
    check(seen_note_overflow == lost_notes, $sformatf(
          "note overflow count %0d against %0d lost", seen_note_overflow, lost_notes));
    check(seen_sw_overflow == lost_sw, $sformatf(
          "software overflow count %0d against %0d lost", seen_sw_overflow, lost_sw));
    check(lost_notes == 0, "notification lost");
    check(lost_sw > 0, "software queue overflow never exercised");
    check(most_pending > 2 * QUEUE_DEPTH, "notifications never held past the queues");
    check(hits > 1000 && misses > 100, "too few lookups");
    check(resets == 4, "mid-traffic resets not applied");
    check(full_seen > 0, "no bank was shown full");
    check(multi_free_seen > flush_seen && flush_seen > 0,
          "occupancy never fell by more than one in a cycle for a tick and a flush");

    $display("tb_ts_store: hits %0d misses %0d compare waits %0d lost notes %0d lost sw %0d", hits,
             misses, compare_waits, lost_notes, lost_sw);
    $display("tb_ts_store: most notifications pending in one bank %0d", most_pending);
    $display("tb_ts_store: occupancy full %0d, falls of several %0d, in a flush %0d", full_seen,
             multi_free_seen, flush_seen);
    $display("tb_ts_store: %0d checks passed", checks);
    $finish;
  end

endmodule
