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
    input logic          i_track_p2p,
    // symbolic key and the entry that every insert under it carries
    input fz_ts_key_t    i_key,
    input fz_ts_entry_t  i_entry
);

  localparam int INDEX_W = $clog2(TS_DEPTH);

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
      .i_note_xchg_ready,
      .o_note_xchg      (note_xchg),
      .o_note_p2p_valid (note_p2p_valid),
      .i_note_p2p_ready,
      .o_note_p2p       (note_p2p),
      .o_sw_valid       (sw_valid),
      .i_sw_ready,
      .o_sw             (sw),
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
  // one tracked entry from its store until it leaves by a hit, by aging or by a flush
  typedef enum logic [1:0] {
    OWN_NONE,
    OWN_LIVE,
    OWN_TAKEN,
    OWN_READ
  } own_e;

  own_e own_r;
  logic tracked_r;
  logic [INDEX_W-1:0] own_index_r;
  fz_ts_key_t own_key_r;
  fz_ts_entry_t own_entry_r;
  logic [3:0] own_age_r;
  logic leave_hit;
  logic leave_age;
  logic leave_flush;

  assign leave_hit = i_compare && i_enable && i_compare_key == own_key_r;
  assign leave_age = i_enable && i_tick && i_age_limit != '0 && !leave_hit
      && own_age_r == i_age_limit - 1'b1;
  assign leave_flush = !i_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r     <= OWN_NONE;
      tracked_r <= 1'b0;
    end else begin
      unique case (own_r)
        OWN_NONE: begin
          if (i_track && !tracked_r && dut.ins2_store) begin
            own_r       <= OWN_LIVE;
            tracked_r   <= 1'b1;
            own_index_r <= dut.ins2_index;
            own_key_r   <= dut.ins2_r.key;
            own_entry_r <= dut.ins2_r.entry;
            own_age_r   <= '0;
          end
        end
        OWN_LIVE: begin
          if (leave_hit) begin
            own_r <= OWN_TAKEN;
          end else if (leave_age || leave_flush) begin
            own_r <= OWN_NONE;
          end else if (i_tick && i_age_limit != '0) begin
            own_age_r <= own_age_r + 1'b1;
          end
        end
        OWN_TAKEN: own_r <= OWN_READ;
        default:   own_r <= OWN_NONE;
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
      if (compare_r) assert (!dut.ins2_valid_r);
      if (dut.ins2_valid_r) assert ((dut.ins2_alloc_r & (dut.ins2_alloc_r - 1'b1)) == '0 && (dut.ins2_alloc_r & ~free_now) == '0);
      for (int i = 0; i < TS_DEPTH; i++) begin
        if (dut.match_r[i]) assert (dut.state_r[i] == 2'd2 || !compare_r);
      end
      assert ((dut.match_r & (dut.match_r - 1'b1)) == '0);
    end
  end
`endif

`ifdef CHECK_NOTE
  // one tracked notification: when it first shows at the head of its queue, an entry with its key
  // has been valid in the table
  logic note_tracked_r;
  logic note_live_r;
  logic note_p2p_r;
  fz_ts_key_t note_key_r;
  logic [2:0] note_ahead_r;
  logic entry_seen_r;
  logic entry_now;
  logic note_push;
  logic note_pop;
  logic [2:0] note_count;

  // a push into a full queue is dropped and counted, so only a taken push is tracked
  assign note_push = note_p2p_r ? (dut.note_p2p_push && dut.note_p2p_room)
                                : (dut.note_xchg_push && dut.note_xchg_room);
  assign note_pop = note_p2p_r ? (note_p2p_valid && i_note_p2p_ready)
                               : (note_xchg_valid && i_note_xchg_ready);
  assign note_count = note_p2p_r ? dut.note_p2p_count : dut.note_xchg_count;

  always_comb begin
    entry_now = 1'b0;
    for (int i = 0; i < TS_DEPTH; i++) begin
      if (dut.state_r[i] == 2'd1 && dut.key_r[i] == note_key_r) entry_now = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      note_tracked_r <= 1'b0;
      note_live_r    <= 1'b0;
    end else if (!note_tracked_r) begin
      // the queue is chosen a cycle ahead and kept once a push of it is tracked
      if (!(i_track && note_push && dut.note_data.key == i_key)) note_p2p_r <= i_track_p2p;
      if (i_track && note_push && dut.note_data.key == i_key) begin
        note_tracked_r <= 1'b1;
        note_live_r    <= 1'b1;
        note_key_r     <= i_key;
        note_ahead_r   <= note_count - 3'(note_pop);
        entry_seen_r   <= 1'b0;
      end
    end else if (note_live_r) begin
      entry_seen_r <= entry_seen_r || entry_now;
      if (note_pop) begin
        if (note_ahead_r == '0) note_live_r <= 1'b0;
        else note_ahead_r <= note_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r && note_live_r) begin
      if (note_ahead_r == '0) begin
        assert (note_p2p_r ? note_p2p_valid : note_xchg_valid);
        assert (entry_seen_r || entry_now);
      end
      assert (note_ahead_r < note_count);
    end
    if (i_rst_n && !start_r) assert (dut.note_xchg_count <= 3'd4 && dut.note_p2p_count <= 3'd4);
    if (i_rst_n && !start_r) assert (!note_live_r || note_tracked_r);
    if (i_rst_n && !start_r && note_live_r && !entry_seen_r) assert (entry_now);
  end
`endif

`ifdef CHECK_OCCUPANCY
  // occupancy is the number of entries in use one cycle earlier
  fz_ts_occupancy_t in_use;
  fz_ts_occupancy_t in_use_r;

  always_comb begin
    in_use = '0;
    for (int i = 0; i < TS_DEPTH; i++) begin
      in_use = in_use + fz_ts_occupancy_t'(dut.state_r[i] != 2'd0);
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
