// the store with two banks, inserts of each shim at least three cycles apart, and lookups held
// until taken; one lookup of a symbolic port and key is followed to its result
module fz_ts_store_formal
  import fz_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int TS_DEPTH  = 4
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input fz_cfg_t                               i_cfg,
    input logic          [      NUM_PORTS-1:0]   i_rx_ins_valid,
    input fz_ts_insert_t [      NUM_PORTS-1:0]   i_rx_ins,
    input logic          [      NUM_PORTS-1:0]   i_tx_ins_valid,
    input fz_ts_insert_t [      NUM_PORTS-1:0]   i_tx_ins,
    input logic          [    NUM_LOOKUPS-1:0]   i_lookup_valid,
    input fz_ts_lookup_t [    NUM_LOOKUPS-1:0]   i_lookup,
    input logic                                  i_note_xchg_ready,
    input logic                                  i_note_p2p_ready,
    input logic                                  i_sw_ready,
    input logic                                  i_track,
    input fz_port_t                              i_port,
    input fz_ts_key_t                            i_key,
    input fz_ts_entry_t                          i_entry
);

  logic             [NUM_LOOKUPS-1:0] lookup_ready;
  logic             [NUM_LOOKUPS-1:0] result_valid;
  fz_ts_result_t    [NUM_LOOKUPS-1:0] result;
  logic                               note_xchg_valid;
  fz_ts_note_t                        note_xchg;
  logic                               note_p2p_valid;
  fz_ts_note_t                        note_p2p;
  logic                               sw_valid;
  fz_ts_sw_t                          sw;
  logic             [  NUM_PORTS-1:0] duplicate;
  logic             [  NUM_PORTS-1:0] overflow;
  logic             [  NUM_PORTS-1:0] aged;
  logic                               note_overflow;
  logic                               sw_overflow;
  fz_ts_occupancy_t [  NUM_PORTS-1:0] occupancy;

  fz_ts_store #(
      .NUM_PORTS(NUM_PORTS),
      .TS_DEPTH (TS_DEPTH)
  ) dut (
      .i_clk,
      .i_rst_n,
      .i_cfg,
      .i_rx_ins_valid,
      .i_rx_ins,
      .i_tx_ins_valid,
      .i_tx_ins,
      .i_lookup_valid,
      .o_lookup_ready   (lookup_ready),
      .i_lookup,
      .o_result_valid   (result_valid),
      .o_result         (result),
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
  fz_port_t port_r;
  fz_ts_key_t key_r;
  fz_ts_entry_t entry_r;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
    port_r  <= i_port;
    key_r   <= i_key;
    entry_r <= i_entry;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
    if (!start_r) assume (i_port == port_r && i_key == key_r && i_entry == entry_r);
    assume (int'(i_port) < NUM_PORTS);
  end

  // environment: shim spacing and direction, lookups held until taken
  logic [NUM_PORTS-1:0][1:0] rx_gap_r;
  logic [NUM_PORTS-1:0][1:0] tx_gap_r;
  logic [NUM_LOOKUPS-1:0] waiting_r;
  fz_ts_lookup_t [NUM_LOOKUPS-1:0] lookup_r;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n) begin
        rx_gap_r[port] <= '0;
        tx_gap_r[port] <= '0;
      end else begin
        rx_gap_r[port] <= i_rx_ins_valid[port] ? 2'd2 : (rx_gap_r[port] != '0 ? rx_gap_r[port] - 1'b1 : '0);
        tx_gap_r[port] <= i_tx_ins_valid[port] ? 2'd2 : (tx_gap_r[port] != '0 ? tx_gap_r[port] - 1'b1 : '0);
      end
    end
    waiting_r <= i_rst_n ? (i_lookup_valid & ~lookup_ready) : '0;
    lookup_r  <= i_lookup;
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_rx_ins_valid[port]) assume (rx_gap_r[port] == '0 && !i_rx_ins[port].key.tx);
      if (i_tx_ins_valid[port]) assume (tx_gap_r[port] == '0 && i_tx_ins[port].key.tx);
      if (i_rx_ins_valid[port] && fz_port_t'(port) == i_port && i_rx_ins[port].key == i_key) begin
        assume (i_rx_ins[port].entry == i_entry);
      end
      if (i_tx_ins_valid[port] && fz_port_t'(port) == i_port && i_tx_ins[port].key == i_key) begin
        assume (i_tx_ins[port].entry == i_entry);
      end
    end
    for (int client = 0; client < NUM_LOOKUPS; client++) begin
      if (!start_r && waiting_r[client]) assume (i_lookup_valid[client] && i_lookup[client] == lookup_r[client]);
    end
  end

  // the tracked lookup follows the stage registers from its grant to its result
  logic take;
  logic [1:0] take_client;
  logic [3:0] tag_r;
  logic [1:0] client_r;
  logic [3:0] age_r;
  logic done_r;

  always_comb begin
    take = 1'b0;
    take_client = '0;
    for (int client = 0; client < NUM_LOOKUPS; client++) begin
      if (lookup_ready[client] && i_lookup[client].port == i_port && i_lookup[client].key == i_key) begin
        take = 1'b1;
        take_client = 2'(client);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r  <= '0;
      done_r <= 1'b0;
    end else begin
      tag_r[0] <= (tag_r[0] && !dut.compare_fire) || (i_track && take && !done_r && tag_r == '0);
      tag_r[1] <= tag_r[0] && dut.compare_fire;
      tag_r[2] <= tag_r[1];
      tag_r[3] <= tag_r[2];
      if (i_track && take && !done_r && tag_r == '0) begin
        client_r <= take_client;
        age_r    <= 4'd1;
        done_r   <= 1'b1;
      end else if (tag_r != '0) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
`ifdef CHECK_LOOKUP
      // the result reaches the lookup's own client by the sixth cycle, and a hit carries the entry
      if (tag_r[3]) begin
        assert (result_valid[client_r] && age_r <= 4'd6);
        assert (!result[client_r].hit || result[client_r].entry == entry_r);
      end
      // the stage registers hold the tracked lookup
      assert (tag_r == '0 || int'(client_r) < NUM_LOOKUPS);
      assert ((tag_r & (tag_r - 1'b1)) == '0 && (tag_r == '0 || age_r <= 4'd6));
      if (tag_r[0]) begin
        assert (dut.compare_valid_r && dut.compare_client_r == client_r && dut.compare_key_r == key_r);
        assert (dut.compare_bank_r == 1'(port_r) && dut.compare_in_range_r);
        assert (age_r <= 4'd3 && (age_r != 4'd3 || !dut.compare_wait));
      end
      if (tag_r[1]) assert (dut.read_valid_r && dut.read_client_r == client_r && dut.read_bank_r == 1'(port_r) && dut.read_in_range_r && age_r <= 4'd4);
      if (tag_r[2]) assert (dut.data_valid_r && dut.data_client_r == client_r && dut.data_bank_r == 1'(port_r) && age_r <= 4'd5);
      if (tag_r[3]) assert (dut.result_valid_r && dut.result_client_r == client_r);
      if (tag_r[3] && dut.result_r.hit) assert (dut.result_r.entry == entry_r);
`endif
    end
  end

  // lemmas of each bank, as in the bank's own proofs
  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_lemma
    logic [TS_DEPTH-1:0] free_now;
    logic mine;

    assign free_now = dut.g_bank[bank].u_bank.free_vec;
    assign mine = fz_port_t'(bank) == port_r;

    always_ff @(posedge i_clk) begin
      if (i_rst_n && !start_r) begin
        for (int i = 0; i < TS_DEPTH; i++) begin
          for (int j = i + 1; j < TS_DEPTH; j++) begin
            assert (!(dut.g_bank[bank].u_bank.valid_vec[i] && dut.g_bank[bank].u_bank.valid_vec[j]
                && dut.g_bank[bank].u_bank.key_r[i] == dut.g_bank[bank].u_bank.key_r[j]));
          end
        end
        if (dut.g_bank[bank].u_bank.ins1_valid_r && dut.g_bank[bank].u_bank.ins2_valid_r) begin
          assert (dut.g_bank[bank].u_bank.ins1_r.key.tx != dut.g_bank[bank].u_bank.ins2_r.key.tx);
        end
        if (dut.g_bank[bank].u_bank.skid_valid_r) begin
          assert (dut.g_bank[bank].u_bank.ins1_valid_r && !dut.g_bank[bank].u_bank.ins1_r.key.tx
              && dut.g_bank[bank].u_bank.skid_r.key.tx && tx_gap_r[bank] == 2'd2);
        end
        if (dut.g_bank[bank].u_bank.ins1_valid_r && !dut.g_bank[bank].u_bank.ins1_r.key.tx) assert (rx_gap_r[bank] == 2'd2);
        if (dut.g_bank[bank].u_bank.ins1_valid_r && dut.g_bank[bank].u_bank.ins1_r.key.tx) assert (tx_gap_r[bank] != 2'd0);
        if (dut.g_bank[bank].u_bank.ins2_valid_r && dut.g_bank[bank].u_bank.ins2_dup_r == '0) begin
          for (int i = 0; i < TS_DEPTH; i++) begin
            assert (!(dut.g_bank[bank].u_bank.valid_vec[i] && dut.g_bank[bank].u_bank.key_r[i] == dut.g_bank[bank].u_bank.ins2_r.key));
          end
        end
        if (dut.g_bank[bank].u_bank.ins2_valid_r) begin
          assert ((dut.g_bank[bank].u_bank.ins2_alloc_r & (dut.g_bank[bank].u_bank.ins2_alloc_r - 1'b1)) == '0
              && (dut.g_bank[bank].u_bank.ins2_alloc_r & ~free_now) == '0);
        end
        assert ((dut.g_bank[bank].u_bank.match_r & (dut.g_bank[bank].u_bank.match_r - 1'b1)) == '0);
        // a hit's read never meets an insert write of its bank
        if (dut.read_valid_r && dut.read_in_range_r && dut.read_bank_r == 1'(bank)) assert (!dut.g_bank[bank].u_bank.ins2_valid_r);
        assert (!(dut.bank_read[bank] && dut.g_bank[bank].u_bank.ins2_store));
`ifdef CHECK_LOOKUP
        if (mine) begin
          for (int i = 0; i < TS_DEPTH; i++) begin
            if (!free_now[i] && dut.g_bank[bank].u_bank.key_r[i] == key_r) begin
              assert (dut.g_bank[bank].u_bank.u_data.g_flops.mem[i] == entry_r);
            end
            if (tag_r[1] && dut.g_bank[bank].u_bank.match_r[i]) begin
              assert (dut.g_bank[bank].u_bank.key_r[i] == key_r && dut.g_bank[bank].u_bank.state_r[i] == 2'd2);
            end
          end
          if (tag_r[2] && dut.data_hit_r) assert (dut.g_bank[bank].u_bank.ram_rdata == entry_r);
          if (dut.g_bank[bank].u_bank.ins2_valid_r && dut.g_bank[bank].u_bank.ins2_r.key == key_r) assert (dut.g_bank[bank].u_bank.ins2_r.entry == entry_r);
          if (dut.g_bank[bank].u_bank.ins1_valid_r && dut.g_bank[bank].u_bank.ins1_r.key == key_r) assert (dut.g_bank[bank].u_bank.ins1_r.entry == entry_r);
          if (dut.g_bank[bank].u_bank.skid_valid_r && dut.g_bank[bank].u_bank.skid_r.key == key_r) assert (dut.g_bank[bank].u_bank.skid_r.entry == entry_r);
        end
`endif
      end
    end
  end

endmodule
