module fz_ts_store
  import fz_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int TS_DEPTH  = 64
) (
    input logic    i_clk,
    input logic    i_rst_n,
    // only the age settings and the port enables are read
    /* verilator lint_off UNUSEDSIGNAL */
    input fz_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // inserts
    input logic          [NUM_PORTS-1:0] i_rx_ins_valid,
    input fz_ts_insert_t [NUM_PORTS-1:0] i_rx_ins,
    input logic          [NUM_PORTS-1:0] i_tx_ins_valid,
    input fz_ts_insert_t [NUM_PORTS-1:0] i_tx_ins,

    // lookups
    input  logic          [NUM_LOOKUPS-1:0] i_lookup_valid,
    output logic          [NUM_LOOKUPS-1:0] o_lookup_ready,
    input  fz_ts_lookup_t [NUM_LOOKUPS-1:0] i_lookup,
    output logic          [NUM_LOOKUPS-1:0] o_result_valid,
    output fz_ts_result_t [NUM_LOOKUPS-1:0] o_result,

    // notifications and software timestamps
    output logic        o_note_xchg_valid,
    input  logic        i_note_xchg_ready,
    output fz_ts_note_t o_note_xchg,
    output logic        o_note_p2p_valid,
    input  logic        i_note_p2p_ready,
    output fz_ts_note_t o_note_p2p,
    output logic        o_sw_valid,
    input  logic        i_sw_ready,
    output fz_ts_sw_t   o_sw,

    // events
    output logic [NUM_PORTS-1:0] o_duplicate,
    output logic [NUM_PORTS-1:0] o_overflow,
    output logic [NUM_PORTS-1:0] o_aged,
    output logic                 o_note_overflow,
    output logic                 o_sw_overflow,

    // entries in use per bank
    output fz_ts_occupancy_t [NUM_PORTS-1:0] o_occupancy
);

  localparam int CLIENT_W = $clog2(NUM_LOOKUPS);
  localparam int BANK_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int OUT_DEPTH = 4;
  localparam int NOTE_W = $bits(fz_ts_note_t);
  localparam int INDEX_W = (TS_DEPTH > 1) ? $clog2(TS_DEPTH) : 1;
  localparam int HELD_W = INDEX_W + NOTE_W;
  localparam int SW_W = $bits(fz_ts_sw_t);

  typedef logic [CLIENT_W-1:0] client_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [INDEX_W-1:0] index_t;

  // age tick
  logic          [         15:0]             tick_count_r;
  logic                                      tick_r;

  // arbiter
  client_t                                   last_client_r;
  client_t                                   pick;
  logic                                      pick_found;
  fz_ts_lookup_t                             pick_request;
  logic                                      compare_ready;

  // compare stage
  logic                                      compare_valid_r;
  client_t                                   compare_client_r;
  bank_t                                     compare_bank_r;
  logic                                      compare_in_range_r;
  fz_ts_key_t                                compare_key_r;
  logic                                      compare_wait;
  logic                                      compare_fire;

  // read stage
  logic                                      read_valid_r;
  client_t                                   read_client_r;
  bank_t                                     read_bank_r;
  logic                                      read_in_range_r;
  logic                                      read_hit;

  // data stage
  logic                                      data_valid_r;
  client_t                                   data_client_r;
  bank_t                                     data_bank_r;
  logic                                      data_hit_r;

  // result
  logic                                      result_valid_r;
  client_t                                   result_client_r;
  fz_ts_result_t                             result_r;

  // bank signals
  logic          [NUM_PORTS-1:0]             bank_busy;
  logic          [NUM_PORTS-1:0]             bank_compare;
  logic          [NUM_PORTS-1:0]             bank_hit;
  logic          [NUM_PORTS-1:0]             bank_read;
  fz_ts_entry_t  [NUM_PORTS-1:0]             bank_rdata;
  logic                                      compare_bank_busy;
  logic                                      read_bank_hit;
  fz_ts_entry_t                              data_bank_rdata;
  logic          [NUM_PORTS-1:0]             note_xchg_valid;
  logic          [NUM_PORTS-1:0]             note_xchg_ready;
  fz_ts_note_t   [NUM_PORTS-1:0]             note_xchg;
  logic          [NUM_PORTS-1:0]             note_p2p_valid;
  logic          [NUM_PORTS-1:0]             note_p2p_ready;
  fz_ts_note_t   [NUM_PORTS-1:0]             note_p2p;
  logic          [NUM_PORTS-1:0]             sw_valid;
  logic          [NUM_PORTS-1:0]             sw_ready;
  fz_ts_sw_t     [NUM_PORTS-1:0]             sw;
  logic          [NUM_PORTS-1:0]             note_overflow;
  logic          [NUM_PORTS-1:0]             sw_overflow;
  index_t        [NUM_PORTS-1:0]             note_xchg_index;
  index_t        [NUM_PORTS-1:0]             note_p2p_index;
  logic          [NUM_PORTS-1:0][HELD_W-1:0] note_xchg_bits;
  logic          [NUM_PORTS-1:0][HELD_W-1:0] note_p2p_bits;
  logic          [NUM_PORTS-1:0][  SW_W-1:0] sw_bits;
  logic          [   HELD_W-1:0]             note_xchg_out;
  logic          [   HELD_W-1:0]             note_p2p_out;
  logic          [     SW_W-1:0]             sw_out;

  // release of a notified entry, the cycle after its destination took the notification
  logic                                      release_xchg_r;
  fz_port_t                                  release_xchg_port_r;
  index_t                                    release_xchg_index_r;
  logic                                      release_p2p_r;
  fz_port_t                                  release_p2p_port_r;
  index_t                                    release_p2p_index_r;
  logic          [NUM_PORTS-1:0]             release_xchg;
  logic          [NUM_PORTS-1:0]             release_p2p;

  // one tick every age_tick cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
      tick_r       <= 1'b0;
    end else if (i_cfg.global_cfg.age_tick == '0) begin
      tick_count_r <= '0;
      tick_r       <= 1'b0;
    end else if ({1'b0, tick_count_r} + 17'd1 >= {1'b0, i_cfg.global_cfg.age_tick}) begin
      tick_count_r <= '0;
      tick_r       <= 1'b1;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
      tick_r       <= 1'b0;
    end
  end

  // lookup arbiter, round robin after the last client served
  always_comb begin
    pick_found   = 1'b0;
    pick         = '0;
    pick_request = '0;
    for (int step = 1; step <= NUM_LOOKUPS; step++) begin
      int position;
      position = int'(last_client_r) + step;
      if (position >= NUM_LOOKUPS) begin
        position = position - NUM_LOOKUPS;
      end
      for (int client = 0; client < NUM_LOOKUPS; client++) begin
        if (!pick_found && (position == client) && i_lookup_valid[client]) begin
          pick_found   = 1'b1;
          pick         = client_t'(client);
          pick_request = i_lookup[client];
        end
      end
    end
  end

  assign compare_ready = !compare_valid_r || compare_fire;

  always_comb begin
    o_lookup_ready = '0;
    for (int client = 0; client < NUM_LOOKUPS; client++) begin
      o_lookup_ready[client] = compare_ready && pick_found && i_rst_n && (pick == client_t'(client));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_client_r   <= client_t'(NUM_LOOKUPS - 1);
      compare_valid_r <= 1'b0;
    end else if (compare_ready) begin
      compare_valid_r <= pick_found;
      if (pick_found) begin
        last_client_r <= pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (compare_ready && pick_found) begin
      compare_client_r   <= pick;
      compare_bank_r     <= bank_t'(pick_request.port);
      compare_in_range_r <= int'(pick_request.port) < NUM_PORTS;
      compare_key_r      <= pick_request.key;
    end
  end

  // compare stage: the target bank compares and takes a matching entry. A bank has one key
  // comparator, so the lookup waits while the bank's first insert stage holds an insert.
  assign compare_wait = compare_in_range_r && compare_bank_busy;
  assign compare_fire = compare_valid_r && !compare_wait;

  always_comb begin
    bank_compare = '0;
    if (compare_fire && compare_in_range_r) begin
      bank_compare[compare_bank_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= compare_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (compare_fire) begin
      read_client_r   <= compare_client_r;
      read_bank_r     <= compare_bank_r;
      read_in_range_r <= compare_in_range_r;
    end
  end

  // read stage: a hit reads the row of its entry
  assign read_hit = read_in_range_r && read_bank_hit;

  always_comb begin
    bank_read = '0;
    if (read_valid_r && read_hit) begin
      bank_read[read_bank_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
    end else begin
      data_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      data_client_r <= read_client_r;
      data_bank_r   <= read_bank_r;
      data_hit_r    <= read_hit;
    end
  end

  // data stage: capture the row in the only cycle it is defined
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_valid_r) begin
      result_client_r <= data_client_r;
      result_r.hit    <= data_hit_r;
      result_r.entry  <= data_hit_r ? data_bank_rdata : '0;
    end
  end

  always_comb begin
    o_result_valid = '0;
    if (result_valid_r) begin
      o_result_valid[result_client_r] = 1'b1;
    end
    for (int client = 0; client < NUM_LOOKUPS; client++) begin
      o_result[client] = o_result_valid[client] ? result_r : '0;
    end
  end

  // bank selects, written as loops so that one port needs no index past the end
  always_comb begin
    compare_bank_busy = 1'b0;
    read_bank_hit     = 1'b0;
    data_bank_rdata   = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (compare_bank_r == bank_t'(port)) begin
        compare_bank_busy = bank_busy[port];
      end
      if (read_bank_r == bank_t'(port)) begin
        read_bank_hit = bank_hit[port];
      end
      if (data_bank_r == bank_t'(port)) begin
        data_bank_rdata = bank_rdata[port];
      end
    end
  end

  // banks
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bank
    fz_ts_bank #(
        .PORT    (port),
        .TS_DEPTH(TS_DEPTH)
    ) u_bank (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_enable            (i_cfg.port[port].enable),
        .i_tick              (tick_r),
        .i_age_limit         (i_cfg.global_cfg.age_limit),
        .i_rx_valid          (i_rx_ins_valid[port]),
        .i_rx                (i_rx_ins[port]),
        .i_tx_valid          (i_tx_ins_valid[port]),
        .i_tx                (i_tx_ins[port]),
        .o_compare_busy      (bank_busy[port]),
        .i_compare           (bank_compare[port]),
        .i_compare_key       (compare_key_r),
        .o_hit               (bank_hit[port]),
        .i_read              (bank_read[port]),
        .o_rdata             (bank_rdata[port]),
        .o_note_xchg_valid   (note_xchg_valid[port]),
        .i_note_xchg_ready   (note_xchg_ready[port]),
        .o_note_xchg         (note_xchg[port]),
        .o_note_p2p_valid    (note_p2p_valid[port]),
        .i_note_p2p_ready    (note_p2p_ready[port]),
        .o_note_p2p          (note_p2p[port]),
        .o_sw_valid          (sw_valid[port]),
        .i_sw_ready          (sw_ready[port]),
        .o_sw                (sw[port]),
        .i_release_xchg      (release_xchg[port]),
        .i_release_xchg_index(release_xchg_index_r),
        .i_release_p2p       (release_p2p[port]),
        .i_release_p2p_index (release_p2p_index_r),
        .o_note_xchg_index   (note_xchg_index[port]),
        .o_note_p2p_index    (note_p2p_index[port]),
        .o_duplicate         (o_duplicate[port]),
        .o_overflow          (o_overflow[port]),
        .o_aged              (o_aged[port]),
        .o_note_overflow     (note_overflow[port]),
        .o_sw_overflow       (sw_overflow[port]),
        .o_occupancy         (o_occupancy[port])
    );

    assign note_xchg_bits[port] = {note_xchg_index[port], note_xchg[port]};
    assign note_p2p_bits[port] = {note_p2p_index[port], note_p2p[port]};
    assign release_xchg[port] = release_xchg_r && (release_xchg_port_r == fz_port_t'(port));
    assign release_p2p[port] = release_p2p_r && (release_p2p_port_r == fz_port_t'(port));
    assign sw_bits[port] = sw[port];
  end

  // merge the port queues
  fz_ts_merge #(
      .NUM_PORTS(NUM_PORTS),
      .WIDTH    (HELD_W),
      .DEPTH    (OUT_DEPTH)
  ) u_note_xchg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(note_xchg_valid),
      .o_ready(note_xchg_ready),
      .i_data (note_xchg_bits),
      .o_valid(o_note_xchg_valid),
      .i_ready(i_note_xchg_ready),
      .o_data (note_xchg_out)
  );

  fz_ts_merge #(
      .NUM_PORTS(NUM_PORTS),
      .WIDTH    (HELD_W),
      .DEPTH    (OUT_DEPTH)
  ) u_note_p2p (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(note_p2p_valid),
      .o_ready(note_p2p_ready),
      .i_data (note_p2p_bits),
      .o_valid(o_note_p2p_valid),
      .i_ready(i_note_p2p_ready),
      .o_data (note_p2p_out)
  );

  fz_ts_merge #(
      .NUM_PORTS(NUM_PORTS),
      .WIDTH    (SW_W),
      .DEPTH    (OUT_DEPTH)
  ) u_sw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sw_valid),
      .o_ready(sw_ready),
      .i_data (sw_bits),
      .o_valid(o_sw_valid),
      .i_ready(i_sw_ready),
      .o_data (sw_out)
  );

  // queue storage is not reset, so outputs read zero while their valid is low
  assign o_note_xchg = o_note_xchg_valid ? fz_ts_note_t'(note_xchg_out[NOTE_W-1:0]) : '0;
  assign o_note_p2p  = o_note_p2p_valid ? fz_ts_note_t'(note_p2p_out[NOTE_W-1:0]) : '0;

  // a taken notification frees its entry for aging and reuse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_xchg_r <= 1'b0;
      release_p2p_r  <= 1'b0;
    end else begin
      release_xchg_r <= o_note_xchg_valid && i_note_xchg_ready;
      release_p2p_r  <= o_note_p2p_valid && i_note_p2p_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    release_xchg_port_r  <= o_note_xchg.port;
    release_xchg_index_r <= index_t'(note_xchg_out[HELD_W-1:NOTE_W]);
    release_p2p_port_r   <= o_note_p2p.port;
    release_p2p_index_r  <= index_t'(note_p2p_out[HELD_W-1:NOTE_W]);
  end
  assign o_sw = o_sw_valid ? fz_ts_sw_t'(sw_out) : '0;

  // losses in several ports in one cycle leave as separate pulses
  fz_ts_pulse #(
      .NUM_IN (NUM_PORTS),
      .COUNT_W(8)
  ) u_note_overflow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(note_overflow),
      .o_pulse(o_note_overflow)
  );

  fz_ts_pulse #(
      .NUM_IN (NUM_PORTS),
      .COUNT_W(8)
  ) u_sw_overflow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(sw_overflow),
      .o_pulse(o_sw_overflow)
  );

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  for (genvar client = 0; client < NUM_LOOKUPS; client++) begin : g_client_check
    a_request_stable :
    assert property (@(posedge i_clk) disable iff (in_reset)
      i_lookup_valid[client] && !o_lookup_ready[client] |=>
        i_lookup_valid[client] && $stable(
        i_lookup[client]
    ))
    else $error("fz_ts_store: lookup request of client %0d changed before it was taken", client);
  end

  a_depth_fits :
  assert property (@(posedge i_clk) disable iff (in_reset) TS_DEPTH < 2 ** TS_OCCUPANCY_W)
  else $error("fz_ts_store: depth of %0d does not fit the occupancy field", TS_DEPTH);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(o_lookup_ready))
  else $error("fz_ts_store: two lookups granted in one cycle");

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (in_reset) (o_lookup_ready & ~i_lookup_valid) == '0)
  else $error("fz_ts_store: lookup granted without a request");

  a_result_one_client :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(o_result_valid))
  else $error("fz_ts_store: result for two clients");

  a_compare_wait_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
    compare_valid_r && compare_wait ##1 compare_wait |=> !compare_wait)
  else $error("fz_ts_store: lookup held by inserts for three cycles");

  a_data_defined :
  assert property (@(posedge i_clk) disable iff (in_reset) data_valid_r && data_hit_r |-> !$isunknown(
      data_bank_rdata
  ))
  else $error("fz_ts_store: lookup read undefined data");
`endif

`ifndef SYNTHESIS
  // lossless notifications: a reference of each port's insert order per destination, from the write
  // of the entry to the take from the output queue, also proved at four entries
  logic [1:0] model_take;
  fz_port_t [1:0] model_take_port;
  index_t [1:0] model_take_index;
  logic [1:0][NUM_PORTS-1:0][INDEX_W:0] model_queued;
  logic [1:0][NUM_PORTS-1:0][INDEX_W+1:0] chain_queued;
  logic [1:0] model_balance;

  assign model_take = {
    o_note_p2p_valid && i_note_p2p_ready, o_note_xchg_valid && i_note_xchg_ready
  };
  assign model_take_port = {o_note_p2p.port, o_note_xchg.port};
  assign model_take_index = {
    index_t'(note_p2p_out[HELD_W-1:NOTE_W]), index_t'(note_xchg_out[HELD_W-1:NOTE_W])
  };

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_note_model
    logic [1:0] push;
    index_t push_index;
    logic [1:0] take;
    index_t model_index_r[2][TS_DEPTH];
    index_t [1:0] head_r;
    index_t [1:0] tail_r;
    logic [1:0][INDEX_W:0] count_r;
    logic [1:0][TS_DEPTH-1:0] member_r;
    logic [TS_DEPTH-1:0] released;

    assign push = {g_bank[port].u_bank.note_p2p_push, g_bank[port].u_bank.note_xchg_push};
    assign push_index = g_bank[port].u_bank.ins2_index;
    assign take[0] = model_take[0] && (model_take_port[0] == fz_port_t'(port));
    assign take[1] = model_take[1] && (model_take_port[1] == fz_port_t'(port));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r   <= '0;
        tail_r   <= '0;
        count_r  <= '0;
        member_r <= '0;
      end else begin
        for (int queue = 0; queue < 2; queue++) begin
          if (push[queue]) begin
            model_index_r[queue][tail_r[queue]] <= push_index;
            tail_r[queue] <= (int'(tail_r[queue]) == TS_DEPTH - 1) ? '0 : tail_r[queue] + 1'b1;
          end
          if (take[queue]) begin
            head_r[queue] <= (int'(head_r[queue]) == TS_DEPTH - 1) ? '0 : head_r[queue] + 1'b1;
          end
          count_r[queue] <= count_r[queue] + (INDEX_W + 1)'(push[queue]) - (INDEX_W + 1)'(take[queue]);
          member_r[queue] <= (member_r[queue] & ~(take[queue] ? TS_DEPTH'(1) << model_take_index[queue] : '0))
              | (push[queue] ? TS_DEPTH'(1) << push_index : '0);
        end
      end
    end

    always_comb begin
      released = '0;
      if (release_xchg[port]) released[release_xchg_index_r] = 1'b1;
      if (release_p2p[port]) released[release_p2p_index_r] = 1'b1;
    end

    assign model_queued[0][port] = count_r[0];
    assign model_queued[1][port] = count_r[1];
    assign chain_queued[0][port] = (INDEX_W + 2)'(g_bank[port].u_bank.xchg_order_count)
        + (INDEX_W + 2)'(g_bank[port].u_bank.xchg_out_count);
    assign chain_queued[1][port] = (INDEX_W + 2)'(g_bank[port].u_bank.p2p_order_count)
        + (INDEX_W + 2)'(g_bank[port].u_bank.p2p_out_count);

    a_note_order :
    assert property (@(posedge i_clk) disable iff (in_reset)
      (!take[0] || ((count_r[0] != '0) && (model_take_index[0] == model_index_r[0][head_r[0]])))
      && (!take[1] || ((count_r[1] != '0) && (model_take_index[1] == model_index_r[1][head_r[1]]))))
    else
      $error("fz_ts_store: notification of port %0d out of insert order, lost or repeated", port);

    a_note_place :
    assert property (@(posedge i_clk) disable iff (in_reset)
      ((member_r[0] & member_r[1]) == '0) && ((member_r[0] & released) == '0)
      && ((member_r[1] & released) == '0)
      && ((member_r[0] | member_r[1] | released) == g_bank[port].u_bank.pending_r)
      && ((push[0] || push[1]) ? ((member_r[0] | member_r[1]) & (TS_DEPTH'(1) << push_index)) == '0 : 1'b1))
    else $error("fz_ts_store: pending entry of port %0d without exactly one place", port);
  end

  // notifications of all ports in the order queues, port stages and output queue
  always_comb begin
    for (int queue = 0; queue < 2; queue++) begin
      int model_sum;
      int chain_sum;
      model_sum = 0;
      chain_sum = (queue == 0) ? int'(u_note_xchg.out_count) : int'(u_note_p2p.out_count);
      for (int port = 0; port < NUM_PORTS; port++) begin
        model_sum = model_sum + int'(model_queued[queue][port]);
        chain_sum = chain_sum + int'(chain_queued[queue][port]);
      end
      model_balance[queue] = model_sum == chain_sum;
    end
  end

  a_note_queued :
  assert property (@(posedge i_clk) disable iff (in_reset) model_balance == 2'b11)
  else $error("fz_ts_store: notifications queued differ from those pending and not taken");

  a_no_note_overflow :
  assert property (@(posedge i_clk) disable iff (in_reset) !o_note_overflow)
  else $error("fz_ts_store: notification lost");
`endif

endmodule
