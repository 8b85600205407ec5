module fz_edit_formal
  import fz_pkg::*;
#(
    parameter bit USE_IPV6 = 1'b0,
    parameter int CHECK = 0
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input fz_xgmii_t              i_word,
    input logic                   i_layout_valid,
    input fz_edit_layout_t        i_layout,
    input logic                   i_corr_valid,
    input fz_corr_t               i_corr_addend,
    input logic                   i_corr_apply,
    input logic                   i_ovr_valid,
    input logic            [79:0] i_ovr_value,
    input logic                   i_spoil
);

  localparam int CHECK_NO_EDIT_DELAY = 0;
  localparam int CHECK_FRAMING_KEPT = 1;
  localparam int CHECK_UNREQUESTED_KEPT = 2;
  localparam int DEPTH = SHIM_LATENCY;

  fz_xgmii_t word_out;

  fz_edit #(
      .USE_IPV6(USE_IPV6)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_word        (i_word),
      .o_word        (word_out),
      .i_layout_valid(i_layout_valid),
      .i_layout      (i_layout),
      .i_corr_valid  (i_corr_valid),
      .i_corr_addend (i_corr_addend),
      .i_corr_apply  (i_corr_apply),
      .i_ovr_valid   (i_ovr_valid),
      .i_ovr_value   (i_ovr_value),
      .i_spoil       (i_spoil),
      .o_no_trailer  (),
      .o_spoiled     (),
      .o_refused     ()
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // after reset the words up to the first start are taken as idle
  logic start;
  logic skip_r;
  fz_xgmii_t taken;

  assign start = i_word.ctrl[0] && i_word.data[7:0] == XGMII_START;
  assign taken = (skip_r && !start) ? XGMII_IDLE_WORD : i_word;

  // the words taken, a line of its own cleared by reset
  fz_xgmii_t [DEPTH:1] expect_r;
  logic past_rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      skip_r   <= 1'b1;
      expect_r <= {DEPTH{XGMII_IDLE_WORD}};
    end else begin
      skip_r   <= skip_r && !start;
      expect_r <= {expect_r[DEPTH-1:1], taken};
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

  assign request = i_layout_valid || i_corr_valid || i_corr_apply || i_ovr_valid || i_spoil;
  assign head = (i_rst_n && start && !(skip_r && !start)) ? head_r + 4'd1 : head_r;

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
      frame_r     <= {frame_r[DEPTH-1:1], head};
    end
  end

  if (CHECK == CHECK_UNREQUESTED_KEPT) begin : g_unrequested_kept
    always_comb begin
      if (past_rst_n_r && !requested_r[frame_r[DEPTH]]) assert (word_out == expect_r[DEPTH]);
    end
  end

  if (CHECK == CHECK_NO_EDIT_DELAY) begin : g_no_edit_delay
    always_comb begin
      assume (!(i_layout_valid || i_corr_valid || i_corr_apply || i_ovr_valid || i_spoil));
      if (past_rst_n_r) assert (word_out == expect_r[DEPTH]);
    end
  end

  if (CHECK == CHECK_FRAMING_KEPT) begin : g_framing_kept
    always_comb begin
      if (past_rst_n_r) begin
        assert (word_out.ctrl == expect_r[DEPTH].ctrl);
        for (int lane = 0; lane < 4; lane++) begin
          if (word_out.ctrl[lane]) assert (word_out.data[8*lane+:8] == expect_r[DEPTH].data[8*lane+:8]);
        end
      end
    end
  end

endmodule
