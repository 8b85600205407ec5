module fz_ts_bank
  import fz_pkg::*;
#(
    parameter  int PORT     = 0,
    parameter  int TS_DEPTH = 64,
    localparam int INDEX_W  = (TS_DEPTH > 1) ? $clog2(TS_DEPTH) : 1
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_enable,
    input logic       i_tick,
    input logic [3:0] i_age_limit,

    // inserts from the shims
    input logic          i_rx_valid,
    input fz_ts_insert_t i_rx,
    input logic          i_tx_valid,
    input fz_ts_insert_t i_tx,

    // shared lookup pipeline
    output logic         o_compare_busy,
    input  logic         i_compare,
    input  fz_ts_key_t   i_compare_key,
    output logic         o_hit,
    input  logic         i_read,
    output fz_ts_entry_t o_rdata,

    // queues
    output logic        o_note_xchg_valid,
    input  logic        i_note_xchg_ready,
    output fz_ts_note_t o_note_xchg,
    output logic        o_note_p2p_valid,
    input  logic        i_note_p2p_ready,
    output fz_ts_note_t o_note_p2p,
    output logic        o_sw_valid,
    input  logic        i_sw_ready,
    output fz_ts_sw_t   o_sw,

    // entries whose notification its destination took
    input  logic               i_release_xchg,
    input  logic [INDEX_W-1:0] i_release_xchg_index,
    input  logic               i_release_p2p,
    input  logic [INDEX_W-1:0] i_release_p2p_index,
    output logic [INDEX_W-1:0] o_note_xchg_index,
    output logic [INDEX_W-1:0] o_note_p2p_index,

    // events
    output logic o_duplicate,
    output logic o_overflow,
    output logic o_aged,
    output logic o_note_overflow,
    output logic o_sw_overflow,

    // entries in use, two cycles behind the entry states
    output fz_ts_occupancy_t o_occupancy
);

  localparam int AGE_W = 4;
  localparam int NOTE_OUT_DEPTH = 2;
  localparam int SW_DEPTH = 2;
  localparam int NOTE_W = $bits(fz_ts_note_t);
  localparam int SW_W = $bits(fz_ts_sw_t);
  localparam int ENTRY_W = $bits(fz_ts_entry_t);

  typedef enum logic [1:0] {
    ENTRY_FREE    = 2'd0,
    ENTRY_VALID   = 2'd1,
    ENTRY_READING = 2'd2
  } entry_state_e;

  // prefix or in log depth, so the lowest set bit is found in a few gate levels
  function automatic logic [TS_DEPTH-1:0] lowest_one(input logic [TS_DEPTH-1:0] bits);
    logic [TS_DEPTH-1:0] prefix;
    prefix = bits;
    for (int span = 1; span < TS_DEPTH; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
    return bits & ~(prefix << 1);
  endfunction

  // population count as a balanced tree of adders
  function automatic fz_ts_occupancy_t count_ones(input logic [TS_DEPTH-1:0] bits);
    fz_ts_occupancy_t [TS_DEPTH-1:0] sum;
    for (int i = 0; i < TS_DEPTH; i++) begin
      sum[i] = fz_ts_occupancy_t'(bits[i]);
    end
    for (int span = 1; span < TS_DEPTH; span = span * 2) begin
      for (int i = 0; i + span < TS_DEPTH; i = i + 2 * span) begin
        sum[i] = sum[i] + sum[i+span];
      end
    end
    return sum[0];
  endfunction

  function automatic logic [INDEX_W-1:0] index_of(input logic [TS_DEPTH-1:0] onehot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < TS_DEPTH; i++) begin
      if (onehot[i]) begin
        index = index | INDEX_W'(i);
      end
    end
    return index;
  endfunction

  // entry table
  entry_state_e  [                TS_DEPTH-1:0]            state_r;
  fz_ts_key_t    [                TS_DEPTH-1:0]            key_r;
  logic          [                TS_DEPTH-1:0][AGE_W-1:0] age_r;
  logic          [                TS_DEPTH-1:0]            valid_vec;
  logic          [                TS_DEPTH-1:0]            free_vec;
  logic          [                TS_DEPTH-1:0]            expired;
  logic          [                TS_DEPTH-1:0]            pending_r;
  logic          [                TS_DEPTH-1:0]            release_vec;

  // key compare
  fz_ts_key_t                                              compare_key;
  logic          [                TS_DEPTH-1:0]            key_equal;

  // insert pipeline
  logic                                                    skid_valid_r;
  fz_ts_insert_t                                           skid_r;
  logic                                                    select_valid;
  fz_ts_insert_t                                           select_ins;
  logic                                                    ins1_valid_r;
  fz_ts_insert_t                                           ins1_r;
  logic          [                TS_DEPTH-1:0]            ins1_dup;
  logic          [                TS_DEPTH-1:0]            ins1_alloc;
  logic          [                TS_DEPTH-1:0]            free_first;
  logic          [                TS_DEPTH-1:0]            free_second;
  logic                                                    ins2_valid_r;
  fz_ts_insert_t                                           ins2_r;
  logic          [                TS_DEPTH-1:0]            ins2_dup_r;
  logic          [                TS_DEPTH-1:0]            ins2_alloc_r;
  logic                                                    ins2_accept;
  logic                                                    ins2_sw;
  logic                                                    ins2_dup;
  logic                                                    ins2_full;
  logic                                                    ins2_store;
  logic          [                 INDEX_W-1:0]            ins2_index;

  // lookup
  logic          [                TS_DEPTH-1:0]            match_vec;
  logic          [                TS_DEPTH-1:0]            match_r;
  logic          [                 INDEX_W-1:0]            match_index;
  logic                                                    read_r;
  logic          [                 INDEX_W-1:0]            read_index_r;

  // ram
  logic                                                    ram_en;
  logic          [                 INDEX_W-1:0]            ram_addr;
  logic          [                 ENTRY_W-1:0]            ram_rdata;

  // notification order and output stages
  logic                                                    note_xchg_push;
  logic                                                    note_xchg_room;
  logic                                                    note_p2p_push;
  logic                                                    note_p2p_room;
  logic                                                    xchg_order_valid;
  logic                                                    xchg_order_pop;
  logic          [                 INDEX_W-1:0]            xchg_order_index;
  logic                                                    p2p_order_valid;
  logic                                                    p2p_order_pop;
  logic          [                 INDEX_W-1:0]            p2p_order_index;
  logic                                                    xchg_out_room;
  logic                                                    p2p_out_room;
  logic                                                    p2p_turn_r;
  logic          [                 INDEX_W-1:0]            note_read_index;
  logic          [          INDEX_W+NOTE_W-1:0]            note_read;
  logic          [          INDEX_W+NOTE_W-1:0]            xchg_out_data;
  logic          [          INDEX_W+NOTE_W-1:0]            p2p_out_data;

  // software queue
  logic                                                    sw_push;
  logic                                                    sw_room;
  fz_ts_sw_t                                               sw_data;
  logic          [                    SW_W-1:0]            sw_out_data;

  /* verilator lint_off UNUSEDSIGNAL */
  logic          [      $clog2(TS_DEPTH+1)-1:0]            xchg_order_count;
  logic          [      $clog2(TS_DEPTH+1)-1:0]            p2p_order_count;
  logic          [$clog2(NOTE_OUT_DEPTH+1)-1:0]            xchg_out_count;
  logic          [$clog2(NOTE_OUT_DEPTH+1)-1:0]            p2p_out_count;
  logic          [      $clog2(SW_DEPTH+1)-1:0]            sw_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < TS_DEPTH; i++) begin
      valid_vec[i] = state_r[i] == ENTRY_VALID;
      free_vec[i]  = (state_r[i] == ENTRY_FREE) && !pending_r[i];
    end
  end

  // occupancy from the entry states, since one tick can free every entry in a cycle
  fz_ts_occupancy_t occupancy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
    end else begin
      occupancy_r <= count_ones(~free_vec);
    end
  end

  assign o_occupancy = occupancy_r;

  // insert select, rx first and tx one cycle later
  always_comb begin
    select_valid = skid_valid_r || i_rx_valid || i_tx_valid;
    if (skid_valid_r) begin
      select_ins = skid_r;
    end else if (i_rx_valid) begin
      select_ins = i_rx;
    end else begin
      select_ins = i_tx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
      ins1_valid_r <= 1'b0;
    end else begin
      skid_valid_r <= !skid_valid_r && i_rx_valid && i_tx_valid;
      ins1_valid_r <= select_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!skid_valid_r && i_rx_valid && i_tx_valid) begin
      skid_r <= i_tx;
    end
    if (select_valid) begin
      ins1_r <= select_ins;
    end
  end

  // one full-key compare per cycle, for insert stage 1 or else for the lookup
  assign compare_key = ins1_valid_r ? ins1_r.key : i_compare_key;
  assign o_compare_busy = ins1_valid_r;

  always_comb begin
    for (int i = 0; i < TS_DEPTH; i++) begin
      key_equal[i] = valid_vec[i] && (key_r[i] == compare_key);
    end
  end

  // insert stage 1: duplicate and first free entry
  assign ins1_dup = key_equal;

  // the entry that stage 2 writes in this cycle is not free for stage 1. Both the lowest and the
  // second-lowest free entry are found first, so the stage 2 decision only drives the final select.
  assign free_first = lowest_one(free_vec);
  assign free_second = lowest_one(free_vec & ~free_first);
  assign ins1_alloc = (ins2_store && ((free_first & ins2_alloc_r) != '0)) ? free_second : free_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins2_valid_r <= 1'b0;
    end else begin
      ins2_valid_r <= ins1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ins1_valid_r) begin
      ins2_r       <= ins1_r;
      ins2_dup_r   <= ins1_dup;
      ins2_alloc_r <= ins1_alloc;
    end
  end

  // insert stage 2: refuse or write
  assign ins2_accept = ins2_valid_r && i_enable;
  assign ins2_sw = ins2_r.consumer == CONS_SW;
  assign ins2_dup = |ins2_dup_r;
  assign ins2_full = ins2_alloc_r == '0;
  assign ins2_store = ins2_accept && !ins2_sw && !ins2_dup && !ins2_full;
  assign ins2_index = index_of(ins2_alloc_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_duplicate <= 1'b0;
      o_overflow  <= 1'b0;
    end else begin
      o_duplicate <= ins2_accept && !ins2_sw && ins2_dup;
      o_overflow  <= ins2_accept && !ins2_sw && !ins2_dup && ins2_full;
    end
  end

  // lookup match, a disabled port matches nothing
  assign match_vec = i_enable ? key_equal : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else if (i_compare) begin
      match_r <= match_vec;
    end
  end

  assign o_hit = |match_r;
  assign match_index = index_of(match_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r       <= 1'b0;
      read_index_r <= '0;
    end else begin
      read_r <= i_read;
      if (i_read) begin
        read_index_r <= match_index;
      end
    end
  end

  // entry state; a taken entry stays reserved until its row has been read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < TS_DEPTH; i++) begin
        state_r[i] <= ENTRY_FREE;
        age_r[i]   <= '0;
      end
    end else begin
      for (int i = 0; i < TS_DEPTH; i++) begin
        case (state_r[i])
          ENTRY_VALID: begin
            if (i_compare && match_vec[i]) begin
              state_r[i] <= ENTRY_READING;
            end else if (!i_enable || expired[i]) begin
              state_r[i] <= ENTRY_FREE;
            end else if (i_tick && (i_age_limit != '0) && !pending_r[i]) begin
              age_r[i] <= age_r[i] + 1'b1;
            end
          end
          ENTRY_READING: begin
            if (read_r && (read_index_r == INDEX_W'(i))) begin
              state_r[i] <= ENTRY_FREE;
            end
          end
          default: begin
            if (ins2_store && ins2_alloc_r[i]) begin
              state_r[i] <= ENTRY_VALID;
              age_r[i]   <= '0;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < TS_DEPTH; i++) begin
      if (ins2_store && ins2_alloc_r[i]) begin
        key_r[i] <= ins2_r.key;
      end
    end
  end

  // aging, a lookup in the same cycle takes precedence
  always_comb begin
    for (int i = 0; i < TS_DEPTH; i++) begin
      expired[i] = i_enable && i_tick && (i_age_limit != '0) && valid_vec[i] && !pending_r[i]
          && !(i_compare && match_vec[i]) && (age_r[i] == i_age_limit - 1'b1);
    end
  end

  fz_ts_pulse #(
      .NUM_IN (TS_DEPTH),
      .COUNT_W(INDEX_W + 2)
  ) u_aged (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(expired),
      .o_pulse(o_aged)
  );

  // data ram. A lookup compares only while insert stage 1 is empty, so its read never meets an
  // insert write. The enable is held low in reset because the pipeline registers are unknown
  // before the first reset edge.
  assign ram_en   = i_rst_n && (ins2_store || i_read);
  assign ram_addr = ins2_store ? ins2_index : match_index;

  fz_ram_1p #(
      .WIDTH(ENTRY_W),
      .DEPTH(TS_DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ins2_store),
      .i_addr (ram_addr),
      .i_wdata(ins2_r.entry),
      .o_rdata(ram_rdata)
  );

  assign o_rdata = ram_rdata;

  // notification and software queues
  assign sw_data = '{port: fz_port_t'(PORT), key: ins2_r.key, entry: ins2_r.entry};
  assign note_xchg_push = ins2_store && (ins2_r.consumer == CONS_XCHG);
  assign note_p2p_push = ins2_store && (ins2_r.consumer == CONS_P2P);
  assign sw_push = ins2_accept && ins2_sw;

  // An entry with a notification not yet taken by its destination stays pending. It does not age
  // and is not reused, even when a lookup or a port disable frees it, so the order queues, which
  // hold only pending entries, cannot fill.
  always_comb begin
    for (int i = 0; i < TS_DEPTH; i++) begin
      release_vec[i] = (i_release_xchg && (i_release_xchg_index == INDEX_W'(i)))
          || (i_release_p2p && (i_release_p2p_index == INDEX_W'(i)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      for (int i = 0; i < TS_DEPTH; i++) begin
        if ((note_xchg_push || note_p2p_push) && ins2_alloc_r[i]) begin
          pending_r[i] <= 1'b1;
        end else if (release_vec[i]) begin
          pending_r[i] <= 1'b0;
        end
      end
    end
  end

  // insert order of pending entries, one queue per destination
  fz_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(TS_DEPTH)
  ) u_xchg_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(note_xchg_push),
      .o_ready(note_xchg_room),
      .i_data (ins2_index),
      .o_valid(xchg_order_valid),
      .i_ready(xchg_order_pop),
      .o_data (xchg_order_index),
      .o_count(xchg_order_count)
  );

  fz_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(TS_DEPTH)
  ) u_p2p_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(note_p2p_push),
      .o_ready(note_p2p_room),
      .i_data (ins2_index),
      .o_valid(p2p_order_valid),
      .i_ready(p2p_order_pop),
      .o_data (p2p_order_index),
      .o_count(p2p_order_count)
  );

  // The key of a pending entry stays in place, so it is read when the entry leaves its queue. The
  // two queues share one key read and take turns, since a bank stores at most one entry a cycle.
  assign xchg_order_pop = xchg_order_valid && xchg_out_room
      && !(p2p_turn_r && p2p_order_valid && p2p_out_room);
  assign p2p_order_pop = p2p_order_valid && p2p_out_room && !xchg_order_pop;
  assign note_read_index = xchg_order_pop ? xchg_order_index : p2p_order_index;
  assign note_read = {note_read_index, fz_port_t'(PORT), key_r[note_read_index]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2p_turn_r <= 1'b0;
    end else if (xchg_order_pop || p2p_order_pop) begin
      p2p_turn_r <= xchg_order_pop;
    end
  end

  fz_fifo #(
      .WIDTH(INDEX_W + NOTE_W),
      .DEPTH(NOTE_OUT_DEPTH)
  ) u_note_xchg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(xchg_order_pop),
      .o_ready(xchg_out_room),
      .i_data (note_read),
      .o_valid(o_note_xchg_valid),
      .i_ready(i_note_xchg_ready),
      .o_data (xchg_out_data),
      .o_count(xchg_out_count)
  );

  fz_fifo #(
      .WIDTH(INDEX_W + NOTE_W),
      .DEPTH(NOTE_OUT_DEPTH)
  ) u_note_p2p (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p2p_order_pop),
      .o_ready(p2p_out_room),
      .i_data (note_read),
      .o_valid(o_note_p2p_valid),
      .i_ready(i_note_p2p_ready),
      .o_data (p2p_out_data),
      .o_count(p2p_out_count)
  );

  fz_fifo #(
      .WIDTH(SW_W),
      .DEPTH(SW_DEPTH)
  ) u_sw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sw_push),
      .o_ready(sw_room),
      .i_data (sw_data),
      .o_valid(o_sw_valid),
      .i_ready(i_sw_ready),
      .o_data (sw_out_data),
      .o_count(sw_count)
  );

  assign {o_note_xchg_index, o_note_xchg} = xchg_out_data;
  assign {o_note_p2p_index, o_note_p2p} = p2p_out_data;
  assign o_sw = fz_ts_sw_t'(sw_out_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_note_overflow <= 1'b0;
      o_sw_overflow   <= 1'b0;
    end else begin
      o_note_overflow <= (note_xchg_push && !note_xchg_room) || (note_p2p_push && !note_p2p_room);
      o_sw_overflow   <= sw_push && !sw_room;
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  logic [TS_DEPTH-1:0] valid_match_any;

  always_comb begin
    for (int i = 0; i < TS_DEPTH; i++) begin
      valid_match_any[i] = valid_vec[i] && (key_r[i] == i_compare_key);
    end
  end

  a_rx_spacing :
  assert property (@(posedge i_clk) disable iff (in_reset) i_rx_valid |=> !i_rx_valid ##1 !i_rx_valid)
  else $error("fz_ts_bank: rx inserts closer than three cycles");

  a_tx_spacing :
  assert property (@(posedge i_clk) disable iff (in_reset) i_tx_valid |=> !i_tx_valid ##1 !i_tx_valid)
  else $error("fz_ts_bank: tx inserts closer than three cycles");

  a_rx_direction :
  assert property (@(posedge i_clk) disable iff (in_reset) i_rx_valid |-> !i_rx.key.tx)
  else $error("fz_ts_bank: rx insert with the tx bit set");

  a_tx_direction :
  assert property (@(posedge i_clk) disable iff (in_reset) i_tx_valid |-> i_tx.key.tx)
  else $error("fz_ts_bank: tx insert with the tx bit clear");

  a_skid_free :
  assert property (@(posedge i_clk) disable iff (in_reset) skid_valid_r |-> !i_rx_valid && !i_tx_valid)
  else $error("fz_ts_bank: insert while the second insert waits");

  a_one_key :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(valid_match_any))
  else $error("fz_ts_bank: key stored twice");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (in_reset) ins2_store |-> $onehot(
      ins2_alloc_r
  ) && ((ins2_alloc_r & ~free_vec) == '0))
  else $error("fz_ts_bank: insert into a live entry");

  a_compare_free :
  assert property (@(posedge i_clk) disable iff (in_reset) i_compare |-> !ins1_valid_r)
  else $error("fz_ts_bank: lookup compared while an insert held the compare");

  a_one_match :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(match_r))
  else $error("fz_ts_bank: lookup matched two entries");

  a_read_taken :
  assert property (@(posedge i_clk) disable iff (in_reset)
    i_read |-> o_hit && !ins2_store && (state_r[match_index] == ENTRY_READING))
  else $error("fz_ts_bank: read of an entry not taken by the lookup");

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (in_reset)
    1'b1 |=> occupancy_r == TS_OCCUPANCY_W'($past(
      $countones(~free_vec)
  )))
  else $error("fz_ts_bank: occupancy differs from the entries in use");

  a_occupancy_range :
  assert property (@(posedge i_clk) disable iff (in_reset) int'(occupancy_r) <= TS_DEPTH)
  else $error("fz_ts_bank: occupancy above the depth");

  a_consume_once :
  assert property (@(posedge i_clk) disable iff (in_reset)
    read_r |-> state_r[read_index_r] == ENTRY_READING)
  else $error("fz_ts_bank: entry consumed twice");

  // properties also proved at four entries, with their own reference state here. Keys are compared
  // only in the cycles that need them, because a full table compare every cycle in every bank slows
  // the top-level tests several times.
  logic [TS_DEPTH-1:0] store_key_equal;

  always_comb begin
    store_key_equal = '0;
    if (ins2_store) begin
      for (int i = 0; i < TS_DEPTH; i++) begin
        store_key_equal[i] = valid_vec[i] && (key_r[i] == ins2_r.key);
      end
    end
  end

  // a key enters the table only where no valid entry holds it, and a_owner keeps the keys of valid
  // entries, so no two valid entries hold one key
  a_key_unique :
  assert property (@(posedge i_clk) disable iff (in_reset) store_key_equal == '0)
  else $error("fz_ts_bank: two valid entries hold one key");

  // lookup data against a copy of every stored entry
  fz_ts_entry_t model_entry[TS_DEPTH];
  fz_ts_key_t model_compare_key_r;
  logic model_read_r;
  fz_ts_entry_t model_read_entry_r;

  always_ff @(posedge i_clk) begin
    if (ins2_store) begin
      model_entry[ins2_index] <= ins2_r.entry;
    end
    if (i_compare) begin
      model_compare_key_r <= i_compare_key;
    end
    if (i_read) begin
      model_read_entry_r <= model_entry[match_index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_read_r <= 1'b0;
    end else begin
      model_read_r <= i_read;
    end
  end

  a_hit_key :
  assert property (@(posedge i_clk) disable iff (in_reset) !i_read || (key_r[match_index] == model_compare_key_r))
  else $error("fz_ts_bank: lookup took an entry of another key");

  a_hit_data :
  assert property (@(posedge i_clk) disable iff (in_reset) !model_read_r || (o_rdata === model_read_entry_r))
  else $error("fz_ts_bank: lookup returned other data than was stored");

  // every valid entry stays with its key until exactly one of a hit, aging or a flush. An entry
  // with a notification does not age, and once freed it stays held until its release.
  logic [TS_DEPTH-1:0] model_pending_r;
  logic [TS_DEPTH-1:0] model_release;

  always_comb begin
    for (int i = 0; i < TS_DEPTH; i++) begin
      model_release[i] = (i_release_xchg && (i_release_xchg_index == INDEX_W'(i)))
          || (i_release_p2p && (i_release_p2p_index == INDEX_W'(i)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_pending_r <= '0;
    end else begin
      model_pending_r <= (model_pending_r & ~model_release)
          | ((note_xchg_push || note_p2p_push) ? ins2_alloc_r : '0);
    end
  end

  a_held :
  assert property (@(posedge i_clk) disable iff (in_reset) pending_r == model_pending_r)
  else $error("fz_ts_bank: entry with a notification released early or reused");

  logic [TS_DEPTH-1:0][AGE_W-1:0] model_age_r;
  logic [TS_DEPTH-1:0] model_valid_r;
  logic [TS_DEPTH-1:0] model_hit;
  logic [TS_DEPTH-1:0] model_hit_r;
  logic [TS_DEPTH-1:0] model_gone_r;
  logic [TS_DEPTH-1:0] model_written_r;
  logic [TS_DEPTH-1:0] owner_error;

  always_comb begin
    model_hit = '0;
    if (i_compare && i_enable) begin
      for (int i = 0; i < TS_DEPTH; i++) begin
        model_hit[i] = key_r[i] == i_compare_key;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_valid_r   <= '0;
      model_age_r     <= '0;
      model_written_r <= '0;
    end else begin
      model_valid_r   <= valid_vec;
      model_hit_r     <= model_hit;
      model_written_r <= ins2_store ? ins2_alloc_r : '0;
      for (int i = 0; i < TS_DEPTH; i++) begin
        model_gone_r[i] <= !i_enable || (i_tick && (i_age_limit != '0) && !model_hit[i]
            && !model_pending_r[i] && (model_age_r[i] == i_age_limit - 1'b1));
        if (!valid_vec[i]) begin
          model_age_r[i] <= '0;
        end else if (i_tick && (i_age_limit != '0) && !model_pending_r[i]) begin
          model_age_r[i] <= model_age_r[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TS_DEPTH; i++) begin
      if (!model_valid_r[i]) begin
        owner_error[i] = 1'b0;
      end else if (model_hit_r[i]) begin
        owner_error[i] = state_r[i] != ENTRY_READING;
      end else if (model_gone_r[i]) begin
        owner_error[i] = state_r[i] != ENTRY_FREE;
      end else begin
        owner_error[i] = (state_r[i] != ENTRY_VALID) || model_written_r[i];
      end
    end
  end

  a_owner :
  assert property (@(posedge i_clk) disable iff (in_reset) owner_error == '0)
  else $error("fz_ts_bank: entry lost, duplicated or left by a wrong cause");

  // a notification leaves the port stage only with the key of an entry that has been valid since
  // its write
  logic [TS_DEPTH-1:0] model_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_seen_r <= '0;
    end else begin
      model_seen_r <= (model_seen_r | valid_vec) & ~(ins2_store ? ins2_alloc_r : '0);
    end
  end

  a_note_after_entry :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (!o_note_xchg_valid || (model_seen_r[o_note_xchg_index]
      && (o_note_xchg == fz_ts_note_t
'{port: fz_port_t'(PORT), key: key_r[o_note_xchg_index]}
  ))) && (!o_note_p2p_valid || (model_seen_r[o_note_p2p_index] && (o_note_p2p == fz_ts_note_t
'{port: fz_port_t'(PORT), key: key_r[o_note_p2p_index]}
  ))))
  else $error("fz_ts_bank: notification ahead of its entry");
`endif

`ifndef SYNTHESIS
  // notifications held in the bank
  a_order_room :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (!note_xchg_push || note_xchg_room) && (!note_p2p_push || note_p2p_room))
  else $error("fz_ts_bank: notification order queue full");

  a_order_pending :
  assert property (@(posedge i_clk) disable iff (in_reset)
    int'(xchg_order_count) + int'(p2p_order_count) + int'(xchg_out_count) + int'(p2p_out_count)
      <= $countones(
      pending_r
  ))
  else $error("fz_ts_bank: more notifications queued than entries pending");

  a_release_pending :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (!i_release_xchg || pending_r[i_release_xchg_index])
      && (!i_release_p2p || pending_r[i_release_p2p_index]))
  else $error("fz_ts_bank: release of an entry without a notification");

  a_pending_not_written :
  assert property (@(posedge i_clk) disable iff (in_reset)
    ins2_store |-> (ins2_alloc_r & pending_r) == '0)
  else $error("fz_ts_bank: insert into an entry whose notification is pending");
`endif

endmodule
