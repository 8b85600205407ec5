module fz_wide_time
  import fz_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  fz_time_bus_t i_time_bus,
    input  logic         i_wide_clk,
    input  logic         i_wide_rst_n,
    output fz_time_bus_t o_time_bus,
    output fz_time_bus_t o_lead_bus,
    output logic         o_ready,
    output logic         o_sample,
    output logic         o_reload,
    output logic         o_absorb,
    output logic         o_stale
);

  localparam int NUM_VALUES = 2 + NUM_DOMAINS;
  localparam int VALUE_FREE = 0;
  localparam int VALUE_COUNT = 1;
  localparam int VALUE_DOM = 2;
  localparam logic [31:0] NS_WRAP = 32'd1_000_000_000;
  // mean delay from the sampled core cycle to the wide bus, less 0.4 ns to centre the error
  localparam logic [31:0] DELAY_NS = 32'd54;
  localparam logic [31:0] DELAY_NS_LESS_WRAP = DELAY_NS - NS_WRAP;
  localparam int PERIOD_W = $clog2(WIDE_SAMPLE_PERIOD);
  localparam logic [PERIOD_W-1:0] SAMPLE_PHASE = PERIOD_W'(WIDE_SAMPLE_PERIOD - 1);
  localparam int PHASES = 25;
  localparam int LEAD_CYCLES = 12;
  // cycles from the take to the lead bus and to the wide bus
  localparam int APPLY_CYCLE = 4;
  localparam int LEAD_CYCLE = 11;
  localparam int WIDE_CYCLE = LEAD_CYCLE + LEAD_CYCLES;
  localparam int PIPE_W = WIDE_CYCLE;

  function automatic fz_wide_value_t time_pieces(input fz_time_t value);
    return '{p3: value.sec[47:32], p2: value.sec[31:0], p1: {2'b00, value.ns}, p0: value.frac};
  endfunction

  function automatic fz_wide_value_t count_pieces(input fz_count_t value);
    return '{p3: 16'd0, p2: {16'd0, value.ns[47:32]}, p1: value.ns[31:0], p0: value.frac};
  endfunction

  // the pieces above a value's width are zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fz_time_t pieces_time(input fz_wide_value_t value);
    return '{sec: {value.p3, value.p2}, ns: value.p1[29:0], frac: value.p0};
  endfunction

  function automatic fz_count_t pieces_count(input fz_wide_value_t value);
    return '{ns: {value.p2[15:0], value.p1}, frac: value.p0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // core side: sample counter and held value
  logic [PERIOD_W-1:0] sample_phase_r;
  logic [1:0] stage_r;
  logic core_ready_r;
  logic core_first_r;
  logic flag_r;
  logic hold_valid_r;
  logic hold_reload_r;
  fz_wide_value_t [NUM_VALUES-1:0] hold_r;
  fz_epoch_t [NUM_DOMAINS-1:0] hold_epoch_r;
  fz_wide_value_t [NUM_VALUES-1:0] bus_pieces;
  logic [NUM_VALUES-1:0] hold_carry1_r;
  logic [NUM_VALUES-1:0] hold_carry2_r;
  logic [NUM_VALUES-1:0][31:0] high_p2_r;
  logic [NUM_VALUES-1:0][15:0] high_p3_d1_r;
  logic [NUM_VALUES-1:0][15:0] high_p3_d2_r;
  logic sample_now;

  assign sample_now = sample_phase_r == SAMPLE_PHASE;

  always_comb begin
    bus_pieces[VALUE_FREE]  = time_pieces(i_time_bus.free_time);
    bus_pieces[VALUE_COUNT] = count_pieces(i_time_bus.count);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      bus_pieces[VALUE_DOM+tb] = time_pieces(i_time_bus.dom[tb]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_phase_r <= '0;
      stage_r        <= '0;
      core_ready_r   <= 1'b0;
      core_first_r   <= 1'b1;
      flag_r         <= 1'b0;
      hold_valid_r   <= 1'b0;
      hold_reload_r  <= 1'b0;
    end else begin
      sample_phase_r <= sample_phase_r + 1'b1;
      stage_r        <= {stage_r[0], sample_now};
      if (sample_now) begin
        core_ready_r <= 1'b1;
      end
      if (stage_r[1]) begin
        flag_r        <= !flag_r;
        hold_valid_r  <= 1'b1;
        hold_reload_r <= core_first_r;
        core_first_r  <= 1'b0;
      end
    end
  end

  // K is whole nanoseconds, so the fractions pass unchanged and the add starts at ns
  logic [NUM_VALUES-1:0][31:0] ns_plain;
  logic [NUM_VALUES-1:0][31:0] ns_wrap;
  logic [NUM_VALUES-1:0][32:0] ns_count_sum;
  logic [NUM_VALUES-1:0][32:0] p2_sum;

  always_comb begin
    for (int v = 0; v < NUM_VALUES; v++) begin
      ns_plain[v]     = bus_pieces[v].p1 + DELAY_NS;
      ns_wrap[v]      = bus_pieces[v].p1 + DELAY_NS_LESS_WRAP;
      ns_count_sum[v] = {1'b0, bus_pieces[v].p1} + {1'b0, DELAY_NS};
      p2_sum[v]       = {1'b0, high_p2_r[v]} + 33'(hold_carry1_r[v]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_now) begin
      hold_epoch_r <= i_time_bus.epoch;
      for (int v = 0; v < NUM_VALUES; v++) begin
        hold_r[v].p0 <= bus_pieces[v].p0;
        if (v == VALUE_COUNT) begin
          hold_r[v].p1     <= ns_count_sum[v][31:0];
          hold_carry1_r[v] <= ns_count_sum[v][32];
        end else if (ns_wrap[v][31]) begin
          hold_r[v].p1     <= ns_plain[v];
          hold_carry1_r[v] <= 1'b0;
        end else begin
          hold_r[v].p1     <= ns_wrap[v];
          hold_carry1_r[v] <= 1'b1;
        end
        high_p2_r[v]    <= bus_pieces[v].p2;
        high_p3_d1_r[v] <= bus_pieces[v].p3;
      end
    end
    if (stage_r[0]) begin
      for (int v = 0; v < NUM_VALUES; v++) begin
        hold_r[v].p2     <= (v == VALUE_COUNT) ? {16'd0, p2_sum[v][15:0]} : p2_sum[v][31:0];
        hold_carry2_r[v] <= p2_sum[v][32];
        high_p3_d2_r[v]  <= high_p3_d1_r[v];
      end
    end
    if (stage_r[1]) begin
      for (int v = 0; v < NUM_VALUES; v++) begin
        hold_r[v].p3 <= (v == VALUE_COUNT) ? 16'd0 : high_p3_d2_r[v] + 16'(hold_carry2_r[v]);
      end
    end
  end

  // wide side: flag and ready level
  logic flag_sync;
  logic ready_sync;
  logic flag_prev_r;
  logic ready_prev_r;
  logic [1:0] settle_r;
  logic wide_first_r;
  logic take;

  fz_sync u_flag_sync (
      .i_clk  (i_wide_clk),
      .i_rst_n(i_wide_rst_n),
      .i_async(flag_r),
      .o_sync (flag_sync)
  );

  fz_sync u_ready_sync (
      .i_clk  (i_wide_clk),
      .i_rst_n(i_wide_rst_n),
      .i_async(core_ready_r),
      .o_sync (ready_sync)
  );

  // nothing is taken in cycles 0 to 2 after a wide reset, while the synchronizer refills, so the
  // edge detector starts from the synchronized flag and a toggle from before the reset is not taken.
  assign take = (settle_r == 2'd3) && (flag_sync != flag_prev_r) && hold_valid_r;

  always_ff @(posedge i_wide_clk) begin
    if (!i_wide_rst_n) begin
      flag_prev_r  <= 1'b0;
      ready_prev_r <= 1'b0;
      settle_r     <= '0;
      wide_first_r <= 1'b1;
    end else begin
      flag_prev_r  <= flag_sync;
      ready_prev_r <= ready_sync;
      if (settle_r != 2'd3) begin
        settle_r <= settle_r + 2'd1;
      end
      if (take) begin
        wide_first_r <= 1'b0;
      end
    end
  end

  // take pipeline, bit i high in cycle c + 1 + i
  logic [PIPE_W-1:0] take_pipe_r;
  logic reload_mark_r;
  logic [NUM_DOMAINS-1:0] epoch_diff_r;
  fz_epoch_t [NUM_DOMAINS-1:0] lead_epoch_r;
  fz_epoch_t [NUM_DOMAINS-1:0] wide_epoch_r;
  logic apply;
  logic replay_apply;

  assign apply = take_pipe_r[APPLY_CYCLE-1];
  assign replay_apply = take_pipe_r[APPLY_CYCLE+LEAD_CYCLES-1];

  always_ff @(posedge i_wide_clk) begin
    if (!i_wide_rst_n) begin
      take_pipe_r   <= '0;
      reload_mark_r <= 1'b0;
      epoch_diff_r  <= '0;
      lead_epoch_r  <= '0;
      wide_epoch_r  <= '0;
    end else begin
      take_pipe_r <= {take_pipe_r[PIPE_W-2:0], take};
      if (take) begin
        reload_mark_r <= hold_reload_r || wide_first_r;
      end
      if (take_pipe_r[1]) begin
        for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
          epoch_diff_r[tb] <= hold_epoch_r[tb] != lead_epoch_r[tb];
        end
      end
      if (take_pipe_r[LEAD_CYCLE-3]) begin
        lead_epoch_r <= hold_epoch_r;
      end
      if (take_pipe_r[WIDE_CYCLE-3]) begin
        wide_epoch_r <= lead_epoch_r;
      end
    end
  end

  // residue phases of the copy and of its replay, which starts 12 cycles later
  logic [4:0] phase_r;
  logic [4:0] replay_phase_r;
  logic [3:0] replay_start_r;
  logic replay_rst_n;
  logic extra;
  logic replay_extra;

  // 25 increments make 64 ns when those of phases 0, 4, 8, 12, 16 and 20 are one unit short
  function automatic logic long_phase(input logic [4:0] phase);
    return phase[1:0] != 2'd0 || phase > 5'd20;
  endfunction

  assign replay_rst_n = i_wide_rst_n && (replay_start_r == 4'(LEAD_CYCLES));
  assign extra = long_phase(phase_r);
  assign replay_extra = long_phase(replay_phase_r);

  always_ff @(posedge i_wide_clk) begin
    if (!i_wide_rst_n) begin
      phase_r        <= 5'd1;
      replay_start_r <= '0;
    end else begin
      phase_r <= (phase_r == 5'(PHASES - 1)) ? '0 : phase_r + 5'd1;
      if (replay_start_r != 4'(LEAD_CYCLES)) begin
        replay_start_r <= replay_start_r + 4'd1;
      end
    end
  end

  always_ff @(posedge i_wide_clk) begin
    if (!replay_rst_n) begin
      replay_phase_r <= 5'd1;
    end else begin
      replay_phase_r <= (replay_phase_r == 5'(PHASES - 1)) ? '0 : replay_phase_r + 5'd1;
    end
  end

  // values
  logic [NUM_VALUES-1:0] lead_small;
  logic [NUM_VALUES-1:0] lead_big;
  logic [NUM_VALUES-1:0] force_jump;
  fz_wide_value_t [NUM_VALUES-1:0] lead_value;
  fz_wide_value_t [NUM_VALUES-1:0] wide_value;
  logic reload_all;

  // a D_t whose epoch changed is loaded outright anyway, so its jump is no reason to reload
  assign reload_all = reload_mark_r || lead_big[VALUE_FREE] || lead_big[VALUE_COUNT]
                      || (|(lead_big[VALUE_DOM+:NUM_DOMAINS] & ~epoch_diff_r));

  always_comb begin
    for (int v = 0; v < NUM_VALUES; v++) begin
      force_jump[v] = reload_all || (v >= VALUE_DOM && epoch_diff_r[v-VALUE_DOM]);
    end
  end

  for (genvar v = 0; v < NUM_VALUES; v++) begin : g_value
    fz_wide_time_value #(
        .COUNT(v == VALUE_COUNT)
    ) u_value (
        .i_clk         (i_wide_clk),
        .i_rst_n       (i_wide_rst_n),
        .i_replay_rst_n(replay_rst_n),
        .i_extra       (extra),
        .i_replay_extra(replay_extra),
        .i_take        (take),
        .i_sample      (hold_r[v]),
        .i_apply       (apply),
        .i_force       (force_jump[v]),
        .i_replay_apply(replay_apply),
        .o_small       (lead_small[v]),
        .o_big         (lead_big[v]),
        .o_lead        (lead_value[v]),
        .o_wide        (wide_value[v])
    );
  end

  // buses
  fz_time_t [NUM_DOMAINS-1:0] lead_dom;
  fz_time_t [NUM_DOMAINS-1:0] wide_dom;

  always_comb begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      lead_dom[tb] = pieces_time(lead_value[VALUE_DOM+tb]);
      wide_dom[tb] = pieces_time(wide_value[VALUE_DOM+tb]);
    end
  end

  always_ff @(posedge i_wide_clk) begin
    if (!i_wide_rst_n) begin
      o_lead_bus <= '0;
      o_time_bus <= '0;
    end else begin
      o_lead_bus <= '{
          free_time: pieces_time(lead_value[VALUE_FREE]),
          count: pieces_count(lead_value[VALUE_COUNT]),
          dom: lead_dom,
          epoch: lead_epoch_r
      };
      o_time_bus <= '{
          free_time: pieces_time(wide_value[VALUE_FREE]),
          count: pieces_count(wide_value[VALUE_COUNT]),
          dom: wide_dom,
          epoch: wide_epoch_r
      };
    end
  end

  // readiness and status
  logic [4:0] quiet_r;
  logic ready_r;
  logic reload_r;
  logic absorb_r;
  logic set_ready;

  // a reload counts only if no core reset was seen from its take on
  assign set_ready = take_pipe_r[WIDE_CYCLE-2] && reload_r && ready_sync
                     && quiet_r >= 5'(WIDE_CYCLE - 1);

  always_ff @(posedge i_wide_clk) begin
    if (!i_wide_rst_n) begin
      quiet_r  <= '0;
      ready_r  <= 1'b0;
      reload_r <= 1'b0;
      absorb_r <= 1'b0;
    end else begin
      if (!ready_sync) begin
        quiet_r <= '0;
      end else if (quiet_r != '1) begin
        quiet_r <= quiet_r + 5'd1;
      end
      if (!ready_sync) begin
        ready_r <= 1'b0;
      end else if (set_ready) begin
        ready_r <= 1'b1;
      end
      if (apply) begin
        reload_r <= reload_all;
        absorb_r <= !reload_all && (|(lead_small & ~force_jump));
      end
    end
  end

  assign o_ready  = ready_r;
  assign o_sample = take_pipe_r[LEAD_CYCLE-1];
  assign o_reload = o_sample && reload_r;
  assign o_absorb = o_sample && absorb_r;
  assign o_stale  = ready_prev_r && !ready_sync;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  let in_wide_reset = !i_wide_rst_n || !$sampled(i_wide_rst_n);
  // verilog_format: on

  a_core_flag_valid :
  assert property (@(posedge i_clk) disable iff (in_reset) stage_r[1] |-> core_ready_r)
  else $error("fz_wide_time: sample flag toggled before the ready level rose");

  a_take_spacing :
  assert property (@(posedge i_wide_clk) disable iff (in_wide_reset)
                   take |-> take_pipe_r[WIDE_CYCLE-6:0] == '0)
  else $error("fz_wide_time: samples taken fewer than 19 cycles apart");

  // reference delay of the lead bus
  fz_time_bus_t lead_delay_r[LEAD_CYCLES];
  logic [3:0] cycle_r;

  always_ff @(posedge i_wide_clk) begin
    if (!i_wide_rst_n) begin
      cycle_r <= '0;
    end else if (cycle_r != '1) begin
      cycle_r <= cycle_r + 4'd1;
    end
    lead_delay_r[0] <= o_lead_bus;
    for (int i = 1; i < LEAD_CYCLES; i++) begin
      lead_delay_r[i] <= lead_delay_r[i-1];
    end
  end

  a_lead_equals_wide :
  assert property (@(posedge i_wide_clk) disable iff (in_wide_reset)
                   cycle_r >= 4'(LEAD_CYCLES) |-> o_time_bus == lead_delay_r[LEAD_CYCLES-1])
  else $error("fz_wide_time: wide bus is not the lead bus 12 cycles later");

  a_wide_zero :
  assert property (@(posedge i_wide_clk) disable iff (in_wide_reset)
                   cycle_r < 4'(LEAD_CYCLES) |-> o_time_bus == '0)
  else $error("fz_wide_time: wide bus not zero in its first 12 cycles");

  // seconds wrap at 2^48 and the count at 2^48 ns
  function automatic logic time_forward(input fz_time_t later, input fz_time_t earlier);
    return later > earlier || (earlier.sec == '1 && later.sec == '0);
  endfunction

  function automatic logic count_forward(input fz_count_t later, input fz_count_t earlier);
    return later > earlier || (earlier.ns[47:32] == '1 && later.ns[47:32] == '0);
  endfunction

  a_count_forward :
  assert property (@(posedge i_wide_clk) disable iff (in_wide_reset)
                   cycle_r >= 4'd6 && !o_reload |-> count_forward(
      o_lead_bus.count, $past(o_lead_bus.count)
  ))
  else $error("fz_wide_time: count moved backward outside a reload");

  a_free_forward :
  assert property (@(posedge i_wide_clk) disable iff (in_wide_reset)
                   cycle_r >= 4'd6 && !o_reload |-> time_forward(
      o_lead_bus.free_time, $past(o_lead_bus.free_time)
  ))
  else $error("fz_wide_time: free-running time moved backward outside a reload");

  for (genvar tb = 0; tb < NUM_DOMAINS; tb++) begin : g_forward
    a_dom_forward :
    assert property (@(posedge i_wide_clk) disable iff (in_wide_reset)
                     cycle_r >= 4'd6 && !o_reload && o_lead_bus.epoch[tb] == $past(
        o_lead_bus.epoch[tb]
    ) |-> time_forward(
        o_lead_bus.dom[tb], $past(o_lead_bus.dom[tb])
    ))
    else $error("fz_wide_time: time base %0d moved backward outside a reload or epoch change", tb);
  end

  a_ready_fresh :
  assert property (@(posedge i_wide_clk) disable iff (in_wide_reset) o_ready |-> ready_sync || o_stale)
  else $error("fz_wide_time: ready while the core is in reset");

  a_epoch_with_sample :
  assert property (@(posedge i_wide_clk) disable iff (in_wide_reset)
                   cycle_r != '0 && o_lead_bus.epoch != $past(
      o_lead_bus.epoch
  ) |-> o_sample)
  else $error("fz_wide_time: lead epoch changed outside a sample");
`endif

endmodule
