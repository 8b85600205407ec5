module fz_pps
  import fz_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // only the 1pps settings, the time bases and the count are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t                        i_cfg,
    input  fz_time_bus_t                   i_time_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NUM_DOMAINS-1:0] i_pps_enable_nxt,
    input  logic                           i_pps,
    input  logic         [            1:0] i_event,
    output logic         [NUM_DOMAINS-1:0] o_pps,
    output logic                           o_pps_meas_valid,
    input  logic                           i_pps_meas_ready,
    output fz_meas_t                       o_pps_meas,
    output logic                           o_input_ts_valid,
    input  logic                           i_input_ts_ready,
    output fz_input_ts_t                   o_input_ts,
    output logic                           o_pps_rejected,
    output logic                           o_event_rejected
);

  localparam int INPUTS = 3;
  localparam int PPS_INPUT = 0;
  localparam logic [31:0] NS_WRAP = 32'd1_000_000_000;
  localparam logic [31:0] NS_HALF = 32'd500_000_000;
  // 4.8 ns, the mean of the synchronizer's 3.2 to 6.4 ns, so the timestamp error is centred on zero
  localparam logic [32:0] SYNC_DELAY = 33'd314_573;

  // the carry into the high word is a zero detect, so no add spans both words
  function automatic logic [63:0] negate64(input logic [63:0] x);
    return {~x[63:32] + 32'(x[31:0] == '0), 32'd0 - x[31:0]};
  endfunction

  // 1pps outputs
  logic [NUM_DOMAINS-1:0][29:0] threshold_r;
  logic [NUM_DOMAINS-1:0][47:0] previous_sec_r;
  logic [NUM_DOMAINS-1:0][47:0] next_sec_r;
  logic [NUM_DOMAINS-1:0][31:0] width_load_r;
  logic [NUM_DOMAINS-1:0][31:0] remaining_less;
  logic [NUM_DOMAINS-1:0][29:0] previous_ns_r;
  logic [NUM_DOMAINS-1:0][31:0] remaining_r;
  logic [NUM_DOMAINS-1:0] pulse_r;
  logic [NUM_DOMAINS-1:0] crossing;

  always_comb begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      remaining_less[tb] = (remaining_r[tb] == '0) ? '0 : remaining_r[tb] - 32'd1;
    end
  end

  always_comb begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      logic [29:0] ns;
      ns = i_time_bus.dom[tb].ns;
      // a jump back never pulses, the threshold is met again on the way forward
      if (i_time_bus.dom[tb].sec == previous_sec_r[tb]) begin
        crossing[tb] = previous_ns_r[tb] < threshold_r[tb] && threshold_r[tb] <= ns;
      end else if (i_time_bus.dom[tb].sec == next_sec_r[tb]) begin
        crossing[tb] = previous_ns_r[tb] < threshold_r[tb] || ns >= threshold_r[tb];
      end else begin
        crossing[tb] = i_time_bus.dom[tb].sec > previous_sec_r[tb];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r    <= '0;
      previous_sec_r <= '0;
      next_sec_r     <= {NUM_DOMAINS{48'd1}};
      previous_ns_r  <= '0;
      remaining_r    <= '0;
      width_load_r   <= '0;
      pulse_r        <= '0;
    end else begin
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        logic [29:0] compensation;
        compensation = i_cfg.tb[tb].pps_compensation;
        if (compensation == '0) begin
          threshold_r[tb] <= '0;
        end else if (32'(compensation) >= NS_WRAP) begin
          threshold_r[tb] <= 30'd1;
        end else begin
          threshold_r[tb] <= 30'(NS_WRAP - 32'(compensation));
        end

        previous_sec_r[tb] <= i_time_bus.dom[tb].sec;
        next_sec_r[tb]     <= i_time_bus.dom[tb].sec + 48'd1;
        previous_ns_r[tb]  <= i_time_bus.dom[tb].ns;

        // the width is registered, so its decrement is not shared with the counter's behind the crossing
        width_load_r[tb]   <= (i_cfg.tb[tb].pps_width == '0) ? '0 : i_cfg.tb[tb].pps_width - 32'd1;


        // the enable is taken at its next value, so the output is low from the first cycle in which
        // the register reads clear, while a crossing still needs the enable set in its own cycle
        if (!i_pps_enable_nxt[tb]) begin
          pulse_r[tb]     <= 1'b0;
          remaining_r[tb] <= '0;
        end else if (crossing[tb] && i_cfg.tb[tb].pps_enable) begin
          pulse_r[tb]     <= 1'b1;
          remaining_r[tb] <= width_load_r[tb];
        end else begin
          pulse_r[tb]     <= remaining_r[tb] != '0;
          remaining_r[tb] <= remaining_less[tb];
        end
      end
    end
  end

  assign o_pps = pulse_r;

  // input synchronizer
  logic [INPUTS-1:0] synced;
  logic [INPUTS-1:0] enabled;

  fz_sync #(
      .WIDTH(INPUTS)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async({i_event, i_pps}),
      .o_sync (synced)
  );

  assign enabled = {i_cfg.global_cfg.event_enable, i_cfg.global_cfg.pps_in_enable};

  // bus less the input delay, three stages
  logic [32:0] delay_r;
  fz_ts_t [NUM_DOMAINS-1:0] adjust1_ts_r;
  logic [NUM_DOMAINS-1:0] adjust1_borrow_r;
  fz_ts_t [NUM_DOMAINS-1:0] adjust2_ts_r;
  logic [NUM_DOMAINS-1:0] adjust2_borrow_r;
  fz_ts_t [NUM_DOMAINS-1:0] adjusted_r;
  fz_epoch_t [2:0][NUM_DOMAINS-1:0] epoch_pipe_r;
  logic [2:0][31:0] count_pipe_r;
  logic [2:0][INPUTS-1:0] input_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r <= SYNC_DELAY;
    end else begin
      delay_r <= SYNC_DELAY + 33'(i_cfg.global_cfg.pps_in_delay);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      fz_ts_t bus_ts;
      logic [16:0] frac_diff;
      logic [31:0] ns_diff;
      logic [29:0] ns_wrapped;
      bus_ts    = fz_to_ts(i_time_bus.dom[tb]);
      frac_diff = {1'b0, bus_ts.frac} - {1'b0, delay_r[15:0]};
      adjust1_ts_r[tb]     <= '{sec: bus_ts.sec, ns: bus_ts.ns, frac: frac_diff[15:0]};
      adjust1_borrow_r[tb] <= frac_diff[16];

      ns_diff    = 32'(adjust1_ts_r[tb].ns) - 32'(delay_r[32:16]) - 32'(adjust1_borrow_r[tb]);
      ns_wrapped = 30'(ns_diff + NS_WRAP);
      adjust2_ts_r[tb] <= '{
          sec: adjust1_ts_r[tb].sec,
          ns: ns_diff[31] ? ns_wrapped : ns_diff[29:0],
          frac: adjust1_ts_r[tb].frac
      };
      adjust2_borrow_r[tb] <= ns_diff[31];

      adjusted_r[tb] <= '{
          sec: adjust2_ts_r[tb].sec - 48'(adjust2_borrow_r[tb]),
          ns: adjust2_ts_r[tb].ns,
          frac: adjust2_ts_r[tb].frac
      };
    end

    epoch_pipe_r <= {epoch_pipe_r[1:0], i_time_bus.epoch};
    count_pipe_r <= {count_pipe_r[1:0], i_time_bus.count.ns[31:0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_pipe_r <= '0;
    end else begin
      input_pipe_r <= {input_pipe_r[1:0], synced & enabled};
    end
  end

  // glitch filters, candidate captured in the first differing cycle
  logic [INPUTS-1:0] level_r;
  logic [INPUTS-1:0][7:0] run_r;
  fz_ts_t [INPUTS-1:0][NUM_DOMAINS-1:0] candidate_ts_r;
  fz_epoch_t [INPUTS-1:0][NUM_DOMAINS-1:0] candidate_epoch_r;
  logic [INPUTS-1:0][31:0] candidate_count_r;
  logic [7:0] filter_length;
  logic [INPUTS-1:0] sample;
  logic [INPUTS-1:0] rise;
  fz_ts_t [INPUTS-1:0][NUM_DOMAINS-1:0] rise_ts;
  fz_epoch_t [INPUTS-1:0][NUM_DOMAINS-1:0] rise_epoch;
  logic [INPUTS-1:0][31:0] rise_count;

  assign filter_length = (i_cfg.global_cfg.pps_filter == '0) ? 8'd1 : i_cfg.global_cfg.pps_filter;
  assign sample        = input_pipe_r[2];

  always_comb begin
    for (int in = 0; in < INPUTS; in++) begin
      rise[in] = enabled[in] && sample[in] && !level_r[in] && (run_r[in] + 8'd1 >= filter_length);
      if (run_r[in] == '0) begin
        rise_ts[in]    = adjusted_r;
        rise_epoch[in] = epoch_pipe_r[2];
        rise_count[in] = count_pipe_r[2];
      end else begin
        rise_ts[in]    = candidate_ts_r[in];
        rise_epoch[in] = candidate_epoch_r[in];
        rise_count[in] = candidate_count_r[in];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
      run_r   <= '0;
    end else begin
      for (int in = 0; in < INPUTS; in++) begin
        if (!enabled[in] || sample[in] == level_r[in]) begin
          level_r[in] <= enabled[in] && level_r[in];
          run_r[in]   <= '0;
        end else if (run_r[in] + 8'd1 >= filter_length) begin
          level_r[in] <= sample[in];
          run_r[in]   <= '0;
        end else begin
          run_r[in] <= run_r[in] + 8'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int in = 0; in < INPUTS; in++) begin
      if (run_r[in] == '0) begin
        candidate_ts_r[in]    <= adjusted_r;
        candidate_epoch_r[in] <= epoch_pipe_r[2];
        candidate_count_r[in] <= count_pipe_r[2];
      end
    end
  end

  // edge stage and expected-second window
  logic [INPUTS-1:0] edge_r;
  fz_ts_t [INPUTS-1:0][NUM_DOMAINS-1:0] edge_ts_r;
  fz_epoch_t [INPUTS-1:0][NUM_DOMAINS-1:0] edge_epoch_r;
  logic [31:0] edge_distance_r;
  logic [31:0] edge_count_r;
  logic [31:0] last_count_r;
  logic expected_r;
  logic accepted_last_r;
  logic [31:0] window_low_r;
  logic [31:0] window_high_r;
  logic [31:0] elapsed_r;
  logic pps_accept;
  logic [INPUTS-1:0] accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_r <= '0;
    end else begin
      edge_r <= rise;
    end
  end

  always_ff @(posedge i_clk) begin
    edge_ts_r       <= rise_ts;
    edge_epoch_r    <= rise_epoch;
    edge_count_r    <= rise_count[PPS_INPUT];
    edge_distance_r <= rise_count[PPS_INPUT] - last_count_r;
    window_low_r    <= NS_WRAP - 32'(i_cfg.global_cfg.pps_window);
    window_high_r   <= NS_WRAP + 32'(i_cfg.global_cfg.pps_window);
    elapsed_r       <= count_pipe_r[2] - last_count_r;
  end

  assign pps_accept = !expected_r || i_cfg.global_cfg.pps_window == '0
                      || (edge_distance_r >= window_low_r && edge_distance_r <= window_high_r);
  assign accept = {edge_r[2:1], edge_r[PPS_INPUT] && pps_accept};

  // elapsed_r still measures from the previous edge in the cycle after an accept
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_count_r    <= '0;
      expected_r      <= 1'b0;
      accepted_last_r <= 1'b0;
    end else begin
      accepted_last_r <= accept[PPS_INPUT];
      if (accept[PPS_INPUT]) begin
        last_count_r <= edge_count_r;
        expected_r   <= i_cfg.global_cfg.pps_window != '0;
      end else if (!enabled[PPS_INPUT] || (!accepted_last_r && elapsed_r > window_high_r)) begin
        expected_r <= 1'b0;
      end
    end
  end

  // reports to software
  logic [INPUTS-1:0] report_valid_r;
  fz_ts_t [INPUTS-1:0][NUM_DOMAINS-1:0] report_ts_r;
  fz_epoch_t [INPUTS-1:0][NUM_DOMAINS-1:0] report_epoch_r;
  logic [INPUTS-1:0] report_pop;
  logic [INPUTS-1:0] report_drop;
  logic [1:0] report_source;

  always_comb begin
    report_pop    = '0;
    report_source = '0;
    for (int in = INPUTS - 1; in >= 0; in--) begin
      if (report_valid_r[in]) report_source = 2'(in);
    end
    if (i_input_ts_ready && report_valid_r != '0) report_pop[report_source] = 1'b1;
  end

  assign report_drop = accept & report_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r   <= '0;
      o_pps_rejected   <= 1'b0;
      o_event_rejected <= 1'b0;
    end else begin
      for (int in = 0; in < INPUTS; in++) begin
        if (accept[in] && !report_valid_r[in]) begin
          report_valid_r[in] <= 1'b1;
        end else if (report_pop[in]) begin
          report_valid_r[in] <= 1'b0;
        end
      end
      o_pps_rejected   <= (edge_r[PPS_INPUT] && !pps_accept) || report_drop[PPS_INPUT];
      o_event_rejected <= |report_drop[2:1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int in = 0; in < INPUTS; in++) begin
      if (accept[in] && !report_valid_r[in]) begin
        report_ts_r[in]    <= edge_ts_r[in];
        report_epoch_r[in] <= edge_epoch_r[in];
      end
    end
  end

  assign o_input_ts_valid = report_valid_r != '0;

  always_comb begin
    o_input_ts.source = report_source;
    o_input_ts.ts     = report_ts_r[0];
    o_input_ts.epoch  = report_epoch_r[0];
    for (int in = 1; in < INPUTS; in++) begin
      if (report_source == 2'(in)) begin
        o_input_ts.ts    = report_ts_r[in];
        o_input_ts.epoch = report_epoch_r[in];
      end
    end
  end

  // servo measurements from the 1pps input
  logic [NUM_DOMAINS-1:0] offset_valid_r;
  logic [NUM_DOMAINS-1:0][47:0] offset_r;
  fz_epoch_t [NUM_DOMAINS-1:0] offset_epoch_r;
  logic [NUM_DOMAINS-1:0] meas_valid_r;
  logic [NUM_DOMAINS-1:0][63:0] meas_offset_r;
  logic [NUM_DOMAINS-1:0][63:0] meas_negated_r;
  fz_epoch_t [NUM_DOMAINS-1:0] meas_epoch_r;
  logic [NUM_DOMAINS-1:0] meas_pop;
  fz_tb_t meas_tb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_valid_r <= '0;
    end else begin
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        offset_valid_r[tb] <= accept[PPS_INPUT] && i_cfg.tb[tb].source_pps;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      logic [31:0] late_ns;
      late_ns = 32'(edge_ts_r[PPS_INPUT][tb].ns) - NS_WRAP;
      if (32'(edge_ts_r[PPS_INPUT][tb].ns) < NS_HALF) begin
        offset_r[tb] <= {2'b00, edge_ts_r[PPS_INPUT][tb].ns, edge_ts_r[PPS_INPUT][tb].frac};
      end else begin
        offset_r[tb] <= {late_ns[31:0], edge_ts_r[PPS_INPUT][tb].frac};
      end
      offset_epoch_r[tb] <= edge_epoch_r[PPS_INPUT][tb];
    end
  end

  always_comb begin
    meas_pop = '0;
    meas_tb  = '0;
    for (int tb = NUM_DOMAINS - 1; tb >= 0; tb--) begin
      if (meas_valid_r[tb]) meas_tb = TB_W'(tb);
    end
    if (i_pps_meas_ready && meas_valid_r != '0) meas_pop[meas_tb] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_valid_r <= '0;
    end else begin
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        if (offset_valid_r[tb]) begin
          meas_valid_r[tb] <= 1'b1;
        end else if (meas_pop[tb]) begin
          meas_valid_r[tb] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      if (offset_valid_r[tb]) begin
        meas_offset_r[tb]  <= {{15{offset_r[tb][47]}}, offset_r[tb], 1'b0};
        meas_negated_r[tb] <= negate64({{15{offset_r[tb][47]}}, offset_r[tb], 1'b0});
        meas_epoch_r[tb]   <= offset_epoch_r[tb];
      end
    end
  end

  assign o_pps_meas_valid = meas_valid_r != '0;
  assign o_pps_meas = '{
          tb: meas_tb,
          kind: MEAS_PPS,
          epoch: meas_epoch_r[meas_tb],
          saturated: 1'b0,
          master_to_slave: meas_offset_r[meas_tb],
          slave_to_master: meas_negated_r[meas_tb],
          delay: '0,
          offset: meas_offset_r[meas_tb]
      };

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_report_held :
  assert property (@(posedge i_clk) disable iff (in_reset) o_input_ts_valid && !i_input_ts_ready |=> o_input_ts_valid)
  else $error("fz_pps: report withdrawn before it was taken");

  a_meas_held :
  assert property (@(posedge i_clk) disable iff (in_reset) o_pps_meas_valid && !i_pps_meas_ready |=> o_pps_meas_valid)
  else $error("fz_pps: measurement withdrawn before it was taken");

  // the adjust stages are not reset, and the bus taken in a reset cycle can still hold the time
  // unit's power-up contents, so the check waits for a bus from after the reset to pass all three
  logic [2:0] adjust_filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adjust_filled_r <= '0;
    end else begin
      adjust_filled_r <= {adjust_filled_r[1:0], 1'b1};
    end
  end

  a_adjusted_ns :
  assert property (@(posedge i_clk) disable iff (in_reset)
                   adjust_filled_r[2] |-> 32'(adjusted_r[0].ns) < NS_WRAP)
  else $error("fz_pps: adjusted nanoseconds out of range");

  for (genvar tb = 0; tb < NUM_DOMAINS; tb++) begin : g_check
    a_crossing_forward :
    assert property (@(posedge i_clk) disable iff (in_reset)
                     crossing[tb] |-> i_time_bus.dom[tb].sec == next_sec_r[tb]
                                      || i_time_bus.dom[tb].sec > previous_sec_r[tb]
                                      || (i_time_bus.dom[tb].sec == previous_sec_r[tb]
                                          && i_time_bus.dom[tb].ns > previous_ns_r[tb]))
    else $error("fz_pps: pulse started by a time base that moved back");

    a_report_epoch_past :
    assert property (@(posedge i_clk) disable iff (in_reset)
                     o_input_ts_valid |-> o_input_ts.epoch[tb] <= i_time_bus.epoch[tb])
    else $error("fz_pps: report carries an epoch the time base has not reached");

    a_enable_low :
    assert property (@(posedge i_clk) disable iff (in_reset) !i_cfg.tb[tb].pps_enable |-> !o_pps[tb])
    else $error("fz_pps: output high while disabled");
  end

`endif

endmodule
