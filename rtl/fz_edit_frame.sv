module fz_edit_frame
  import fz_pkg::*;
#(
    parameter int LANES = 4,
    parameter bit USE_IPV6 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // requests
    input logic                   i_clear,
    input logic                   i_layout_valid,
    input fz_edit_layout_t        i_layout,
    input logic                   i_corr_valid,
    input fz_corr_t               i_corr_addend,
    input logic                   i_corr_apply,
    input logic                   i_ovr_valid,
    input logic            [79:0] i_ovr_value,
    input logic                   i_spoil,
    input logic                   i_spoil_not_ready,

    // arriving bytes of this frame
    input logic                i_capture,
    input logic [EDIT_OFF_W:0] i_capture_offset,
    input logic [ 8*LANES-1:0] i_capture_data,
    input logic                i_capture_end,
    input logic [EDIT_OFF_W:0] i_capture_end_offset,

    // edits
    output logic                   o_layout_valid,
    output fz_edit_layout_t        o_layout,
    output logic                   o_corr_write,
    output fz_corr_t               o_corr,
    output logic                   o_ovr_write,
    output logic            [79:0] o_ovr,
    output logic                   o_csum_write,
    output logic            [15:0] o_csum,
    output logic                   o_trailer_write,
    output logic            [15:0] o_trailer,
    output logic                   o_no_trailer,
    output logic                   o_spoil,
    output logic                   o_spoil_not_ready
);

  localparam int CORR_BYTES = 8;
  localparam int CSUM_BYTES = 2;
  localparam int OVR_WORDS = EDIT_OVR_BYTES / 2;
  localparam int FCS_BYTES = 4;
  localparam int OFFSET_W = EDIT_OFF_W + 1;
  localparam bit LATE_CARRY = LANES == 8;
  localparam bit CAPTURE_REGISTERED = LANES == 8;

  function automatic logic [15:0] swap16(input logic [15:0] value);
    return {value[7:0], value[15:8]};
  endfunction

  // requests
  fz_edit_layout_t        layout_r;
  fz_edit_layout_t        layout_nxt;
  logic                   layout_valid_r;
  logic                   layout_valid_nxt;
  fz_corr_t               addend_r;
  fz_corr_t               addend_nxt;
  logic                   apply_r;
  logic                   apply_nxt;
  logic                   ovr_r;
  logic                   ovr_nxt;
  logic            [79:0] ovr_value_r;
  logic            [79:0] ovr_value_nxt;
  logic                   spoil_r;
  logic                   spoil_nxt;
  logic                   not_ready_r;
  logic                   not_ready_nxt;

  always_comb begin
    layout_nxt = layout_r;
    if (i_layout_valid) begin
      layout_nxt = i_layout;
    end else if (i_clear) begin
      layout_nxt = '0;
    end
    layout_valid_nxt = i_layout_valid | (layout_valid_r & ~i_clear);
    apply_nxt = i_corr_apply | (apply_r & ~i_clear);
    ovr_nxt = i_ovr_valid | (ovr_r & ~i_clear);
    spoil_nxt = i_spoil | (spoil_r & ~i_clear);
    not_ready_nxt = i_spoil_not_ready | (not_ready_r & ~i_clear);
    addend_nxt = i_corr_valid ? i_corr_addend : addend_r;
    ovr_value_nxt = i_ovr_valid ? i_ovr_value : ovr_value_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layout_r       <= '0;
      layout_valid_r <= 1'b0;
      apply_r        <= 1'b0;
      ovr_r          <= 1'b0;
      spoil_r        <= 1'b0;
      not_ready_r    <= 1'b0;
    end else begin
      layout_r       <= layout_nxt;
      layout_valid_r <= layout_valid_nxt;
      apply_r        <= apply_nxt;
      ovr_r          <= ovr_nxt;
      spoil_r        <= spoil_nxt;
      not_ready_r    <= not_ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    addend_r    <= addend_nxt;
    ovr_value_r <= ovr_value_nxt;
  end

  // old field values
  logic [CORR_BYTES-1:0][7:0] old_corr_r;
  logic [CORR_BYTES-1:0][7:0] old_corr_nxt;
  logic [CSUM_BYTES-1:0][7:0] old_csum_r;
  logic [CSUM_BYTES-1:0][7:0] old_csum_nxt;

  // lane 0 placed against each field once, so that every lane compares with constants alone
  logic [OFFSET_W-1:0] corr_base;
  logic [OFFSET_W-1:0] csum_base;

  assign corr_base = i_capture_offset - OFFSET_W'(layout_r.corr_off);
  assign csum_base = i_capture_offset - OFFSET_W'(layout_r.csum_off);

  always_comb begin
    old_corr_nxt = old_corr_r;
    old_csum_nxt = old_csum_r;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 0; i < CORR_BYTES; i++) begin
        if (i_capture && corr_base == OFFSET_W'(i - lane)) begin
          old_corr_nxt[CORR_BYTES-1-i] = i_capture_data[8*lane+:8];
        end
      end
      for (int i = 0; i < CSUM_BYTES; i++) begin
        if (i_capture && csum_base == OFFSET_W'(i - lane)) begin
          old_csum_nxt[CSUM_BYTES-1-i] = i_capture_data[8*lane+:8];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    old_corr_r <= old_corr_nxt;
    old_csum_r <= old_csum_nxt;
  end

  // fields that the frame's data bytes end before
  logic corr_cut_r;
  logic ovr_cut_r;
  logic trailer_cut_r;

  function automatic logic cut(input fz_edit_off_t offset, input int length,
                               input logic [EDIT_OFF_W:0] end_offset);
    return OFFSET_W'(offset) + OFFSET_W'(length + FCS_BYTES) > end_offset;
  endfunction

  logic corr_cut_nxt;
  logic ovr_cut_nxt;
  logic trailer_cut_nxt;

  always_comb begin
    corr_cut_nxt    = corr_cut_r;
    ovr_cut_nxt     = ovr_cut_r;
    trailer_cut_nxt = trailer_cut_r;
    if (i_clear) begin
      corr_cut_nxt    = 1'b0;
      ovr_cut_nxt     = 1'b0;
      trailer_cut_nxt = 1'b0;
    end else if (i_capture && i_capture_end) begin
      corr_cut_nxt    = cut(layout_r.corr_off, CORR_BYTES, i_capture_end_offset);
      ovr_cut_nxt     = cut(layout_r.ovr_off, EDIT_OVR_BYTES, i_capture_end_offset);
      trailer_cut_nxt = cut(layout_r.trailer_off, CSUM_BYTES, i_capture_end_offset);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_cut_r    <= 1'b0;
      ovr_cut_r     <= 1'b0;
      trailer_cut_r <= 1'b0;
    end else begin
      corr_cut_r    <= corr_cut_nxt;
      ovr_cut_r     <= ovr_cut_nxt;
      trailer_cut_r <= trailer_cut_nxt;
    end
  end

  // correction add, low then high half
  logic [32:0] corr_low_nxt;
  logic [32:0] corr_high_nxt;
  logic        low_carry_r;
  logic        carry_r;

  assign corr_low_nxt  = {1'b0, old_corr_r[3:0]} + {1'b0, addend_r[31:0]};
  assign corr_high_nxt = {1'b0, old_corr_r[7:4]} + {1'b0, addend_r[63:32]} + 33'(low_carry_r);

  always_ff @(posedge i_clk) begin
    low_carry_r <= corr_low_nxt[32];
    carry_r     <= corr_high_nxt[32];
  end

  // addend modulo 65535, before and after the carry_r
  logic [18:0] csum_sum_r;
  logic [18:0] csum_sum_less_r;
  logic [16:0] csum_fold_r;
  logic [16:0] csum_fold_less_r;
  logic [15:0] csum_residue_r;
  logic [15:0] csum_residue_less_r;
  logic [15:0] csum_select;
  logic [15:0] csum_new_nxt;
  logic [15:0] csum_inverse;

  assign csum_inverse = ~old_csum_r;

  always_ff @(posedge i_clk) begin
    csum_sum_r <= 19'(csum_inverse) + 19'(addend_r[63:48]) + 19'(addend_r[47:32])
        + 19'(addend_r[31:16]) + 19'(addend_r[15:0]);
    csum_sum_less_r <= 19'(csum_inverse) + 19'(addend_r[63:48]) + 19'(addend_r[47:32])
        + 19'(addend_r[31:16]) + 19'(addend_r[15:0]) + 19'(16'hFFFE);
    csum_fold_r <= 17'(csum_sum_r[15:0]) + 17'(csum_sum_r[18:16]);
    csum_fold_less_r <= 17'(csum_sum_less_r[15:0]) + 17'(csum_sum_less_r[18:16]);
    csum_residue_r <= csum_fold_r[15:0] + 16'(csum_fold_r[16]);
    csum_residue_less_r <= csum_fold_less_r[15:0] + 16'(csum_fold_less_r[16]);
  end

  assign csum_select = carry_r ? csum_residue_less_r : csum_residue_r;
  assign csum_new_nxt = (csum_select == 16'h0000 || csum_select == 16'hFFFF) ? 16'hFFFF
                                                                             : ~csum_select;

  // trailer
  logic [15:0] trailer_new_nxt;

  if (USE_IPV6) begin : g_trailer
    logic [EDIT_OVR_BYTES-1:0][7:0] old_ovr_r;
    logic [    CSUM_BYTES-1:0][7:0] old_trailer_r;
    logic [              19:0]      ts_sum_r;
    logic [              18:0]      corr_sum_r;
    logic [              18:0]      corr_sum_less_r;
    logic [              20:0]      delta_sum_r;
    logic [              20:0]      delta_sum_less_r;
    logic [              20:0]      delta_pick;
    logic [              16:0]      delta_fold_r;
    logic [              15:0]      delta_r;
    logic [              15:0]      delta_aligned;
    logic [              15:0]      delta_inverse;
    logic                           delta_zero_r;
    logic [              16:0]      trailer_sum_r;
    logic                           apply;
    logic [      OFFSET_W-1:0]      ovr_base;
    logic [      OFFSET_W-1:0]      trailer_base;

    assign apply = apply_r && layout_valid_r && !corr_cut_r;
    assign ovr_base = i_capture_offset - OFFSET_W'(layout_r.ovr_off);
    assign trailer_base = i_capture_offset - OFFSET_W'(layout_r.trailer_off);

    always_ff @(posedge i_clk) begin
      if (i_capture) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int i = 0; i < EDIT_OVR_BYTES; i++) begin
            if (ovr_base == OFFSET_W'(i - lane)) begin
              old_ovr_r[EDIT_OVR_BYTES-1-i] <= i_capture_data[8*lane+:8];
            end
          end
          for (int i = 0; i < CSUM_BYTES; i++) begin
            if (trailer_base == OFFSET_W'(i - lane)) begin
              old_trailer_r[CSUM_BYTES-1-i] <= i_capture_data[8*lane+:8];
            end
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      logic [19:0] sum;
      sum = '0;
      for (int i = 0; i < OVR_WORDS; i++) begin
        logic [15:0] old_inverse;
        old_inverse = ~{old_ovr_r[2*i+1], old_ovr_r[2*i]};
        sum = sum + 20'(ovr_value_r[16*i+:16]) + 20'(old_inverse);
      end
      ts_sum_r <= sum;
      corr_sum_r <= apply ? 19'(addend_r[63:48]) + 19'(addend_r[47:32]) + 19'(addend_r[31:16])
          + 19'(addend_r[15:0]) + (carry_r && !LATE_CARRY ? 19'(16'hFFFE) : 19'd0) : 19'd0;
      corr_sum_less_r <= apply ? 19'(addend_r[63:48]) + 19'(addend_r[47:32])
          + 19'(addend_r[31:16]) + 19'(addend_r[15:0]) + 19'(16'hFFFE) : 19'd0;
      delta_sum_r <= 21'(ts_sum_r) + 21'(corr_sum_r);
      delta_sum_less_r <= 21'(ts_sum_r) + 21'(corr_sum_less_r);
      delta_fold_r <= 17'(delta_pick[15:0]) + 17'(delta_pick[20:16]);
      delta_r <= delta_fold_r[15:0] + 16'(delta_fold_r[16]);
    end

    // at 8 lanes the carry, two cycles behind the addend, picks one of two sums at the fold, so
    // that the trailer needs the addend no earlier than the timestamp
    assign delta_pick = LATE_CARRY && carry_r ? delta_sum_less_r : delta_sum_r;

    assign delta_aligned = layout_r.trailer_off[0] ? swap16(delta_r) : delta_r;
    assign delta_inverse = ~delta_aligned;

    always_ff @(posedge i_clk) begin
      delta_zero_r  <= delta_aligned == 16'h0000 || delta_aligned == 16'hFFFF;
      trailer_sum_r <= 17'(old_trailer_r) + 17'(delta_inverse);
    end

    assign trailer_new_nxt = delta_zero_r ? old_trailer_r
                                          : trailer_sum_r[15:0] + 16'(trailer_sum_r[16]);
  end else begin : g_no_trailer
    assign trailer_new_nxt = '0;
  end


  // edits as they stand in the next cycle, only once the layout is known and inside the data bytes
  logic next_ipv4;
  logic next_ipv6;
  logic next_apply;
  logic next_ovr_request;
  logic next_ovr;
  logic corr_cut;
  logic ovr_cut;
  logic trailer_cut;
  logic [CSUM_BYTES-1:0][7:0] csum_arrived;

  // at 8 lanes the select stage takes what the capture stage found from registers, off the path
  // from the capture stage; the checksum and a field that the frame end cuts are captured at least
  // five cycles before they reach the select stage
  assign corr_cut = CAPTURE_REGISTERED ? corr_cut_r : corr_cut_nxt;
  assign ovr_cut = CAPTURE_REGISTERED ? ovr_cut_r : ovr_cut_nxt;
  assign trailer_cut = CAPTURE_REGISTERED ? trailer_cut_r : trailer_cut_nxt;
  assign csum_arrived = CAPTURE_REGISTERED ? old_csum_r : old_csum_nxt;

  assign next_ipv4 = layout_nxt.csum == CSUM_IPV4;
  assign next_ipv6 = USE_IPV6 && layout_nxt.csum == CSUM_IPV6;
  assign next_apply = apply_nxt && layout_valid_nxt && !corr_cut;
  assign next_ovr_request = ovr_nxt && layout_valid_nxt;
  assign next_ovr = next_ovr_request && !ovr_cut;

  assign o_layout_valid = layout_valid_r;
  assign o_layout = layout_r;
  assign o_corr_write = next_apply;
  assign o_corr = {corr_high_nxt[31:0], corr_low_nxt[31:0]};
  assign o_ovr_write = next_ovr;
  assign o_ovr = ovr_value_nxt;
  assign o_csum_write = (next_ipv4 && next_ovr_request) || (next_ipv4 && next_apply && csum_arrived != '0)
      || (next_ipv6 && next_apply && !next_ovr_request);
  assign o_csum = (next_ipv4 && next_ovr_request) ? 16'h0000 : csum_new_nxt;
  assign o_trailer_write = next_ipv6 && next_ovr && layout_nxt.trailer && !trailer_cut;
  assign o_trailer = trailer_new_nxt;
  assign o_no_trailer = next_ipv6 && next_ovr_request && !layout_nxt.trailer;
  assign o_spoil = spoil_nxt || not_ready_nxt;
  assign o_spoil_not_ready = not_ready_nxt;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_even_offsets :
  assert property (@(posedge i_clk) disable iff (in_reset)
    i_layout_valid |-> !i_layout.corr_off[0] && !i_layout.ovr_off[0] && !i_layout.csum_off[0]);
  a_no_ipv6_layout :
  assert property (@(posedge i_clk) disable iff (in_reset)
    i_layout_valid && !USE_IPV6 |-> i_layout.csum != CSUM_IPV6);
`endif

endmodule
