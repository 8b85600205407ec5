module fz_edit_formal
  import fz_pkg::*;
#(
    parameter int LANES = 4,
    parameter bit USE_IPV6 = 1'b0,
    parameter int CHECK = 0
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [9*LANES-1:0]     i_word,
    input logic                   i_layout_valid,
    input fz_edit_layout_t        i_layout,
    input logic                   i_corr_valid,
    input fz_corr_t               i_corr_addend,
    input logic                   i_corr_apply,
    input logic                   i_ovr_valid,
    input logic            [79:0] i_ovr_value,
    input logic                   i_spoil,
    input logic                   i_spoil_not_ready
);

  localparam int CHECK_NO_EDIT_DELAY = 0;
  localparam int CHECK_FRAMING_KEPT = 1;
  localparam int CHECK_UNREQUESTED_KEPT = 2;
  localparam int DEPTH = SHIM_LATENCY;
  localparam int MIDDLE = LANES / 2;

  typedef struct packed {
    logic [8*LANES-1:0] data;
    logic [LANES-1:0]   ctrl;
  } word_t;

  localparam word_t IDLE_WORD = '{data: {LANES{XGMII_IDLE}}, ctrl: '1};

  word_t word_in;
  word_t word_out;

  assign word_in = i_word;

  fz_edit #(
      .LANES   (LANES),
      .USE_IPV6(USE_IPV6)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_word             (i_word),
      .o_word             (word_out),
      .i_layout_valid     (i_layout_valid),
      .i_layout           (i_layout),
      .i_corr_valid       (i_corr_valid),
      .i_corr_addend      (i_corr_addend),
      .i_corr_apply       (i_corr_apply),
      .i_ovr_valid        (i_ovr_valid),
      .i_ovr_value        (i_ovr_value),
      .i_spoil            (i_spoil),
      .i_spoil_not_ready  (i_spoil_not_ready),
      .o_no_trailer       (),
      .o_spoiled          (),
      .o_spoiled_not_ready(),
      .o_refused          ()
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // after reset the words up to the first start are taken as idle, and at 8 lanes the lanes
  // before a first start in lane 4
  logic start_low;
  logic start_high;
  logic start;
  logic skip_r;
  word_t taken;

  assign start_low = word_in.ctrl[0] && word_in.data[7:0] == XGMII_START;
  assign start_high = LANES == 8 && word_in.ctrl[MIDDLE]
      && word_in.data[8*MIDDLE+:8] == XGMII_START;
  assign start = start_low || start_high;

  always_comb begin
    taken = word_in;
    for (int lane = 0; lane < LANES; lane++) begin
      if (skip_r && !start_low && !(start_high && lane >= MIDDLE)) begin
        taken.data[8*lane+:8] = XGMII_IDLE;
        taken.ctrl[lane] = 1'b1;
      end
    end
  end

  // the words taken, a line of its own cleared by reset
  word_t [DEPTH:1] expect_r;
  logic past_rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      skip_r   <= 1'b1;
      expect_r <= {DEPTH{IDLE_WORD}};
    end else begin
      skip_r   <= skip_r && !start;
      expect_r <= {expect_r[DEPTH-1:1], taken};
    end
  end

  // a frame runs from its start to the first terminate after it; a word that ends a frame in
  // lanes 0 to 3 and starts the next in lane 4 is counted as the older frame's
  logic open_r;
  logic open_nxt;
  logic shared;
  logic [LANES-1:0] term;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      term[lane] = taken.ctrl[lane] && taken.data[8*lane+:8] == XGMII_TERM;
    end
    if (start_high) begin
      open_nxt = (term >> MIDDLE) == '0;
    end else begin
      open_nxt = (open_r || start_low) && term == '0;
    end
  end

  assign shared = start_high && !start_low && open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= open_nxt;
    end
  end

  // frames numbered at their start, and whether each has had a request so far
  // with a start in every cycle, 16 numbers outlast the line
  logic [3:0] head_r;
  logic [3:0] head;
  logic [15:0] requested_r;
  logic [15:0] requested;
  logic [DEPTH:1][3:0] frame_r;
  logic request;

  assign request = i_layout_valid || i_corr_valid || i_corr_apply || i_ovr_valid || i_spoil
      || i_spoil_not_ready;
  assign head = (i_rst_n && start) ? head_r + 4'd1 : head_r;

  always_comb begin
    for (int frame = 0; frame < 16; frame++) begin
      if (4'(frame) == head) begin
        requested[frame] = request || (requested_r[frame] && head == head_r);
      end else begin
        requested[frame] = requested_r[frame];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      requested_r <= '1;
      frame_r     <= '0;
    end else begin
      head_r      <= head;
      requested_r <= requested;
      frame_r     <= {frame_r[DEPTH-1:1], shared ? head_r : head};
    end
  end

  if (CHECK == CHECK_UNREQUESTED_KEPT) begin : g_unrequested_kept
    always_comb begin
      if (past_rst_n_r && !requested_r[frame_r[DEPTH]]) assert (word_out == expect_r[DEPTH]);
    end
  end

  if (CHECK == CHECK_NO_EDIT_DELAY) begin : g_no_edit_delay
    always_comb begin
      assume (!request);
      if (past_rst_n_r) assert (word_out == expect_r[DEPTH]);
    end
  end

  if (CHECK == CHECK_FRAMING_KEPT) begin : g_framing_kept
    always_comb begin
      if (past_rst_n_r) begin
        assert (word_out.ctrl == expect_r[DEPTH].ctrl);
        for (int lane = 0; lane < LANES; lane++) begin
          if (word_out.ctrl[lane]) assert (word_out.data[8*lane+:8] == expect_r[DEPTH].data[8*lane+:8]);
        end
      end
    end
  end

endmodule
