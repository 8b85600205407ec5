module fz_msg_rx_swq
  import fz_pkg::*;
  import fz_cpu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame data, written ahead of the decision
    input  logic              i_beat_valid,
    input  logic [BEAT_W-1:0] i_beat_index,
    input  logic [      63:0] i_beat_data,
    output logic              o_frame_fits,
    output logic              o_record_room,
    input  logic              i_commit,

    // record metadata, in commit order
    input logic         i_meta_valid,
    input fz_swq_meta_t i_meta,

    // register window
    output logic        o_swq_valid,
    input  logic        i_swq_ready,
    output logic [31:0] o_swq_data
);

  localparam int PTR_W = SWQ_ADDR_W + 1;
  localparam int RECORD_W = $clog2(SWQ_RECORDS + 1);
  localparam int OUT_DEPTH = 4;
  localparam int WORDS_W = LEN_W - 1;
  localparam int META_INDEX_W = 3;

  // room, the commit pointer only moves on a decision
  logic [PTR_W-1:0] commit_ptr_r;
  logic [PTR_W-1:0] free_ptr_r;
  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] room;
  logic [RECORD_W-1:0] records_r;
  logic frame_ok_r;
  logic beat_ok;
  logic record_done;
  logic [SWQ_ADDR_W-1:0] write_addr;

  assign used = commit_ptr_r - free_ptr_r;
  assign room = PTR_W'(SWQ_WORDS) - used;
  assign beat_ok = PTR_W'(i_beat_index) < room;
  assign o_frame_fits = ((i_beat_index == '0) || frame_ok_r) && beat_ok;
  assign o_record_room = (records_r < RECORD_W'(SWQ_RECORDS));
  assign write_addr = commit_ptr_r[SWQ_ADDR_W-1:0] + SWQ_ADDR_W'(i_beat_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_ok_r <= 1'b0;
    end else if (i_beat_valid) begin
      frame_ok_r <= o_frame_fits;
    end
  end

  // frame data, read back as two words per entry
  logic ram_re;
  logic [SWQ_ADDR_W-1:0] read_addr;
  logic [63:0] ram_rdata;
  logic ram_we_r;
  logic [SWQ_ADDR_W-1:0] ram_waddr_r;
  logic [63:0] ram_wdata_r;

  // the write is registered once more to keep the address adder off the macro pins; the reader
  // only learns of a record long after its last word is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_we_r <= 1'b0;
    end else begin
      ram_we_r <= i_beat_valid && beat_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_waddr_r <= write_addr;
    ram_wdata_r <= i_beat_data;
  end

  fz_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(SWQ_WORDS)
  ) u_data (
      .i_clk  (i_clk),
      .i_we   (i_rst_n && ram_we_r),
      .i_waddr(ram_waddr_r),
      .i_wdata(ram_wdata_r),
      .i_re   (i_rst_n && ram_re),
      .i_raddr(read_addr),
      .o_rdata(ram_rdata)
  );

  // metadata waits for the lookup, so it has a queue of its own
  logic meta_ready;
  logic meta_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SWQ_RECORDS+1)-1:0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */
  fz_swq_meta_t meta;

  fz_fifo #(
      .WIDTH($bits(fz_swq_meta_t)),
      .DEPTH(SWQ_RECORDS)
  ) u_meta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_meta_valid),
      .o_ready(meta_ready),
      .i_data (i_meta),
      .o_valid(meta_valid),
      .i_ready(record_done),
      .o_data (meta),
      .o_count(meta_count)
  );

  // reader
  typedef enum logic [2:0] {
    READ_IDLE,
    READ_META,
    READ_ISSUE,
    READ_LOW,
    READ_HIGH
  } read_state_e;

  read_state_e read_state_r;
  logic [META_INDEX_W-1:0] meta_index_r;
  logic [WORDS_W-1:0] words_left_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [31:0] high_r;
  logic out_push;
  logic out_ready;
  logic [31:0] out_word;
  logic [2:0] out_count;
  logic [LEN_W-1:0] record_length;
  logic [WORDS_W-1:0] record_words;

  assign record_length = meta.words[0][LEN_W-1:0];
  assign record_words = WORDS_W'((record_length + LEN_W'(3)) >> 2);
  assign read_addr = read_ptr_r[SWQ_ADDR_W-1:0];

  always_comb begin
    out_push = 1'b0;
    out_word = '0;
    ram_re = 1'b0;
    record_done = 1'b0;
    unique case (read_state_r)
      READ_META: begin
        out_push = out_ready;
        for (int i = 0; i < SWQ_META_WORDS; i++) begin
          if (meta_index_r == META_INDEX_W'(i)) out_word = meta.words[i];
        end
      end
      READ_ISSUE: ram_re = (out_count <= 3'(OUT_DEPTH - 2));
      READ_LOW: begin
        out_push = 1'b1;
        out_word = ram_rdata[31:0];
        record_done = (words_left_r == WORDS_W'(1));
      end
      READ_HIGH: begin
        out_push = 1'b1;
        out_word = high_r;
        record_done = (words_left_r == WORDS_W'(1));
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r <= READ_IDLE;
      meta_index_r <= '0;
      words_left_r <= '0;
      read_ptr_r   <= '0;
    end else begin
      unique case (read_state_r)
        READ_IDLE: begin
          if (meta_valid) begin
            read_state_r <= READ_META;
            meta_index_r <= '0;
            words_left_r <= record_words;
          end
        end
        READ_META: begin
          if (out_push) begin
            meta_index_r <= meta_index_r + 1'b1;
            if (meta_index_r == META_INDEX_W'(SWQ_META_WORDS - 1)) begin
              read_state_r <= READ_ISSUE;
            end
          end
        end
        READ_ISSUE: begin
          if (ram_re) begin
            read_state_r <= READ_LOW;
          end
        end
        READ_LOW: begin
          words_left_r <= words_left_r - 1'b1;
          if (record_done) begin
            read_state_r <= READ_IDLE;
            read_ptr_r   <= read_ptr_r + 1'b1;
          end else begin
            read_state_r <= READ_HIGH;
          end
        end
        READ_HIGH: begin
          words_left_r <= words_left_r - 1'b1;
          read_ptr_r   <= read_ptr_r + 1'b1;
          read_state_r <= record_done ? READ_IDLE : READ_ISSUE;
        end
        default: read_state_r <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_state_r == READ_LOW) begin
      high_r <= ram_rdata[63:32];
    end
  end

  fz_fifo #(
      .WIDTH(32),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_word),
      .o_valid(o_swq_valid),
      .i_ready(i_swq_ready),
      .o_data (o_swq_data),
      .o_count(out_count)
  );

  // pointers and record count
  logic [PTR_W-1:0] read_ptr_next;

  assign read_ptr_next = read_ptr_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_ptr_r <= '0;
      free_ptr_r <= '0;
      records_r <= '0;
    end else begin
      if (i_commit) begin
        commit_ptr_r <= commit_ptr_r + PTR_W'(i_beat_index) + 1'b1;
      end
      if (record_done) begin
        free_ptr_r <= read_ptr_next;
      end
      if (i_commit != record_done) begin
        records_r <= i_commit ? records_r + 1'b1 : records_r - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_commit_fits :
  assert property (@(posedge i_clk) disable iff (in_reset)
    i_commit |-> (i_beat_valid && o_frame_fits && o_record_room))
  else $error("fz_msg_rx_swq: commit of a frame that does not fit");

  a_meta_room :
  assert property (@(posedge i_clk) disable iff (in_reset) i_meta_valid |-> meta_ready)
  else $error("fz_msg_rx_swq: metadata queue overrun");

  a_used_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) used <= PTR_W'(SWQ_WORDS))
  else $error("fz_msg_rx_swq: data past its room");

  a_records_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) records_r <= RECORD_W'(SWQ_RECORDS))
  else $error("fz_msg_rx_swq: record count past its bound");

  a_push_fits :
  assert property (@(posedge i_clk) disable iff (in_reset) out_push |-> out_ready)
  else $error("fz_msg_rx_swq: output queue overrun");

  a_read_committed :
  assert property (@(posedge i_clk) disable iff (in_reset)
    ram_re |-> ((commit_ptr_r - read_ptr_r) != '0 && (commit_ptr_r - read_ptr_r) <= PTR_W'(SWQ_WORDS)))
  else $error("fz_msg_rx_swq: read past committed data");

  a_window_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_swq_valid && !i_swq_ready) |=> (o_swq_valid && $stable(
      o_swq_data
  )))
  else $error("fz_msg_rx_swq: window word changed before its pop");
`endif

endmodule
