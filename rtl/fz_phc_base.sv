module fz_phc_base
  import fz_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic        [30:0] i_slew_bound,
    input  logic               i_extra_next,
    input  logic               i_set,
    input  logic               i_step,
    input  logic               i_rate,
    input  logic               i_slew,
    input  fz_time_t           i_set_value,
    input  fz_stime_t          i_step_value,
    input  logic signed [31:0] i_rate_word,
    input  logic signed [63:0] i_slew_value,
    output fz_time_t           o_time,
    output fz_epoch_t          o_epoch
);

  localparam logic [31:0] NS_WRAP = 32'd1_000_000_000;
  localparam logic [31:0] NS_LAST = 32'd999_999_999;
  localparam logic [31:0] FRAC_STEP = 32'h3333_3333;
  localparam logic [31:0] NS_STEP = 32'd3;
  localparam logic [31:0] NS_STEP_LESS_WRAP = NS_STEP - NS_WRAP;
  localparam logic [31:0] NS_STEP_LESS_TWO_WRAPS = NS_STEP - NS_WRAP - NS_WRAP;
  localparam logic [31:0] NS_MINUS_WRAP = 32'd0 - NS_WRAP;
  localparam int EPOCH_HI_W = EPOCH_W - 32;

  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } floor_time_t;

  // command stage 1
  logic c1_set_r;
  logic c1_step_r;
  logic c1_rate_r;
  logic c1_slew_r;
  fz_time_t c1_set_value_r;
  fz_stime_t c1_step_value_r;
  logic signed [31:0] c1_rate_word_r;
  logic signed [63:0] c1_slew_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_set_r  <= 1'b0;
      c1_step_r <= 1'b0;
      c1_rate_r <= 1'b0;
      c1_slew_r <= 1'b0;
    end else begin
      c1_set_r  <= i_set;
      c1_step_r <= i_step;
      c1_rate_r <= i_rate;
      c1_slew_r <= i_slew;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_set_value_r  <= i_set_value;
    c1_step_value_r <= i_step_value;
    c1_rate_word_r  <= i_rate_word;
    c1_slew_value_r <= i_slew_value;
  end

  // step to floor form
  logic step_frac_nz;
  logic step_any_nz;
  logic [31:0] step_frac_neg;
  logic [29:0] step_ns_neg;
  logic [31:0] step_sec_lo_neg;
  logic [15:0] step_sec_hi_neg;
  logic step_sec_carry;
  floor_time_t step_floor;

  assign step_frac_nz = |c1_step_value_r.frac;
  assign step_any_nz = step_frac_nz | (|c1_step_value_r.ns);
  assign step_frac_neg = 32'd0 - c1_step_value_r.frac;
  assign step_ns_neg = 30'(step_frac_nz ? NS_LAST - 32'(c1_step_value_r.ns)
                                        : NS_WRAP - 32'(c1_step_value_r.ns));
  assign step_sec_lo_neg = ~c1_step_value_r.sec[31:0] + 32'(!step_any_nz);
  assign step_sec_carry = !step_any_nz && (c1_step_value_r.sec[31:0] == 32'd0);
  assign step_sec_hi_neg = ~c1_step_value_r.sec[47:32] + 16'(step_sec_carry);

  always_comb begin
    if (c1_step_value_r.neg) begin
      step_floor.frac = step_frac_neg;
      step_floor.ns   = step_any_nz ? step_ns_neg : 30'd0;
      step_floor.sec  = {step_sec_hi_neg, step_sec_lo_neg};
    end else begin
      step_floor.frac = c1_step_value_r.frac;
      step_floor.ns   = c1_step_value_r.ns;
      step_floor.sec  = c1_step_value_r.sec;
    end
  end

  // slew magnitude
  logic slew_neg;
  logic [63:0] slew_mag;

  assign slew_neg = c1_slew_value_r[63];
  assign slew_mag[31:0] = slew_neg ? 32'd0 - c1_slew_value_r[31:0] : c1_slew_value_r[31:0];
  assign slew_mag[63:32] = slew_neg ? ~c1_slew_value_r[63:32] + 32'(c1_slew_value_r[31:0] == 32'd0)
                                    : c1_slew_value_r[63:32];

  // command stage 2
  logic c2_set_r;
  logic c2_step_r;
  logic c2_rate_r;
  logic c2_slew_r;
  fz_time_t c2_set_value_r;
  floor_time_t c2_step_r_value;
  logic signed [31:0] c2_rate_word_r;
  logic [63:0] c2_slew_mag_r;
  logic c2_slew_neg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_set_r  <= 1'b0;
      c2_step_r <= 1'b0;
      c2_rate_r <= 1'b0;
      c2_slew_r <= 1'b0;
    end else begin
      c2_set_r  <= c1_set_r;
      c2_step_r <= c1_step_r;
      c2_rate_r <= c1_rate_r;
      c2_slew_r <= c1_slew_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c2_set_value_r  <= c1_set_value_r;
    c2_step_r_value <= step_floor;
    c2_rate_word_r  <= c1_rate_word_r;
    c2_slew_mag_r   <= slew_mag;
    c2_slew_neg_r   <= slew_neg;
  end

  // command stages 3 and 4
  logic c3_set_r;
  logic c3_step_r;
  logic c3_rate_r;
  logic c3_slew_r;
  fz_time_t c3_set_value_r;
  floor_time_t c3_step_value_r;
  logic signed [31:0] c3_rate_word_r;
  logic c4_set_r;
  logic c4_step_r;
  logic c4_slew_r;
  fz_time_t c4_set_value_r;
  floor_time_t c4_step_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_set_r  <= 1'b0;
      c3_step_r <= 1'b0;
      c3_rate_r <= 1'b0;
      c3_slew_r <= 1'b0;
      c4_set_r  <= 1'b0;
      c4_step_r <= 1'b0;
      c4_slew_r <= 1'b0;
    end else begin
      c3_set_r  <= c2_set_r;
      c3_step_r <= c2_step_r;
      c3_rate_r <= c2_rate_r;
      c3_slew_r <= c2_slew_r;
      c4_set_r  <= c3_set_r;
      c4_step_r <= c3_step_r;
      c4_slew_r <= c3_slew_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c3_set_value_r  <= c2_set_value_r;
    c3_step_value_r <= c2_step_r_value;
    c3_rate_word_r  <= c2_rate_word_r;
    c4_set_value_r  <= c3_set_value_r;
    c4_step_value_r <= c3_step_value_r;
  end

  // rate word
  logic signed [31:0] rate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_r <= '0;
    end else if (c3_rate_r) begin
      rate_r <= c3_rate_word_r;
    end
  end

  // slew pending amount
  // the high word takes the borrow of the low word a cycle late, so the magnitude
  // is {pending_hi_r - pending_borrow_r, pending_lo_r}
  // Below the bound the high word already counts down to zero, so it takes the same decrement on
  // both sides of the compare with the bound, which is then off the high word's input path.
  logic [31:0] pending_lo_r;
  logic [31:0] pending_hi_r;
  logic pending_borrow_r;
  logic pending_neg_r;
  logic [32:0] pending_less_bound;
  logic pending_hi_nz;
  logic pending_ge_bound;
  logic slew_consume;
  logic [30:0] slew_inc_r;
  logic slew_inc_neg_r;

  assign pending_less_bound = {1'b0, pending_lo_r} - {2'b00, i_slew_bound};
  assign pending_hi_nz = !((pending_hi_r == 32'd0) || (pending_hi_r == 32'd1 && pending_borrow_r));
  assign pending_ge_bound = pending_hi_nz || !pending_less_bound[32];
  assign slew_consume = !(c3_step_r || c3_set_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_lo_r     <= '0;
      pending_hi_r     <= '0;
      pending_borrow_r <= 1'b0;
      pending_neg_r    <= 1'b0;
    end else if (c2_slew_r) begin
      pending_lo_r     <= c2_slew_mag_r[31:0];
      pending_hi_r     <= c2_slew_mag_r[63:32];
      pending_borrow_r <= 1'b0;
      pending_neg_r    <= c2_slew_neg_r;
    end else if (c3_set_r && !c3_slew_r) begin
      pending_lo_r     <= '0;
      pending_hi_r     <= '0;
      pending_borrow_r <= 1'b0;
    end else if (slew_consume && pending_ge_bound) begin
      pending_lo_r     <= pending_less_bound[31:0];
      pending_hi_r     <= pending_hi_r - 32'(pending_borrow_r);
      pending_borrow_r <= pending_less_bound[32];
    end else if (slew_consume) begin
      pending_lo_r     <= '0;
      pending_hi_r     <= pending_hi_r - 32'(pending_borrow_r);
      pending_borrow_r <= 1'b0;
    end else begin
      pending_hi_r     <= pending_hi_r - 32'(pending_borrow_r);
      pending_borrow_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slew_inc_r     <= '0;
      slew_inc_neg_r <= 1'b0;
    end else begin
      if (!slew_consume) begin
        slew_inc_r <= '0;
      end else if (pending_ge_bound) begin
        slew_inc_r <= i_slew_bound;
      end else begin
        slew_inc_r <= pending_lo_r[30:0];
      end
      slew_inc_neg_r <= pending_neg_r;
    end
  end

  // offset increment in floor form
  logic signed [32:0] rate_plus;
  logic signed [32:0] rate_minus;
  logic signed [32:0] rate_slew;
  floor_time_t x_nxt;
  floor_time_t x_r;
  logic x_load_r;
  logic x_phase_r;
  fz_time_t x_set_value_r;

  assign rate_plus  = 33'(rate_r) + 33'(slew_inc_r);
  assign rate_minus = 33'(rate_r) - 33'(slew_inc_r);
  assign rate_slew  = slew_inc_neg_r ? rate_minus : rate_plus;

  always_comb begin
    if (c4_step_r) begin
      x_nxt = c4_step_value_r;
    end else begin
      x_nxt.frac = rate_slew[31:0];
      x_nxt.ns   = rate_slew[32] ? NS_LAST[29:0] : 30'd0;
      x_nxt.sec  = {48{rate_slew[32]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_r       <= '0;
      x_load_r  <= 1'b0;
      x_phase_r <= 1'b0;
    end else begin
      x_r       <= x_nxt;
      x_load_r  <= c4_set_r;
      x_phase_r <= c4_set_r || c4_step_r || c4_slew_r;
    end
  end

  always_ff @(posedge i_clk) begin
    x_set_value_r <= c4_set_value_r;
  end

  // add the counter increment, one piece per cycle
  logic [32:0] delta_frac_sum;
  logic [31:0] delta_frac_r;
  logic delta_carry1_r;
  logic [29:0] x_ns_d1_r;
  logic [47:0] x_sec_d1_r;
  logic [29:0] delta_ns_plain;
  logic [31:0] delta_ns_wrap;
  logic [31:0] delta_ns_wrap2;
  logic [29:0] delta_ns_r;
  logic [31:0] delta_ns_less_r;
  logic delta_carry2_r;
  logic [47:0] x_sec_d2_r;
  logic [32:0] delta_sec_lo_sum;
  logic [31:0] delta_sec_lo_r;
  logic delta_carry3_r;
  logic [15:0] x_sec_hi_d3_r;
  logic [15:0] delta_sec_hi_r;

  assign delta_frac_sum   = {1'b0, x_r.frac} + {1'b0, FRAC_STEP} + 33'(i_extra_next);
  assign delta_ns_plain   = 30'(32'(x_ns_d1_r) + NS_STEP + 32'(delta_carry1_r));
  assign delta_ns_wrap    = 32'(x_ns_d1_r) + NS_STEP_LESS_WRAP + 32'(delta_carry1_r);
  assign delta_ns_wrap2   = 32'(x_ns_d1_r) + NS_STEP_LESS_TWO_WRAPS + 32'(delta_carry1_r);
  assign delta_sec_lo_sum = {1'b0, x_sec_d2_r[31:0]} + 33'(delta_carry2_r);

  // at reset the first increment is already in flight, so the counter and the
  // time base leave reset together
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_frac_r    <= FRAC_STEP;
      delta_carry1_r  <= 1'b0;
      x_ns_d1_r       <= '0;
      x_sec_d1_r      <= '0;
      delta_ns_r      <= '0;
      delta_ns_less_r <= NS_MINUS_WRAP;
      delta_carry2_r  <= 1'b0;
      x_sec_d2_r      <= '0;
      delta_sec_lo_r  <= '0;
      delta_carry3_r  <= 1'b0;
      x_sec_hi_d3_r   <= '0;
      delta_sec_hi_r  <= '0;
    end else begin
      delta_frac_r   <= delta_frac_sum[31:0];
      delta_carry1_r <= delta_frac_sum[32];
      x_ns_d1_r      <= x_r.ns;
      x_sec_d1_r     <= x_r.sec;

      if (delta_ns_wrap[31]) begin
        delta_ns_r      <= delta_ns_plain;
        delta_ns_less_r <= delta_ns_wrap;
        delta_carry2_r  <= 1'b0;
      end else begin
        delta_ns_r      <= 30'(delta_ns_wrap);
        delta_ns_less_r <= delta_ns_wrap2;
        delta_carry2_r  <= 1'b1;
      end
      x_sec_d2_r     <= x_sec_d1_r;

      delta_sec_lo_r <= delta_sec_lo_sum[31:0];
      delta_carry3_r <= delta_sec_lo_sum[32];
      x_sec_hi_d3_r  <= x_sec_d2_r[47:32];

      delta_sec_hi_r <= x_sec_hi_d3_r + 16'(delta_carry3_r);
    end
  end

  // set-time and phase flags per piece
  logic load0_r;
  logic load1_r;
  logic load2_r;
  logic load3_r;
  logic phase0_r;
  fz_time_t load0_value_r;
  logic [29:0] load1_ns_r;
  logic [47:0] load1_sec_r;
  logic [47:0] load2_sec_r;
  logic [15:0] load3_sec_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load0_r  <= 1'b0;
      load1_r  <= 1'b0;
      load2_r  <= 1'b0;
      load3_r  <= 1'b0;
      phase0_r <= 1'b0;
    end else begin
      load0_r  <= x_load_r;
      load1_r  <= load0_r;
      load2_r  <= load1_r;
      load3_r  <= load2_r;
      phase0_r <= x_phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    load0_value_r  <= x_set_value_r;
    load1_ns_r     <= load0_value_r.ns;
    load1_sec_r    <= load0_value_r.sec;
    load2_sec_r    <= load1_sec_r;
    load3_sec_hi_r <= load2_sec_r[47:32];
  end

  // time base accumulator, each piece one cycle behind the one below
  logic [31:0] time_frac_r;
  logic time_carry1_r;
  logic [29:0] time_ns_r;
  logic time_carry2_r;
  logic [31:0] time_sec_lo_r;
  logic time_carry3_r;
  logic [15:0] time_sec_hi_r;
  // the epoch high word takes the carry a cycle late, like the time pieces
  logic [31:0] epoch_lo_r;
  logic epoch_carry_r;
  logic [EPOCH_HI_W-1:0] epoch_hi_r;
  logic [32:0] time_frac_sum;
  logic [29:0] time_ns_plain;
  logic [30:0] time_ns_wrap;
  logic [32:0] time_sec_lo_sum;

  assign time_frac_sum   = {1'b0, time_frac_r} + {1'b0, delta_frac_r};
  assign time_ns_plain   = 30'(32'(time_ns_r) + 32'(delta_ns_r) + 32'(time_carry1_r));
  assign time_ns_wrap    = 31'(32'(time_ns_r) + delta_ns_less_r + 32'(time_carry1_r));
  assign time_sec_lo_sum = {1'b0, time_sec_lo_r} + {1'b0, delta_sec_lo_r} + 33'(time_carry2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_frac_r   <= '0;
      time_carry1_r <= 1'b0;
      time_ns_r     <= '0;
      time_carry2_r <= 1'b0;
      time_sec_lo_r <= '0;
      time_carry3_r <= 1'b0;
      time_sec_hi_r <= '0;
      epoch_lo_r    <= '0;
      epoch_carry_r <= 1'b0;
      epoch_hi_r    <= '0;
    end else begin
      if (load0_r) begin
        time_frac_r   <= load0_value_r.frac;
        time_carry1_r <= 1'b0;
      end else begin
        time_frac_r   <= time_frac_sum[31:0];
        time_carry1_r <= time_frac_sum[32];
      end

      if (load1_r) begin
        time_ns_r     <= load1_ns_r;
        time_carry2_r <= 1'b0;
      end else if (time_ns_wrap[30]) begin
        time_ns_r     <= time_ns_plain;
        time_carry2_r <= 1'b0;
      end else begin
        time_ns_r     <= 30'(time_ns_wrap);
        time_carry2_r <= 1'b1;
      end

      if (load2_r) begin
        time_sec_lo_r <= load2_sec_r[31:0];
        time_carry3_r <= 1'b0;
      end else begin
        time_sec_lo_r <= time_sec_lo_sum[31:0];
        time_carry3_r <= time_sec_lo_sum[32];
      end

      if (load3_r) begin
        time_sec_hi_r <= load3_sec_hi_r;
      end else begin
        time_sec_hi_r <= time_sec_hi_r + delta_sec_hi_r + 16'(time_carry3_r);
      end

      if (phase0_r) begin
        {epoch_carry_r, epoch_lo_r} <= {1'b0, epoch_lo_r} + 33'd1;
      end else begin
        epoch_carry_r <= 1'b0;
      end
      epoch_hi_r <= epoch_hi_r + EPOCH_HI_W'(epoch_carry_r);
    end
  end

  // skew registers
  logic [2:0][31:0] frac_skew_r;
  logic [1:0][29:0] ns_skew_r;
  logic [31:0] sec_lo_skew_r;
  logic [2:0][31:0] epoch_lo_skew_r;
  logic [1:0][EPOCH_HI_W-1:0] epoch_hi_skew_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_skew_r     <= '0;
      ns_skew_r       <= '0;
      sec_lo_skew_r   <= '0;
      epoch_lo_skew_r <= '0;
      epoch_hi_skew_r <= '0;
    end else begin
      frac_skew_r     <= {frac_skew_r[1:0], time_frac_r};
      ns_skew_r       <= {ns_skew_r[0], time_ns_r};
      sec_lo_skew_r   <= time_sec_lo_r;
      epoch_lo_skew_r <= {epoch_lo_skew_r[1:0], epoch_lo_r};
      epoch_hi_skew_r <= {epoch_hi_skew_r[0], epoch_hi_r};
    end
  end

  assign o_time  = '{sec: {time_sec_hi_r, sec_lo_skew_r}, ns: ns_skew_r[1], frac: frac_skew_r[2]};
  assign o_epoch = {epoch_hi_skew_r[1], epoch_lo_skew_r[2]};

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_ns_range :
  assert property (@(posedge i_clk) disable iff (in_reset) time_ns_r < NS_WRAP[29:0])
  else $error("fz_phc_base: nanoseconds reached 10^9");

  a_delta_ns_range :
  assert property (@(posedge i_clk) disable iff (in_reset) delta_ns_r < NS_WRAP[29:0])
  else $error("fz_phc_base: increment nanoseconds reached 10^9");

  a_borrow_has_high :
  assert property (@(posedge i_clk) disable iff (in_reset) pending_borrow_r |-> pending_hi_r != 32'd0)
  else $error("fz_phc_base: slew borrow without a high word");

  a_epoch_advance :
  assert property (@(posedge i_clk) disable iff (in_reset) $past(
      i_rst_n
  ) |-> (o_epoch == $past(
      o_epoch
  )) || (o_epoch == $past(
      o_epoch
  ) + EPOCH_W'(1)))
  else $error("fz_phc_base: epoch moved by more than one");

  a_step_not_set :
  assert property (@(posedge i_clk) disable iff (in_reset) !(i_set && i_step))
  else $error("fz_phc_base: set-time and step in one command");

  a_time_ns_range :
  assert property (@(posedge i_clk) disable iff (in_reset) o_time.ns < NS_WRAP[29:0])
  else $error("fz_phc_base: output nanoseconds reached 10^9");

  // cycles since the last set-time or step, saturated
  logic [4:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_set || i_step) begin
      quiet_r <= '0;
    end else if (quiet_r != '1) begin
      quiet_r <= quiet_r + 5'd1;
    end
  end

  // a set-time or step reaches o_time within 11 cycles; the seconds wrap modulo 2^48
  a_forward :
  assert property (@(posedge i_clk) disable iff (in_reset) quiet_r >= 5'd12 |-> (o_time > $past(
      o_time
  ) || ($past(
      o_time.sec
  ) == '1 && o_time.sec == '0)))
  else $error("fz_phc_base: time base moved backward with no set-time or step pending");
`endif

endmodule
