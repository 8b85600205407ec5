module fz_p2p_delay
  import fz_pkg::*;
  import fz_p2p_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // the peer enable bits alone are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             i_exchange_valid,
    input  fz_p2p_exchange_t                 i_exchange,
    output logic             [NUM_PORTS-1:0] o_link_delay_valid,
    output fz_link_delay_t   [NUM_PORTS-1:0] o_link_delay,
    output logic             [NUM_PORTS-1:0] o_link_delay_saturated,
    output fz_result_count_t [NUM_PORTS-1:0] o_link_delay_count,
    output logic             [NUM_PORTS-1:0] o_body_discard
);

  localparam logic [31:0] NS_PER_SEC_32 = 32'd1_000_000_000;

  // stage 0: operands
  logic                             s0_valid_r;
  fz_p2p_exchange_t                 s0_r;

  // stage 1: low halves, seconds low, nanoseconds
  logic                             s1_valid_r;
  fz_port_t                         s1_port_r;
  logic                             s1_two_step_r;
  logic             [         31:0] s1_span_lo_r;
  logic                             s1_span_borrow_r;
  logic             [         31:0] s1_turn_lo_r;
  logic                             s1_turn_carry_r;
  logic             [         31:0] s1_sec_lo_r;
  logic                             s1_sec_borrow_r;
  logic             [         32:0] s1_ns_diff_r;
  logic                             s1_ns_ok_r;
  logic             [         31:0] s1_t4_hi_r;
  logic             [         31:0] s1_t1_hi_r;
  logic             [         31:0] s1_resp_hi_r;
  logic             [         31:0] s1_follow_up_hi_r;
  logic             [         15:0] s1_sec3_hi_r;
  logic             [         15:0] s1_sec2_hi_r;
  logic             [         32:0] span_lo;
  logic             [         32:0] turn_lo;
  logic             [         32:0] sec_lo;
  logic             [         31:0] follow_up_lo;

  // stage 2: high halves, seconds high
  logic                             s2_valid_r;
  fz_port_t                         s2_port_r;
  logic                             s2_two_step_r;
  logic             [         31:0] s2_span_lo_r;
  logic             [         31:0] s2_span_hi_r;
  logic             [         31:0] s2_turn_lo_r;
  logic             [         31:0] s2_turn_hi_r;
  logic                             s2_sec_zero_r;
  logic                             s2_sec_one_r;
  logic             [         32:0] s2_ns_diff_r;
  logic                             s2_ns_ok_r;

  // stage 3: body turnaround, doubled delay low
  logic                             s3_valid_r;
  fz_port_t                         s3_port_r;
  logic                             s3_body_ok_r;
  logic             [         32:0] s3_body_r;
  logic             [         31:0] s3_delay_lo_r;
  logic                             s3_delay_borrow_r;
  logic             [         31:0] s3_span_hi_r;
  logic             [         31:0] s3_turn_hi_r;
  logic             [         32:0] delay_lo;
  logic             [         32:0] body;

  // stage 4: doubled delay high, body low
  logic                             s4_valid_r;
  fz_port_t                         s4_port_r;
  logic                             s4_body_ok_r;
  logic             [         31:0] s4_delay_hi_r;
  logic             [         31:1] s4_total_lo_r;
  logic                             s4_total_borrow_r;
  logic             [         31:0] s4_body_hi_r;
  // the halving drops bit 0
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [         32:0] total_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [         31:0] body_lo;

  // stage 5: body high and halving
  logic             [         31:0] total_hi;
  logic                             s5_valid_r;
  fz_port_t                         s5_port_r;
  logic                             s5_body_ok_r;
  logic signed      [         63:0] s5_mean_r;

  // stage 6: saturation
  logic                             above;
  logic                             below;
  fz_link_delay_t                   clamped;

  logic             [NUM_PORTS-1:0] link_delay_valid_r;
  fz_link_delay_t   [NUM_PORTS-1:0] link_delay_r;
  logic             [NUM_PORTS-1:0] saturated_r;
  fz_result_count_t [NUM_PORTS-1:0] result_count_r;
  logic             [NUM_PORTS-1:0] body_discard_r;

  // operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= i_exchange_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_exchange_valid) begin
      s0_r <= i_exchange;
    end
  end

  // low halves
  assign follow_up_lo = s0_r.two_step ? s0_r.follow_up_correction[31:0] : '0;
  assign span_lo = {1'b0, s0_r.t4[31:0]} - {1'b0, s0_r.t1[31:0]};
  assign turn_lo = {1'b0, s0_r.resp_correction[31:0]} + {1'b0, follow_up_lo};
  assign sec_lo = {1'b0, s0_r.t3.sec[31:0]} - {1'b0, s0_r.t2.sec[31:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      s1_port_r <= s0_r.port;
      s1_two_step_r <= s0_r.two_step;
      s1_span_lo_r <= span_lo[31:0];
      s1_span_borrow_r <= span_lo[32];
      s1_turn_lo_r <= turn_lo[31:0];
      s1_turn_carry_r <= turn_lo[32];
      s1_sec_lo_r <= sec_lo[31:0];
      s1_sec_borrow_r <= sec_lo[32];
      s1_ns_diff_r <= {1'b0, s0_r.t3.ns} - {1'b0, s0_r.t2.ns};
      s1_ns_ok_r <= (s0_r.t2.ns < NS_PER_SEC_32) && (s0_r.t3.ns < NS_PER_SEC_32);
      s1_t4_hi_r <= s0_r.t4[63:32];
      s1_t1_hi_r <= s0_r.t1[63:32];
      s1_resp_hi_r <= s0_r.resp_correction[63:32];
      s1_follow_up_hi_r <= s0_r.two_step ? s0_r.follow_up_correction[63:32] : '0;
      s1_sec3_hi_r <= s0_r.t3.sec[47:32];
      s1_sec2_hi_r <= s0_r.t2.sec[47:32];
    end
  end

  // high halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_port_r <= s1_port_r;
      s2_two_step_r <= s1_two_step_r;
      s2_span_lo_r <= s1_span_lo_r;
      s2_span_hi_r <= s1_t4_hi_r - s1_t1_hi_r - {31'd0, s1_span_borrow_r};
      s2_turn_lo_r <= s1_turn_lo_r;
      s2_turn_hi_r <= s1_resp_hi_r + s1_follow_up_hi_r + {31'd0, s1_turn_carry_r};
      s2_sec_zero_r <= (s1_sec_lo_r == 32'd0)
          && ((s1_sec3_hi_r - s1_sec2_hi_r - {15'd0, s1_sec_borrow_r}) == 16'd0);
      s2_sec_one_r <= (s1_sec_lo_r == 32'd1)
          && ((s1_sec3_hi_r - s1_sec2_hi_r - {15'd0, s1_sec_borrow_r}) == 16'd0);
      s2_ns_diff_r <= s1_ns_diff_r;
      s2_ns_ok_r <= s1_ns_ok_r;
    end
  end

  // body turnaround in nanoseconds, doubled delay low
  assign body = s2_ns_diff_r + (s2_sec_one_r ? {1'b0, NS_PER_SEC_32} : 33'd0);
  assign delay_lo = {1'b0, s2_span_lo_r} - {1'b0, s2_turn_lo_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_port_r <= s2_port_r;
      s3_body_ok_r <= !s2_two_step_r || (s2_ns_ok_r && (s2_sec_zero_r || s2_sec_one_r));
      s3_body_r <= s2_two_step_r ? body : '0;
      s3_delay_lo_r <= delay_lo[31:0];
      s3_delay_borrow_r <= delay_lo[32];
      s3_span_hi_r <= s2_span_hi_r;
      s3_turn_hi_r <= s2_turn_hi_r;
    end
  end

  // body in 2^-16 ns is the 33-bit signed difference shifted up by 16
  assign body_lo  = {s3_body_r[15:0], 16'd0};
  assign total_lo = {1'b0, s3_delay_lo_r} - {1'b0, body_lo};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_port_r <= s3_port_r;
      s4_body_ok_r <= s3_body_ok_r;
      s4_delay_hi_r <= s3_span_hi_r - s3_turn_hi_r - {31'd0, s3_delay_borrow_r};
      s4_total_lo_r <= total_lo[31:1];
      s4_total_borrow_r <= total_lo[32];
      s4_body_hi_r <= {{15{s3_body_r[32]}}, s3_body_r[32:16]};
    end
  end

  // doubled delay high, halved by an arithmetic shift
  assign total_hi = s4_delay_hi_r - s4_body_hi_r - {31'd0, s4_total_borrow_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_port_r <= s4_port_r;
      s5_body_ok_r <= s4_body_ok_r;
      s5_mean_r <= $signed({total_hi[31], total_hi, s4_total_lo_r[31:1]});
    end
  end

  // saturate at the link delay limit
  assign above = s5_mean_r > 64'(LINK_DELAY_LIMIT);
  assign below = s5_mean_r < -64'(LINK_DELAY_LIMIT);
  assign clamped = above ? LINK_DELAY_LIMIT : (below ? -LINK_DELAY_LIMIT : LINK_DELAY_W'(s5_mean_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_delay_valid_r <= '0;
      link_delay_r <= '0;
      saturated_r <= '0;
      result_count_r <= '0;
      body_discard_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        body_discard_r[port] <= 1'b0;
        if (!i_cfg.port[port].peer_enable) begin
          link_delay_valid_r[port] <= 1'b0;
          link_delay_r[port] <= '0;
          saturated_r[port] <= 1'b0;
          result_count_r[port] <= '0;
        end else if (s5_valid_r && (s5_port_r == fz_port_t'(port))) begin
          if (s5_body_ok_r) begin
            link_delay_valid_r[port] <= 1'b1;
            link_delay_r[port] <= clamped;
            saturated_r[port] <= above || below;
            result_count_r[port] <= result_count_r[port] + 1'b1;
          end else begin
            body_discard_r[port] <= 1'b1;
          end
        end
      end
    end
  end

  assign o_link_delay_valid = link_delay_valid_r;
  assign o_link_delay = link_delay_r;
  assign o_link_delay_saturated = saturated_r;
  assign o_link_delay_count = result_count_r;
  assign o_body_discard = body_discard_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (in_reset) !$isunknown(
      {i_exchange_valid, s0_valid_r, s1_valid_r, s2_valid_r, s3_valid_r, s4_valid_r, s5_valid_r}
  ))
  else $error("fz_p2p_delay: unknown stage valid");

  a_within_limit :
  assert property (@(posedge i_clk) disable iff (in_reset)
    s5_valid_r |-> ((clamped <= LINK_DELAY_LIMIT) && (clamped >= -LINK_DELAY_LIMIT)))
  else $error("fz_p2p_delay: link delay past its limit");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    a_saturated_is_valid :
    assert property (@(posedge i_clk) disable iff (in_reset)
      o_link_delay_saturated[port] |-> (o_link_delay_valid[port]
        && ((o_link_delay[port] == LINK_DELAY_LIMIT) || (o_link_delay[port] == -LINK_DELAY_LIMIT))))
    else $error("fz_p2p_delay: saturated flag without a limited link delay");

    a_discard_keeps_delay :
    assert property (@(posedge i_clk) disable iff (in_reset) o_body_discard[port] |-> $stable(
        o_link_delay[port]
    ))
    else $error("fz_p2p_delay: discarded exchange changed the link delay");

    a_valid_has_enable :
    assert property (@(posedge i_clk) disable iff (in_reset) o_link_delay_valid[port] |-> $past(
        i_cfg.port[port].peer_enable
    ))
    else $error("fz_p2p_delay: link delay valid on a disabled port");
  end
`endif

endmodule
