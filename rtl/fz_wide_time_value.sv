module fz_wide_time_value
  import fz_pkg::*;
#(
    parameter bit COUNT = 1'b0
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_replay_rst_n,
    input  logic           i_extra,
    input  logic           i_replay_extra,
    input  logic           i_take,
    input  fz_wide_value_t i_sample,
    input  logic           i_apply,
    input  logic           i_force,
    input  logic           i_replay_apply,
    output logic           o_small,
    output logic           o_big,
    output fz_wide_value_t o_lead,
    output fz_wide_value_t o_wide
);

  localparam logic [31:0] NS_WRAP = 32'd1_000_000_000;
  localparam logic [31:0] NS_TOP = COUNT ? 32'hFFFF_FFFF : NS_WRAP - 32'd1;
  // leads below 20 ns are absorbed
  localparam logic [31:0] LEAD_NS_LIMIT = NS_TOP - 32'd19;
  localparam int LEAD_NS_W = 5;
  localparam logic [LEAD_NS_W-1:0] ABSORB_NS = LEAD_NS_W'(2);
  localparam logic [15:0] TOP_P3 = COUNT ? 16'h0000 : 16'hFFFF;
  localparam logic [31:0] TOP_P2 = COUNT ? 32'h0000_FFFF : 32'hFFFF_FFFF;

  typedef struct packed {
    logic [LEAD_NS_W-1:0] ns;
    logic [31:0]          frac;
  } lead_t;

  fz_wide_value_t lead_pieces;
  fz_wide_value_t lead_x_r;
  fz_wide_value_t replay_x_r;

  fz_wide_time_acc #(
      .COUNT(COUNT)
  ) u_lead (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_extra (i_extra),
      .i_x     (lead_x_r),
      .o_pieces(lead_pieces),
      .o_value (o_lead)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  fz_wide_value_t replay_pieces;
  /* verilator lint_on UNUSEDSIGNAL */

  fz_wide_time_acc #(
      .COUNT(COUNT)
  ) u_replay (
      .i_clk   (i_clk),
      .i_rst_n (i_replay_rst_n),
      .i_extra (i_replay_extra),
      .i_x     (replay_x_r),
      .o_pieces(replay_pieces),
      .o_value (o_wide)
  );

  // jump G = sample - copy, one piece per cycle in step with the accumulator
  logic [2:0] take_d_r;
  logic [31:0] g_p0_r;
  logic [31:0] g_p1_r;
  logic [31:0] g_p2_r;
  logic [15:0] g_p3_r;
  logic borrow1_r;
  logic borrow2_r;
  logic borrow3_r;
  logic [31:0] sample_p1_wrap_r;
  logic g_p0_zero_r;
  logic ns_lead_r;
  lead_t lead_r;
  logic small_r;
  logic big_r;

  logic [32:0] g_p0_diff;
  logic [32:0] g_p1_plain;
  logic [31:0] g_p1_wrap;
  logic [32:0] g_p2_diff;
  logic [15:0] g_p3_diff;
  logic top_ones;
  logic top_sign;

  assign g_p0_diff  = {1'b0, i_sample.p0} - {1'b0, lead_pieces.p0};
  assign g_p1_plain = {1'b0, i_sample.p1} - {1'b0, lead_pieces.p1} - 33'(borrow1_r);
  assign g_p1_wrap  = sample_p1_wrap_r - lead_pieces.p1 - 32'(borrow1_r);
  assign g_p2_diff  = {1'b0, i_sample.p2} - {1'b0, lead_pieces.p2} - 33'(borrow2_r);
  assign g_p3_diff  = i_sample.p3 - lead_pieces.p3 - 16'(borrow3_r);

  always_comb begin
    if (COUNT) begin
      top_ones = g_p2_r[15:0] == 16'hFFFF;
      top_sign = g_p2_r[15];
    end else begin
      top_ones = (g_p3_diff == 16'hFFFF) && (g_p2_r == 32'hFFFF_FFFF);
      top_sign = g_p3_diff[15];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_d_r <= '0;
    end else begin
      take_d_r <= {take_d_r[1:0], i_take};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      g_p0_r           <= g_p0_diff[31:0];
      borrow1_r        <= g_p0_diff[32];
      sample_p1_wrap_r <= i_sample.p1 + NS_WRAP;
    end
    if (take_d_r[0]) begin
      if (COUNT || !g_p1_plain[32]) begin
        g_p1_r    <= g_p1_plain[31:0];
        borrow2_r <= g_p1_plain[32];
      end else begin
        g_p1_r    <= g_p1_wrap[31:0];
        borrow2_r <= 1'b1;
      end
      lead_r.frac <= 32'd0 - g_p0_r;
      g_p0_zero_r <= g_p0_r == 32'd0;
    end
    if (take_d_r[1]) begin
      g_p2_r    <= COUNT ? {16'd0, g_p2_diff[15:0]} : g_p2_diff[31:0];
      borrow3_r <= g_p2_diff[32];
      ns_lead_r <= (g_p1_r > LEAD_NS_LIMIT) || (g_p1_r == LEAD_NS_LIMIT && !g_p0_zero_r);
      // the lead's nanoseconds are those below NS_TOP, whose low bits are all ones
      lead_r.ns <= ~g_p1_r[LEAD_NS_W-1:0] + LEAD_NS_W'(g_p0_zero_r);
    end
    if (take_d_r[2]) begin
      g_p3_r  <= COUNT ? 16'd0 : g_p3_diff;
      small_r <= top_ones && ns_lead_r;
      big_r   <= top_sign && !(top_ones && ns_lead_r);
    end
  end

  assign o_small = small_r;
  assign o_big   = big_r;

  // absorb
  function automatic fz_wide_value_t absorb_step(input lead_t lead);
    fz_wide_value_t step;
    logic frac_nz;
    frac_nz = lead.frac != 32'd0;
    if (lead.ns >= ABSORB_NS) begin
      step = '{p3: TOP_P3, p2: TOP_P2, p1: NS_TOP - 32'd1, p0: 32'd0};
    end else if (lead.ns == '0 && !frac_nz) begin
      step = '0;
    end else begin
      step = '{
          p3: TOP_P3,
          p2: TOP_P2,
          p1: NS_TOP + 32'd1 - 32'(lead.ns) - 32'(frac_nz),
          p0: 32'd0 - lead.frac
      };
    end
    return step;
  endfunction

  function automatic lead_t absorb_rest(input lead_t lead);
    lead_t rest;
    if (lead.ns >= ABSORB_NS) begin
      rest = '{ns: lead.ns - ABSORB_NS, frac: lead.frac};
    end else begin
      rest = '0;
    end
    return rest;
  endfunction

  fz_wide_value_t jump;
  logic do_jump;
  logic jump_hold_r;
  lead_t pending_r;
  lead_t replay_pending_r;

  assign jump = '{p3: g_p3_r, p2: g_p2_r, p1: g_p1_r, p0: g_p0_r};
  assign do_jump = i_force || !small_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_x_r    <= '0;
      pending_r   <= '0;
      jump_hold_r <= 1'b0;
    end else if (i_apply) begin
      lead_x_r    <= do_jump ? jump : '0;
      pending_r   <= do_jump ? '0 : lead_r;
      jump_hold_r <= do_jump;
    end else begin
      lead_x_r  <= absorb_step(pending_r);
      pending_r <= absorb_rest(pending_r);
    end
  end

  // the replay repeats the lead's increments 12 cycles later, from the same held jump and lead
  always_ff @(posedge i_clk) begin
    if (!i_replay_rst_n) begin
      replay_x_r       <= '0;
      replay_pending_r <= '0;
    end else if (i_replay_apply) begin
      replay_x_r       <= jump_hold_r ? jump : '0;
      replay_pending_r <= jump_hold_r ? '0 : lead_r;
    end else begin
      replay_x_r       <= absorb_step(replay_pending_r);
      replay_pending_r <= absorb_rest(replay_pending_r);
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  let in_replay_reset = !i_replay_rst_n || !$sampled(i_replay_rst_n);
  // verilog_format: on

  a_absorb_done :
  assert property (@(posedge i_clk) disable iff (in_reset) i_take |-> pending_r == '0)
  else $error("fz_wide_time_value: absorb still running at the next sample");

  a_replay_absorb_done :
  assert property (@(posedge i_clk) disable iff (in_replay_reset) i_replay_apply |-> replay_pending_r == '0)
  else $error("fz_wide_time_value: replayed absorb still running at the next sample");

  a_take_alone :
  assert property (@(posedge i_clk) disable iff (in_reset) i_take |-> take_d_r == '0)
  else $error("fz_wide_time_value: samples closer than the compare");

  a_small_or_big :
  assert property (@(posedge i_clk) disable iff (in_reset) i_apply |-> !(small_r && big_r))
  else $error("fz_wide_time_value: lead both small and large");

  a_lead_limit :
  assert property (@(posedge i_clk) disable iff (in_reset) i_apply && small_r |-> lead_r.ns < 5'd20)
  else $error("fz_wide_time_value: absorbed lead not below 20 ns");
`endif

endmodule
