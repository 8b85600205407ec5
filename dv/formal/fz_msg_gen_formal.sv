module fz_msg_gen_formal
  import fz_pkg::*;
  import fz_cpu_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int CHECK = 0
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input fz_cfg_t             i_cfg,
    input logic         [ 6:0] i_desc_valid,
    input fz_gen_desc_t [ 6:0] i_desc,
    input logic                i_swtx_write,
    input logic         [ 7:0] i_swtx_addr,
    input logic         [31:0] i_swtx_data,
    input logic                i_swtx_send_valid,
    input logic                i_swtx_send_buffer,
    input logic         [ 9:0] i_swtx_send_length,
    input fz_port_t            i_swtx_send_port,
    input logic                i_cpu_out_tready
);

  localparam int CHECK_STREAM_HELD = 0;
  localparam int CHECK_FRAME_ENDS = 1;
  localparam int CHECK_SW_SERVED = 2;

  logic [6:0] desc_ready;

  logic        tvalid;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 3:0] tuser;

  fz_msg_gen #(
      .NUM_PORTS(NUM_PORTS),
      .USE_IPV6 (1'b0)
  ) u_dut (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (i_cfg),
      .i_sync_valid          (i_desc_valid[0]),
      .o_sync_ready          (desc_ready[0]),
      .i_sync                (i_desc[0]),
      .i_follow_up_valid     (i_desc_valid[1]),
      .o_follow_up_ready     (desc_ready[1]),
      .i_follow_up           (i_desc[1]),
      .i_delay_req_valid     (i_desc_valid[2]),
      .o_delay_req_ready     (desc_ready[2]),
      .i_delay_req           (i_desc[2]),
      .i_delay_resp_valid    (i_desc_valid[3]),
      .o_delay_resp_ready    (desc_ready[3]),
      .i_delay_resp          (i_desc[3]),
      .i_pdelay_req_valid    (i_desc_valid[4]),
      .o_pdelay_req_ready    (desc_ready[4]),
      .i_pdelay_req          (i_desc[4]),
      .i_pdelay_resp_valid   (i_desc_valid[5]),
      .o_pdelay_resp_ready   (desc_ready[5]),
      .i_pdelay_resp         (i_desc[5]),
      .i_pdelay_resp_fu_valid(i_desc_valid[6]),
      .o_pdelay_resp_fu_ready(desc_ready[6]),
      .i_pdelay_resp_fu      (i_desc[6]),
      .i_swtx_write          (i_swtx_write),
      .i_swtx_addr           (i_swtx_addr),
      .i_swtx_data           (i_swtx_data),
      .i_swtx_send_valid     (i_swtx_send_valid),
      .o_swtx_send_ready     (),
      .i_swtx_send_buffer    (i_swtx_send_buffer),
      .i_swtx_send_length    (i_swtx_send_length),
      .i_swtx_send_port      (i_swtx_send_port),
      .o_swtx_busy           (),
      .o_follow_up_sent      (),
      .o_cpu_out_tvalid      (tvalid),
      .i_cpu_out_tready      (i_cpu_out_tready),
      .o_cpu_out_tdata       (tdata),
      .o_cpu_out_tkeep       (tkeep),
      .o_cpu_out_tlast       (tlast),
      .o_cpu_out_tuser       (tuser)
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  logic past_rst_n_r = 1'b0;
  logic waiting_r;
  logic [76:0] beat_r;

  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    waiting_r <= tvalid && !i_cpu_out_tready;
    beat_r <= {tdata, tkeep, tlast, tuser};
  end

  if (CHECK == CHECK_STREAM_HELD) begin : g_stream_held
    always_comb begin
      if (i_rst_n && past_rst_n_r && waiting_r) assert (tvalid && {tdata, tkeep, tlast, tuser} == beat_r);
    end
  end

  if (CHECK == CHECK_FRAME_ENDS) begin : g_frame_ends
    // beats taken since the last one with tlast
    logic [6:0] frame_beats_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        frame_beats_r <= '0;
      end else if (tvalid && i_cpu_out_tready) begin
        frame_beats_r <= tlast ? '0 : frame_beats_r + 7'd1;
      end
    end

    // beats written into the output queue since the last one with tlast
    logic push;
    logic push_last;
    logic [6:0] pushed_beats_r;

    assign push = u_dut.out_in_valid && u_dut.out_in_ready;
    assign push_last = u_dut.out_in.last;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pushed_beats_r <= '0;
      end else if (push) begin
        pushed_beats_r <= push_last ? '0 : pushed_beats_r + 7'd1;
      end
    end

    // place in its frame of every beat in the output queue, kept beside the queue's own entries
    logic [3:0][6:0] queue_index_r;

    always_ff @(posedge i_clk) begin
      if (push) queue_index_r[u_dut.u_out.g_flops.wr_ptr_r] <= pushed_beats_r;
    end

    logic [2:0] count;
    logic [1:0] slot;
    logic [6:0] expected;
    logic       entry_last;

    always_comb begin
      count = u_dut.u_out.count_r;
      slot = '0;
      expected = frame_beats_r;
      entry_last = 1'b0;
      if (i_rst_n && !first_r) begin
        if (tvalid) assert (frame_beats_r < 7'd64 && (tlast || frame_beats_r < 7'd63));

        // lemmas: queue entries in order, each one place on from the one before it
        assert (count <= 3'd4);
        assert (u_dut.u_out.g_flops.wr_ptr_r == 2'(u_dut.u_out.g_flops.rd_ptr_r + count[1:0]));
        for (int j = 0; j < 4; j++) begin
          if (3'(j) < count) begin
            slot = 2'(u_dut.u_out.g_flops.rd_ptr_r + 2'(j));
            entry_last = u_dut.u_out.g_flops.mem[slot][5];
            assert (queue_index_r[slot] == expected);
            assert (queue_index_r[slot] < (entry_last ? 7'd64 : 7'd63));
            expected = entry_last ? '0 : queue_index_r[slot] + 7'd1;
          end
        end
        assert (pushed_beats_r == expected);

        // lemmas: the stage and the beat counter of the frame being issued
        if (u_dut.abort_pending_r) assert (!u_dut.stage_valid_r && u_dut.beat_r == '0 && pushed_beats_r == '0);
        if (u_dut.stage_valid_r) begin
          assert (count < 3'd4);
          if (u_dut.stage_beat_r.last) assert (u_dut.beat_r == '0 && pushed_beats_r < 7'd64);
          else assert (7'(u_dut.beat_r) == pushed_beats_r + 7'd1 && pushed_beats_r < 7'd63);
        end else begin
          assert (7'(u_dut.beat_r) == pushed_beats_r);
        end
        assert (u_dut.emit_r < 2'd3 && u_dut.alloc_r < 2'd3);
        assert (u_dut.beat_r <= u_dut.beats_minus_one);
        if (u_dut.beat_r != '0) assert (u_dut.emit_ready);
      end
    end
  end

  if (CHECK == CHECK_SW_SERVED) begin : g_sw_served
    // frames of other classes taken while the same software request waits at the head of its queue
    logic pending;
    logic take_other;
    logic take_second_third;
    logic [6:0] other_frames_r;

    assign pending = u_dut.request_valid;
    assign take_other = |desc_ready;
    assign take_second_third = |(desc_ready & 7'b1111101);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !pending || u_dut.request_pop) begin
        other_frames_r <= '0;
      end else if (take_other && other_frames_r != '1) begin
        other_frames_r <= other_frames_r + 7'd1;
      end
    end

    always_comb begin
      if (i_rst_n && !first_r) begin
        if (pending && other_frames_r >= 7'd64) begin
          assert (!take_second_third);
          if (!i_desc_valid[1] && u_dut.slots_idle) assert (u_dut.request_pop);
        end

        // lemmas: the generator's own count agrees up to where it stops, and every take names a source
        assert (u_dut.fair_count_r == ((other_frames_r >= 7'd64) ? 7'd64 : other_frames_r));
        assert (u_dut.rr_reply_r < 2'd3 && u_dut.rr_request_r < 2'd3);
      end
    end
  end

endmodule
