module fz_phc
  import fz_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // only the slew bounds are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t                               i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fz_tb_cmd_t                            i_sw_cmd,
    input  fz_tb_shadow_t [NUM_DOMAINS-1:0]       i_shadow,
    input  fz_servo_cmd_t                         i_servo_cmd,
    output logic                                  o_servo_cmd_done,
    output logic                                  o_servo_cmd_dropped,
    output logic          [NUM_DOMAINS-1:0]       o_phase_change,
    output logic          [NUM_DOMAINS-1:0]       o_sw_slew_done,
    output logic          [NUM_DOMAINS-1:0][63:0] o_sw_slew_amount,
    output fz_time_bus_t                          o_time_bus,
    output fz_snapshot_t                          o_snapshot
);

  localparam logic [31:0] NS_WRAP = 32'd1_000_000_000;
  localparam logic [31:0] FRAC_STEP = 32'h3333_3333;
  localparam logic [31:0] NS_STEP = 32'd3;
  localparam logic [31:0] NS_STEP_LESS_WRAP = NS_STEP - NS_WRAP;
  localparam int PHASES = 5;
  localparam logic [2:0] LAST_PHASE = 3'(PHASES - 1);

  // command selection
  logic [NUM_DOMAINS-1:0] sw_any;
  logic [NUM_DOMAINS-1:0] servo_hit;
  logic [NUM_DOMAINS-1:0] use_servo;
  logic [NUM_DOMAINS-1:0] cmd_set;
  logic [NUM_DOMAINS-1:0] cmd_step;
  logic [NUM_DOMAINS-1:0] cmd_rate;
  logic [NUM_DOMAINS-1:0] cmd_slew;
  fz_stime_t [NUM_DOMAINS-1:0] cmd_step_value;
  logic signed [NUM_DOMAINS-1:0][31:0] cmd_rate_word;
  logic signed [NUM_DOMAINS-1:0][63:0] cmd_slew_value;
  logic servo_dropped;

  always_comb begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      sw_any[tb] = i_sw_cmd.set_time[tb] | i_sw_cmd.step[tb] | i_sw_cmd.rate[tb] | i_sw_cmd.slew[tb];
      servo_hit[tb] = i_servo_cmd.valid && (i_servo_cmd.tb == TB_W'(tb));
      use_servo[tb] = servo_hit[tb] && !sw_any[tb];

      cmd_step_value[tb] = use_servo[tb] ? i_servo_cmd.step_value : i_shadow[tb].step_value;
      cmd_rate_word[tb] = use_servo[tb] ? i_servo_cmd.rate_word : i_shadow[tb].rate_word;
      cmd_slew_value[tb] = use_servo[tb] ? i_servo_cmd.slew_value : i_shadow[tb].slew_value;

      cmd_set[tb] = i_sw_cmd.set_time[tb] && (32'(i_shadow[tb].set_value.ns) < NS_WRAP);
      cmd_step[tb] = (use_servo[tb] ? i_servo_cmd.step : i_sw_cmd.step[tb] && !i_sw_cmd.set_time[tb])
                     && (32'(cmd_step_value[tb].ns) < NS_WRAP);
      cmd_rate[tb] = use_servo[tb] ? i_servo_cmd.rate : i_sw_cmd.rate[tb];
      cmd_slew[tb] = use_servo[tb] ? i_servo_cmd.slew : i_sw_cmd.slew[tb];
    end
  end

  assign servo_dropped = i_servo_cmd.valid && sw_any[i_servo_cmd.tb];

  // software slews are answered as done in the next cycle too, with their amount for the servo's
  // slew guard
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sw_slew_done <= '0;
    end else begin
      o_sw_slew_done <= i_sw_cmd.slew;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      if (i_sw_cmd.slew[tb]) begin
        o_sw_slew_amount[tb] <= i_shadow[tb].slew_value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_servo_cmd_done    <= 1'b0;
      o_servo_cmd_dropped <= 1'b0;
      o_phase_change      <= '0;
    end else begin
      o_servo_cmd_done    <= i_servo_cmd.valid && !servo_dropped;
      o_servo_cmd_dropped <= servo_dropped;
      o_phase_change      <= cmd_set | cmd_step | cmd_slew;
    end
  end

  // counter phase, five cycles make 16 ns
  logic [2:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (phase_r == LAST_PHASE) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 3'd1;
    end
  end

  // free-running counter and count, each piece one cycle behind the one below
  logic run_r;
  logic [31:0] free_frac_r;
  logic free_carry1_r;
  logic [29:0] free_ns_r;
  logic free_carry2_r;
  logic [31:0] free_sec_lo_r;
  logic free_carry3_r;
  logic [15:0] free_sec_hi_r;
  logic [31:0] count_ns_lo_r;
  logic count_carry_r;
  logic [15:0] count_ns_hi_r;
  logic [32:0] free_frac_sum;
  logic [31:0] ns_step;
  logic [29:0] free_ns_plain;
  logic [30:0] free_ns_wrap;
  logic [32:0] free_sec_lo_sum;
  logic [32:0] count_ns_lo_sum;

  assign free_frac_sum = {1'b0, free_frac_r} + {1'b0, FRAC_STEP} + 33'(phase_r == LAST_PHASE);
  assign ns_step = run_r ? NS_STEP : 32'd0;
  assign free_ns_plain = 30'(32'(free_ns_r) + ns_step + 32'(free_carry1_r));
  assign free_ns_wrap = 31'(32'(free_ns_r) + (run_r ? NS_STEP_LESS_WRAP : 32'd0 - NS_WRAP) + 32'(free_carry1_r));
  assign free_sec_lo_sum = {1'b0, free_sec_lo_r} + 33'(free_carry2_r);
  assign count_ns_lo_sum = {1'b0, count_ns_lo_r} + {1'b0, ns_step} + 33'(free_carry1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r         <= 1'b0;
      free_frac_r   <= '0;
      free_carry1_r <= 1'b0;
      free_ns_r     <= '0;
      free_carry2_r <= 1'b0;
      free_sec_lo_r <= '0;
      free_carry3_r <= 1'b0;
      free_sec_hi_r <= '0;
      count_ns_lo_r <= '0;
      count_carry_r <= 1'b0;
      count_ns_hi_r <= '0;
    end else begin
      run_r         <= 1'b1;
      free_frac_r   <= free_frac_sum[31:0];
      free_carry1_r <= free_frac_sum[32];

      if (free_ns_wrap[30]) begin
        free_ns_r     <= free_ns_plain;
        free_carry2_r <= 1'b0;
      end else begin
        free_ns_r     <= 30'(free_ns_wrap);
        free_carry2_r <= 1'b1;
      end

      free_sec_lo_r <= free_sec_lo_sum[31:0];
      free_carry3_r <= free_sec_lo_sum[32];
      free_sec_hi_r <= free_sec_hi_r + 16'(free_carry3_r);

      count_ns_lo_r <= count_ns_lo_sum[31:0];
      count_carry_r <= count_ns_lo_sum[32];
      count_ns_hi_r <= count_ns_hi_r + 16'(count_carry_r);
    end
  end

  // skew registers
  logic [2:0][31:0] frac_skew_r;
  logic [1:0][29:0] free_ns_skew_r;
  logic [31:0] free_sec_lo_skew_r;
  logic [1:0][31:0] count_ns_lo_skew_r;
  logic [15:0] count_ns_hi_skew_r;
  fz_time_t free_time;
  fz_count_t count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_skew_r        <= '0;
      free_ns_skew_r     <= '0;
      free_sec_lo_skew_r <= '0;
      count_ns_lo_skew_r <= '0;
      count_ns_hi_skew_r <= '0;
    end else begin
      frac_skew_r        <= {frac_skew_r[1:0], free_frac_r};
      free_ns_skew_r     <= {free_ns_skew_r[0], free_ns_r};
      free_sec_lo_skew_r <= free_sec_lo_r;
      count_ns_lo_skew_r <= {count_ns_lo_skew_r[0], count_ns_lo_r};
      count_ns_hi_skew_r <= count_ns_hi_r;
    end
  end

  assign free_time = '{
          sec: {free_sec_hi_r, free_sec_lo_skew_r},
          ns: free_ns_skew_r[1],
          frac: frac_skew_r[2]
      };
  assign count = '{ns: {count_ns_hi_skew_r, count_ns_lo_skew_r[1]}, frac: frac_skew_r[2]};

  // domain time bases
  fz_time_t  [NUM_DOMAINS-1:0] dom_time;
  fz_epoch_t [NUM_DOMAINS-1:0] dom_epoch;

  for (genvar tb = 0; tb < NUM_DOMAINS; tb++) begin : g_base
    fz_phc_base u_base (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_slew_bound(i_cfg.tb[tb].slew_bound),
        .i_extra_next(phase_r == 3'(PHASES - 2)),
        .i_set       (cmd_set[tb]),
        .i_step      (cmd_step[tb]),
        .i_rate      (cmd_rate[tb]),
        .i_slew      (cmd_slew[tb]),
        .i_set_value (i_shadow[tb].set_value),
        .i_step_value(cmd_step_value[tb]),
        .i_rate_word (cmd_rate_word[tb]),
        .i_slew_value(cmd_slew_value[tb]),
        .o_time      (dom_time[tb]),
        .o_epoch     (dom_epoch[tb])
    );
  end

  // time bus and snapshot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_time_bus <= '0;
      o_snapshot <= '0;
    end else begin
      o_time_bus <= '{free_time: free_time, count: count, dom: dom_time, epoch: dom_epoch};
      if (i_sw_cmd.snapshot) begin
        o_snapshot <= '{
            free_time: o_time_bus.free_time,
            count: o_time_bus.count,
            dom: o_time_bus.dom
        };
      end
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_done_or_dropped :
  assert property (@(posedge i_clk) disable iff (in_reset) !(o_servo_cmd_done && o_servo_cmd_dropped))
  else $error("fz_phc: servo command both done and dropped");

  a_servo_answered :
  assert property (@(posedge i_clk) disable iff (in_reset)
                   i_servo_cmd.valid |=> (o_servo_cmd_done || o_servo_cmd_dropped))
  else $error("fz_phc: servo command not answered");

  a_free_ns_range :
  assert property (@(posedge i_clk) disable iff (in_reset) 32'(o_time_bus.free_time.ns) < NS_WRAP)
  else $error("fz_phc: free-running nanoseconds reached 10^9");

  for (genvar tb = 0; tb < NUM_DOMAINS; tb++) begin : g_check
    a_dom_ns_range :
    assert property (@(posedge i_clk) disable iff (in_reset) 32'(o_time_bus.dom[tb].ns) < NS_WRAP)
    else $error("fz_phc: domain nanoseconds reached 10^9");
  end
`endif

endmodule
