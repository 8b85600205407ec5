// one bank with its environment as the store drives it: inserts a direction at least three cycles
// apart, a lookup compare only while insert stage 1 is empty, and the read in the next cycle on a hit
module fz_ts_bank_formal
  import fz_pkg::*;
#(
    parameter int TS_DEPTH = 4
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_enable,
    input logic          i_tick,
    input logic    [3:0] i_age_limit,
    input logic          i_rx_valid,
    input fz_ts_insert_t i_rx,
    input logic          i_tx_valid,
    input fz_ts_insert_t i_tx,
    input logic          i_compare,
    input fz_ts_key_t    i_compare_key,
    input logic          i_note_xchg_ready,
    input logic          i_note_p2p_ready,
    input logic          i_sw_ready,
    input logic          i_track,
    // releases as the store drives them, used unless the output queues are modelled
    input logic          i_release_xchg,
    input logic    [$clog2(TS_DEPTH)-1:0] i_release_xchg_index,
    input logic          i_release_p2p,
    input logic    [$clog2(TS_DEPTH)-1:0] i_release_p2p_index,
    // symbolic key and the entry that every insert under it carries
    input fz_ts_key_t    i_key,
    input fz_ts_entry_t  i_entry,
    // symbolic entry index of the notification proofs
    input logic    [$clog2(TS_DEPTH)-1:0] i_watch
);

  localparam int INDEX_W = $clog2(TS_DEPTH);
  localparam int NOTE_W = $bits(fz_ts_note_t);
  localparam int HELD_W = INDEX_W + NOTE_W;

  logic             compare_busy;
  logic             hit;
  logic             read;
  fz_ts_entry_t     rdata;
  logic             note_xchg_valid;
  fz_ts_note_t      note_xchg;
  logic             note_p2p_valid;
  fz_ts_note_t      note_p2p;
  logic             sw_valid;
  fz_ts_sw_t        sw;
  logic             duplicate;
  logic             overflow;
  logic             aged;
  logic             note_overflow;
  logic             sw_overflow;
  fz_ts_occupancy_t occupancy;
  logic             release_xchg;
  logic [INDEX_W-1:0] release_xchg_index;
  logic             release_p2p;
  logic [INDEX_W-1:0] release_p2p_index;
  logic [INDEX_W-1:0] note_xchg_index;
  logic [INDEX_W-1:0] note_p2p_index;
  logic             stage_xchg_ready;
  logic             stage_p2p_ready;

  fz_ts_bank #(
      .PORT    (0),
      .TS_DEPTH(TS_DEPTH)
  ) dut (
      .i_clk,
      .i_rst_n,
      .i_enable,
      .i_tick,
      .i_age_limit,
      .i_rx_valid,
      .i_rx,
      .i_tx_valid,
      .i_tx,
      .o_compare_busy   (compare_busy),
      .i_compare,
      .i_compare_key,
      .o_hit            (hit),
      .i_read           (read),
      .o_rdata          (rdata),
      .o_note_xchg_valid(note_xchg_valid),
      .i_note_xchg_ready(stage_xchg_ready),
      .o_note_xchg      (note_xchg),
      .o_note_p2p_valid (note_p2p_valid),
      .i_note_p2p_ready (stage_p2p_ready),
      .o_note_p2p       (note_p2p),
      .o_sw_valid       (sw_valid),
      .i_sw_ready,
      .o_sw             (sw),
      .i_release_xchg      (release_xchg),
      .i_release_xchg_index(release_xchg_index),
      .i_release_p2p       (release_p2p),
      .i_release_p2p_index (release_p2p_index),
      .o_note_xchg_index   (note_xchg_index),
      .o_note_p2p_index    (note_p2p_index),
      .o_duplicate      (duplicate),
      .o_overflow       (overflow),
      .o_aged           (aged),
      .o_note_overflow  (note_overflow),
      .o_sw_overflow    (sw_overflow),
      .o_occupancy      (occupancy)
  );

  // reset first, symbolic values held
  logic start_r = 1'b1;
  fz_ts_key_t key_r;
  fz_ts_entry_t entry_r;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
    key_r   <= i_key;
    entry_r <= i_entry;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
    if (!start_r) assume (i_key == key_r && i_entry == entry_r);
  end

  // environment
  logic [1:0] rx_gap_r;
  logic [1:0] tx_gap_r;
  logic compare_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_gap_r  <= '0;
      tx_gap_r  <= '0;
      compare_r <= 1'b0;
    end else begin
      rx_gap_r  <= i_rx_valid ? 2'd2 : (rx_gap_r != '0 ? rx_gap_r - 1'b1 : '0);
      tx_gap_r  <= i_tx_valid ? 2'd2 : (tx_gap_r != '0 ? tx_gap_r - 1'b1 : '0);
      compare_r <= i_compare;
    end
  end

  assign read = compare_r && hit;

  always_comb begin
    if (i_rx_valid) assume (rx_gap_r == '0 && !i_rx.key.tx);
    if (i_tx_valid) assume (tx_gap_r == '0 && i_tx.key.tx);
    if (i_compare) assume (!compare_busy);
    if (i_rx_valid && i_rx.key == i_key) assume (i_rx.entry == i_entry);
    if (i_tx_valid && i_tx.key == i_key) assume (i_tx.entry == i_entry);
  end

`ifdef KEY_LEMMAS
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      for (int i = 0; i < TS_DEPTH; i++) begin
        for (int j = i + 1; j < TS_DEPTH; j++) begin
          assert (!(dut.valid_vec[i] && dut.valid_vec[j] && dut.key_r[i] == dut.key_r[j]));
        end
      end
      // lemmas for the induction: inserts next to each other in the pipeline differ in direction,
      // and an insert that found no duplicate still has none when it is written
      if (dut.ins1_valid_r && dut.ins2_valid_r) assert (dut.ins1_r.key.tx != dut.ins2_r.key.tx);
      if (dut.skid_valid_r) assert (dut.ins1_valid_r && !dut.ins1_r.key.tx && dut.skid_r.key.tx);
      if (dut.skid_valid_r) assert (tx_gap_r == 2'd2);
      if (dut.ins1_valid_r && !dut.ins1_r.key.tx) assert (rx_gap_r == 2'd2);
      if (dut.ins1_valid_r && dut.ins1_r.key.tx) assert (tx_gap_r != 2'd0);
      if (dut.ins1_valid_r && dut.ins1_r.key.tx && !dut.skid_valid_r) assert (tx_gap_r != 2'd0);
      if (dut.ins2_valid_r && dut.ins2_dup_r == '0) begin
        for (int i = 0; i < TS_DEPTH; i++) begin
          assert (!(dut.valid_vec[i] && dut.key_r[i] == dut.ins2_r.key));
        end
      end
    end
  end
`endif

`ifdef OUT_QUEUES
  // the store at one port: an output queue of four per destination after the port stage, and the
  // release of an entry in the cycle after its notification is taken
  logic [1:0] stage_valid;
  logic [1:0] stage_ready;
  logic [1:0][HELD_W-1:0] stage_data;
  logic [1:0] out_valid;
  logic [1:0] out_ready;
  logic [1:0][HELD_W-1:0] out_data;
  logic [1:0] take;
  logic [1:0] release_r;
  logic [1:0][INDEX_W-1:0] release_index_r;

  assign stage_valid = {note_p2p_valid, note_xchg_valid};
  assign stage_data = {{note_p2p_index, note_p2p}, {note_xchg_index, note_xchg}};
  assign stage_xchg_ready = stage_ready[0];
  assign stage_p2p_ready = stage_ready[1];
  assign out_ready = {i_note_p2p_ready, i_note_xchg_ready};
  assign take = out_valid & out_ready;

  for (genvar queue = 0; queue < 2; queue++) begin : g_out
    fz_ts_merge #(
        .NUM_PORTS(1),
        .WIDTH    (HELD_W),
        .DEPTH    (4)
    ) u_merge (
        .i_clk,
        .i_rst_n,
        .i_valid(stage_valid[queue]),
        .o_ready(stage_ready[queue]),
        .i_data (stage_data[queue]),
        .o_valid(out_valid[queue]),
        .i_ready(out_ready[queue]),
        .o_data (out_data[queue])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= '0;
    end else begin
      release_r <= take;
    end
    release_index_r <= {out_data[1][HELD_W-1:NOTE_W], out_data[0][HELD_W-1:NOTE_W]};
  end

  assign release_xchg = release_r[0];
  assign release_xchg_index = release_index_r[0];
  assign release_p2p = release_r[1];
  assign release_p2p_index = release_index_r[1];
`else
  assign stage_xchg_ready = i_note_xchg_ready;
  assign stage_p2p_ready = i_note_p2p_ready;
  assign release_xchg = i_release_xchg;
  assign release_xchg_index = i_release_xchg_index;
  assign release_p2p = i_release_p2p;
  assign release_p2p_index = i_release_p2p_index;
`endif

  // lemmas shared by the checks: the entry written is free, and a lookup's read never meets a write
  logic [TS_DEPTH-1:0] free_now;
  assign free_now = dut.free_vec;

`ifdef CHECK_DATA
  // a lookup of the symbolic key that hits reads back the symbolic entry two cycles later
  logic probe1_r;
  logic probe2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe1_r <= 1'b0;
      probe2_r <= 1'b0;
    end else begin
      probe1_r <= i_compare && i_compare_key == i_key;
      probe2_r <= probe1_r && hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      if (probe2_r) assert (rdata == entry_r);
      for (int i = 0; i < TS_DEPTH; i++) begin
        if (!free_now[i] && dut.key_r[i] == i_key) assert (dut.u_data.g_flops.mem[i] == i_entry);
        if (probe1_r && dut.match_r[i]) assert (dut.key_r[i] == i_key && dut.state_r[i] == 2'd2);
      end
      if (compare_r) assert (!dut.ins2_valid_r);
      if (dut.ins2_valid_r) assert ((dut.ins2_alloc_r & (dut.ins2_alloc_r - 1'b1)) == '0 && (dut.ins2_alloc_r & ~free_now) == '0);
      if (dut.ins2_valid_r && dut.ins2_r.key == i_key) assert (dut.ins2_r.entry == i_entry);
      if (dut.ins1_valid_r && dut.ins1_r.key == i_key) assert (dut.ins1_r.entry == i_entry);
      if (dut.skid_valid_r && dut.skid_r.key == i_key) assert (dut.skid_r.entry == i_entry);
      assert ((dut.match_r & (dut.match_r - 1'b1)) == '0);
    end
  end
`endif

`ifdef CHECK_OWNER
  // one tracked entry from its store until it leaves by a hit, by aging or by a flush, and when its
  // notification is pending, held after that until the release of its index
  typedef enum logic [2:0] {
    OWN_NONE,
    OWN_LIVE,
    OWN_TAKEN,
    OWN_READ,
    OWN_HELD
  } own_e;

  own_e own_r;
  logic tracked_r;
  logic [INDEX_W-1:0] own_index_r;
  fz_ts_key_t own_key_r;
  fz_ts_entry_t own_entry_r;
  logic [3:0] own_age_r;
  logic own_pending_r;
  logic own_release;
  logic own_pending;
  logic leave_hit;
  logic leave_age;
  logic leave_flush;

  assign own_release = (release_xchg && release_xchg_index == own_index_r)
      || (release_p2p && release_p2p_index == own_index_r);
  assign own_pending = own_pending_r && !own_release;
  assign leave_hit = i_compare && i_enable && i_compare_key == own_key_r;
  assign leave_age = i_enable && i_tick && i_age_limit != '0 && !leave_hit && !own_pending_r
      && own_age_r == i_age_limit - 1'b1;
  assign leave_flush = !i_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r     <= OWN_NONE;
      tracked_r <= 1'b0;
    end else begin
      own_pending_r <= own_pending;
      unique case (own_r)
        OWN_NONE: begin
          if (i_track && !tracked_r && dut.ins2_store) begin
            own_r         <= OWN_LIVE;
            tracked_r     <= 1'b1;
            own_index_r   <= dut.ins2_index;
            own_key_r     <= dut.ins2_r.key;
            own_entry_r   <= dut.ins2_r.entry;
            own_age_r     <= '0;
            own_pending_r <= dut.ins2_r.consumer == CONS_XCHG || dut.ins2_r.consumer == CONS_P2P;
          end
        end
        OWN_LIVE: begin
          if (leave_hit) begin
            own_r <= OWN_TAKEN;
          end else if (leave_age || leave_flush) begin
            own_r <= own_pending ? OWN_HELD : OWN_NONE;
          end else if (i_tick && i_age_limit != '0 && !own_pending_r) begin
            own_age_r <= own_age_r + 1'b1;
          end
        end
        OWN_TAKEN: own_r <= OWN_READ;
        OWN_READ:  own_r <= own_pending ? OWN_HELD : OWN_NONE;
        default:   if (!own_pending) own_r <= OWN_NONE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      // held with its key and data until one leave event, which takes it once
      if (own_r == OWN_LIVE) begin
        assert (dut.state_r[own_index_r] == 2'd1 && dut.key_r[own_index_r] == own_key_r);
        assert (dut.u_data.g_flops.mem[own_index_r] == own_entry_r);
        assert (dut.age_r[own_index_r] == own_age_r);
      end
      if (own_r == OWN_TAKEN) begin
        assert (dut.state_r[own_index_r] == 2'd2 && read && dut.match_index == own_index_r);
        assert (dut.u_data.g_flops.mem[own_index_r] == own_entry_r);
      end
      if (own_r == OWN_READ) begin
        assert (dut.state_r[own_index_r] == 2'd2 && dut.read_r && dut.read_index_r == own_index_r);
        assert (rdata == own_entry_r);
      end
      // a held entry is neither compared nor free until its release
      if (own_r == OWN_HELD) assert (dut.state_r[own_index_r] == 2'd0 && !dut.free_vec[own_index_r]);
      if (own_r != OWN_NONE) assert (dut.pending_r[own_index_r] == own_pending_r);
      if (own_r == OWN_NONE && tracked_r) assert (!own_pending_r);
      if (compare_r) assert (!dut.ins2_valid_r);
      if (dut.ins2_valid_r) assert ((dut.ins2_alloc_r & (dut.ins2_alloc_r - 1'b1)) == '0 && (dut.ins2_alloc_r & ~free_now) == '0);
      for (int i = 0; i < TS_DEPTH; i++) begin
        if (dut.match_r[i]) assert (dut.state_r[i] == 2'd2 || !compare_r);
      end
      assert ((dut.match_r & (dut.match_r - 1'b1)) == '0);
    end
  end
`endif

`ifdef QUEUE_LEMMAS
  // reference order of the notifications of each destination, from the insert that writes the
  // entry to the take from the output queue, against the chain of order queue, port stage and output
  // queue. The chain holds indexes; the port stage and the output queue also hold the key.
  localparam int COUNT_W = $clog2(TS_DEPTH + 1);

  logic [1:0][TS_DEPTH-1:0][INDEX_W-1:0] ref_index_r;
  logic [1:0][COUNT_W-1:0] ref_count_r;
  logic [1:0] ref_push;
  logic [TS_DEPTH-1:0] seen_r;
  logic [INDEX_W-1:0] watch_r;
  fz_ts_note_t watch_note;

  // one symbolic entry whose key the notifications are checked against
  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
  end

  always_comb begin
    if (!start_r) assume (i_watch == watch_r);
  end

  assign watch_note = '{port: fz_port_t'(0), key: dut.key_r[watch_r]};

  assign ref_push = {dut.note_p2p_push, dut.note_xchg_push};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count_r <= '0;
      seen_r <= '0;
    end else begin
      for (int queue = 0; queue < 2; queue++) begin
        for (int slot = 0; slot < TS_DEPTH; slot++) begin
          if (take[queue] && slot + 1 < TS_DEPTH) ref_index_r[queue][slot] <= ref_index_r[queue][slot+1];
          if (ref_push[queue] && int'(ref_count_r[queue]) - int'(take[queue]) == slot) begin
            ref_index_r[queue][slot] <= dut.ins2_index;
          end
        end
        ref_count_r[queue] <= ref_count_r[queue] + COUNT_W'(ref_push[queue]) - COUNT_W'(take[queue]);
      end
      // an entry has been seen valid since its last write
      for (int i = 0; i < TS_DEPTH; i++) begin
        if (dut.ins2_store && dut.ins2_alloc_r[i]) seen_r[i] <= 1'b0;
        else if (dut.valid_vec[i]) seen_r[i] <= 1'b1;
      end
    end
  end

  // the three queues of the chain, output queue first
  logic [1:0][3:0][HELD_W-1:0] out_mem;
  logic [1:0][1:0] out_rd;
  logic [1:0][2:0] out_count;
  logic [1:0][1:0] out_wr;
  logic [1:0][1:0][HELD_W-1:0] stage_mem;
  logic [1:0] stage_rd;
  logic [1:0][1:0] stage_count;
  logic [1:0] stage_wr;
  logic [1:0][3:0][INDEX_W-1:0] order_mem;
  logic [1:0][1:0] order_rd;
  logic [1:0][2:0] order_count;
  logic [1:0][1:0] order_wr;

  for (genvar queue = 0; queue < 2; queue++) begin : g_chain
    for (genvar slot = 0; slot < 4; slot++) begin : g_slot
      assign out_mem[queue][slot] = g_out[queue].u_merge.u_out.g_flops.mem[slot];
    end
    assign out_rd[queue] = g_out[queue].u_merge.u_out.g_flops.rd_ptr_r;
    assign out_wr[queue] = g_out[queue].u_merge.u_out.g_flops.wr_ptr_r;
    assign out_count[queue] = g_out[queue].u_merge.u_out.count_r;
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_stage_slot
    assign stage_mem[0][slot] = dut.u_note_xchg.g_flops.mem[slot];
    assign stage_mem[1][slot] = dut.u_note_p2p.g_flops.mem[slot];
  end

  for (genvar slot = 0; slot < 4; slot++) begin : g_order_slot
    assign order_mem[0][slot] = dut.u_xchg_order.g_flops.mem[slot];
    assign order_mem[1][slot] = dut.u_p2p_order.g_flops.mem[slot];
  end

  assign stage_rd = {dut.u_note_p2p.g_flops.rd_ptr_r, dut.u_note_xchg.g_flops.rd_ptr_r};
  assign stage_wr = {dut.u_note_p2p.g_flops.wr_ptr_r, dut.u_note_xchg.g_flops.wr_ptr_r};
  assign stage_count = {dut.u_note_p2p.count_r, dut.u_note_xchg.count_r};
  assign order_rd = {dut.u_p2p_order.g_flops.rd_ptr_r, dut.u_xchg_order.g_flops.rd_ptr_r};
  assign order_wr = {dut.u_p2p_order.g_flops.wr_ptr_r, dut.u_xchg_order.g_flops.wr_ptr_r};
  assign order_count = {dut.u_p2p_order.count_r, dut.u_xchg_order.count_r};

  // place k of the chain of each destination
  logic [1:0][TS_DEPTH-1:0][INDEX_W-1:0] chain_index;
  logic [TS_DEPTH-1:0][2:0] places;
  int pending_count;

  for (genvar queue = 0; queue < 2; queue++) begin : g_place
    for (genvar k = 0; k < TS_DEPTH; k++) begin : g_k
      logic [2:0] stage_k;
      logic [2:0] order_k;
      logic [HELD_W-1:0] held;

      assign stage_k = 3'(k) - out_count[queue];
      assign order_k = stage_k - 3'(stage_count[queue]);

      always_comb begin
        if (3'(k) < out_count[queue]) begin
          held = out_mem[queue][out_rd[queue]+2'(k)];
        end else if (stage_k < 3'(stage_count[queue])) begin
          held = stage_mem[queue][stage_rd[queue]+stage_k[0]];
        end else begin
          held = {order_mem[queue][order_rd[queue]+order_k[1:0]], NOTE_W'(0)};
        end
      end

      assign chain_index[queue][k] = held[HELD_W-1:NOTE_W];
    end
  end

  always_comb begin
    for (int i = 0; i < TS_DEPTH; i++) begin
      places[i] = '0;
      for (int queue = 0; queue < 2; queue++) begin
        for (int k = 0; k < TS_DEPTH; k++) begin
          if (k < int'(ref_count_r[queue]) && ref_index_r[queue][k] == INDEX_W'(i)) places[i] = places[i] + 1'b1;
        end
        if (release_r[queue] && release_index_r[queue] == INDEX_W'(i)) places[i] = places[i] + 1'b1;
      end
    end
    pending_count = 0;
    for (int i = 0; i < TS_DEPTH; i++) begin
      pending_count = pending_count + int'(dut.pending_r[i]);
    end
  end

  // checked on the values of the current step, so that a proof of depth 1 is a plain induction
  always_comb begin
    if (i_rst_n && !start_r) begin
      for (int queue = 0; queue < 2; queue++) begin
        assert (out_count[queue] <= 3'd4 && out_wr[queue] == 2'(int'(out_rd[queue]) + int'(out_count[queue])));
        assert (stage_count[queue] <= 2'd2 && stage_wr[queue] == 1'(int'(stage_rd[queue]) + int'(stage_count[queue])));
        assert (order_count[queue] <= 3'd4 && order_wr[queue] == 2'(int'(order_rd[queue]) + int'(order_count[queue])));
        assert (int'(ref_count_r[queue]) <= TS_DEPTH);
        for (int k = 0; k < TS_DEPTH; k++) begin

        end
      end
      assert (int'(ref_count_r[0]) + int'(ref_count_r[1]) + int'(release_r[0]) + int'(release_r[1]) == pending_count);
`ifdef CHECK_NOTE
      // slot by slot rather than by place in the chain, and for one symbolic entry, which keeps the
      // key compares few
      for (int i = 0; i < TS_DEPTH; i++) begin
        if (dut.pending_r[i]) assert (seen_r[i] || dut.valid_vec[i]);
      end
      for (int queue = 0; queue < 2; queue++) begin
        for (int slot = 0; slot < 4; slot++) begin
          if (2'(slot - int'(out_rd[queue])) < 3'(out_count[queue])) begin
            assert (seen_r[out_mem[queue][slot][HELD_W-1:NOTE_W]]);
            if (out_mem[queue][slot][HELD_W-1:NOTE_W] == watch_r) assert (out_mem[queue][slot][NOTE_W-1:0] == watch_note);
          end
        end
        for (int slot = 0; slot < 2; slot++) begin
          if (1'(slot - int'(stage_rd[queue])) < 2'(stage_count[queue])) begin
            assert (seen_r[stage_mem[queue][slot][HELD_W-1:NOTE_W]]);
            if (stage_mem[queue][slot][HELD_W-1:NOTE_W] == watch_r) assert (stage_mem[queue][slot][NOTE_W-1:0] == watch_note);
          end
        end
      end
`endif
      if (dut.ins2_valid_r) assert ((dut.ins2_alloc_r & (dut.ins2_alloc_r - 1'b1)) == '0 && (dut.ins2_alloc_r & ~free_now) == '0);
      // every pending entry has exactly one place, and the chain holds the reference order
      for (int queue = 0; queue < 2; queue++) begin
        assert (int'(ref_count_r[queue]) == int'(out_count[queue]) + int'(stage_count[queue]) + int'(order_count[queue]));
        for (int k = 0; k < TS_DEPTH; k++) begin
          if (k < int'(ref_count_r[queue])) assert (chain_index[queue][k] == ref_index_r[queue][k]);
        end
      end
      for (int i = 0; i < TS_DEPTH; i++) begin
        assert (places[i] == 3'(dut.pending_r[i]));
      end
    end
  end

  always_comb begin
    if (i_rst_n && !start_r) begin
`ifdef CHECK_PLACE
      for (int queue = 0; queue < 2; queue++) begin
        if (take[queue]) assert (out_data[queue][HELD_W-1:NOTE_W] == ref_index_r[queue][0]);
      end
`endif
`ifdef CHECK_ROOM
      assert (!dut.note_xchg_push || dut.note_xchg_room);
      assert (!dut.note_p2p_push || dut.note_p2p_room);
`endif
`ifdef CHECK_NOTE_OVERFLOW
      assert (!note_overflow);
`endif
`ifdef CHECK_NOTE
      // a notification offered by the port stage or the output queue names an entry that has been
      // valid under its key since its write
      for (int queue = 0; queue < 2; queue++) begin
        if (out_valid[queue]) begin
          assert (seen_r[out_data[queue][HELD_W-1:NOTE_W]]);
          if (out_data[queue][HELD_W-1:NOTE_W] == watch_r) assert (out_data[queue][NOTE_W-1:0] == watch_note);
        end
        if (stage_valid[queue]) begin
          assert (seen_r[stage_data[queue][HELD_W-1:NOTE_W]]);
          if (stage_data[queue][HELD_W-1:NOTE_W] == watch_r) assert (stage_data[queue][NOTE_W-1:0] == watch_note);
        end
      end
`endif
    end
  end
`endif

`ifdef CHECK_OCCUPANCY
  // occupancy is the number of entries stored, taken or held one cycle earlier
  fz_ts_occupancy_t in_use;
  fz_ts_occupancy_t in_use_r;

  always_comb begin
    in_use = '0;
    for (int i = 0; i < TS_DEPTH; i++) begin
      in_use = in_use + fz_ts_occupancy_t'(dut.state_r[i] != 2'd0 || dut.pending_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
    end else begin
      in_use_r <= in_use;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) assert (occupancy == in_use_r && int'(occupancy) <= TS_DEPTH);
  end
`endif

endmodule
