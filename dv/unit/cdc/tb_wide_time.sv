// one pair of clocks around one time copy: a model of the core time bus drives it, a model of the
// copy predicts both buses, and checkers hold them to the core bus
module tb_wide_time_case #(
    parameter int     CASE_INDEX  = 0,
    parameter longint CORE_CLOCK  = 64'd3_200_000,
    parameter longint WIDE_CLOCK  = 64'd2_560_000,
    parameter bit     ALIGNED     = 1'b0,
    parameter int     CYCLES      = 20_000
) (
    input  int i_seed,
    output int o_checks,
    output int o_errors,
    output bit o_done,
    output bit [15:0] o_phases
);
  import fz_pkg::*;
  import fz_cdc_tb_pkg::*;

  timeunit 1fs; timeprecision 1fs;

  typedef logic [127:0] total_t;
  typedef logic signed [127:0] signed_t;

  localparam total_t NS = 128'd1 << 32;
  localparam total_t SEC = 128'd1_000_000_000 << 32;
  localparam total_t MOD_TIME = SEC << 48;
  localparam total_t MOD_COUNT = 128'd1 << 80;
  localparam total_t CORE_TICK = 128'h3_3333_3333;
  localparam total_t OFFSET_K = 128'd54 << 32;
  localparam total_t ABSORB_STEP = 128'd2 << 32;
  localparam total_t LEAD_LIMIT = 128'd20 << 32;
  localparam int NUM_VALUES = 2 + NUM_DOMAINS;
  localparam int LEAD_DELAY = 12;
  localparam longint RUN_TIME = longint'(CYCLES) * CORE_PERIOD;
  localparam longint SLOT_TIME = 64'd3_000_000_000;
  localparam int ERROR_LIMIT = 20;
  localparam int DIRECTED_RUNS = 8;

  // error bound of the copy against the core bus, in 2^-32 ns
  localparam longint BOUND_LOW = -64'sd18_425_409_700;
  localparam longint BOUND_HIGH = 64'sd17_738_214_933;

  logic core_clk = 1'b0;
  logic wide_clk = 1'b0;
  logic core_rst_n = 1'b0;
  logic wide_rst_n = 1'b0;
  fz_time_bus_t core_bus = '0;
  fz_time_bus_t time_bus;
  fz_time_bus_t lead_bus;
  logic ready;
  logic sample_pulse;
  logic reload_pulse;
  logic absorb_pulse;
  logic stale_pulse;

  fz_wide_time u_dut (
      .i_clk       (core_clk),
      .i_rst_n     (core_rst_n),
      .i_time_bus  (core_bus),
      .i_wide_clk  (wide_clk),
      .i_wide_rst_n(wide_rst_n),
      .o_time_bus  (time_bus),
      .o_lead_bus  (lead_bus),
      .o_ready     (ready),
      .o_sample    (sample_pulse),
      .o_reload    (reload_pulse),
      .o_absorb    (absorb_pulse),
      .o_stale     (stale_pulse)
  );

  int unsigned command_state;
  int unsigned reset_state;
  longint core_phase;
  longint wide_phase;
  bit running = 1'b0;
  bit draining = 1'b0;
  bit done_r = 1'b0;
  int checks = 0;
  int errors = 0;

  assign o_done = done_r;

  task automatic fail(input string what);
    errors++;
    $error("tb_wide_time: case %0d at %0t fs: %s", CASE_INDEX, $time, what);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_wide_time: too many mismatches");
  endtask

  // arithmetic on totals
  function automatic total_t time_total(input fz_time_t value);
    return total_t'(value.sec) * SEC + total_t'(value.ns) * NS + total_t'(value.frac);
  endfunction

  function automatic fz_time_t time_of(input total_t total);
    fz_time_t value;
    value.sec  = 48'(total / SEC);
    value.ns   = 30'((total / NS) % 128'd1_000_000_000);
    value.frac = total[31:0];
    return value;
  endfunction

  function automatic total_t modulus(input int value_index);
    return value_index == 1 ? MOD_COUNT : MOD_TIME;
  endfunction

  function automatic total_t add_mod(input total_t a, input total_t b, input int value_index);
    return (a + b) % modulus(value_index);
  endfunction

  function automatic signed_t difference(input total_t a, input total_t b, input int value_index);
    total_t m;
    total_t d;
    m = modulus(value_index);
    d = (a + m - b) % m;
    return d >= m / 2 ? signed_t'(d) - signed_t'(m) : signed_t'(d);
  endfunction

  function automatic total_t bus_value(input fz_time_bus_t bus, input int value_index);
    if (value_index == 0) return time_total(bus.free_time);
    if (value_index == 1) return total_t'(bus.count);
    return time_total(bus.dom[value_index-2]);
  endfunction

  function automatic total_t nominal(input longint j);
    if (j <= 0) return '0;
    return (total_t'(j) << 38) / 25;
  endfunction

  // free-running clocks from seed-chosen phases
  initial begin
    int unsigned phase_state;
    command_state = seed_state(i_seed, 4 * CASE_INDEX + 200);
    reset_state = seed_state(i_seed, 4 * CASE_INDEX + 201);
    phase_state = seed_state(i_seed, 4 * CASE_INDEX + 202);
    core_phase = ALIGNED ? CORE_CLOCK : CORE_CLOCK + longint'(draw(phase_state)) % CORE_CLOCK;
    wide_phase = ALIGNED ? CORE_CLOCK : WIDE_CLOCK + longint'(draw(phase_state)) % WIDE_CLOCK;
    running = 1'b1;
  end

  initial begin
    wait (running);
    #(core_phase);
    forever begin
      core_clk = 1'b1;
      #(CORE_CLOCK / 2);
      core_clk = 1'b0;
      #(CORE_CLOCK - CORE_CLOCK / 2);
    end
  end

  initial begin
    wait (running);
    #(wide_phase);
    forever begin
      wide_clk = 1'b1;
      #(WIDE_CLOCK / 2);
      wide_clk = 1'b0;
      #(WIDE_CLOCK - WIDE_CLOCK / 2);
    end
  end

  // resets: core alone, wide alone (released at a chosen phase of the sample period), both
  bit core_reset_request = 1'b0;
  bit wide_reset_request = 1'b0;
  int core_reset_length = 0;
  int wide_reset_length = 0;
  int wide_release_phase = -1;
  int resets_core = 0;
  int resets_wide = 0;
  int resets_both = 0;

  initial begin
    longint slot_start;
    int kind;
    int wide_count;
    wait (running);
    wide_count = 0;
    #(40 * CORE_PERIOD);
    slot_start = $time;
    while ($time + SLOT_TIME < RUN_TIME) begin
      #(SLOT_TIME / 2 + longint'(draw(reset_state)) % (SLOT_TIME / 4));
      kind = draw_range(reset_state, 0, 3);
      if (kind == 3) kind = 1;
      if (kind != 1) begin
        core_reset_length = draw_range(reset_state, 1, 6);
        // one edge for the first reset of each side alone
        if (kind == 0 && resets_core == 0) core_reset_length = 1;
        core_reset_request = 1'b1;
      end
      if (kind == 2) #(longint'(draw(reset_state)) % (8 * CORE_PERIOD));
      if (kind != 0) begin
        wide_reset_length = draw_range(reset_state, 1, 6);
        // released at once, since a wait for its phase would lengthen it
        if (kind == 1 && resets_wide == 0) begin
          wide_reset_length = 1;
          wide_release_phase = -1;
        end else begin
          wide_release_phase = (wide_count + CASE_INDEX * 5) % WIDE_SAMPLE_PERIOD;
          wide_count++;
        end
        wide_reset_request = 1'b1;
      end
      if (kind == 0) resets_core++;
      else if (kind == 1) resets_wide++;
      else resets_both++;
      slot_start += SLOT_TIME;
      if (slot_start > $time) #(slot_start - $time);
    end

    // directed resets after a sample that carries a step, with the random commands stopped
    draining = 1'b1;
    for (int run = 0; run < DIRECTED_RUNS; run++) begin
      directed_run(run < 6, run < 6 ? run / 2 + 1 : 1, run % 2 == 1);
    end
    #(300 * CORE_PERIOD);
    done_r = 1'b1;
  end

  // core time bus model
  int core_cycle = 0;
  int core_low_edges = 30;
  bit core_low_prev = 1'b0;
  total_t free_total = '0;
  total_t dom_total[NUM_DOMAINS];
  fz_epoch_t epoch[NUM_DOMAINS];
  int rate[NUM_DOMAINS];
  longint pending[NUM_DOMAINS];
  longint slew_bound[NUM_DOMAINS];
  int next_command[NUM_DOMAINS];
  int rate_history[$];
  longint bound_history[$];
  int steps_done = 0;
  int sets_done = 0;
  int slews_done = 0;
  int rates_done = 0;
  bit [NUM_DOMAINS-1:0] directed_steps = '0;
  total_t directed_amount = '0;

  // the core side's samples: held values, epochs, reload mark and the edge of the flag
  typedef struct {
    total_t value[NUM_VALUES];
    fz_epoch_t epoch[NUM_DOMAINS];
    bit reload;
    longint toggle;
    longint taken_edges;
    bit uncertain;
  } sample_t;

  sample_t toggled[$];
  sample_t pending_sample;
  bit pending_valid = 1'b0;
  int pending_cycle = 0;

  // core ready level, with the time of each change
  longint ready_change_time[$];
  bit ready_change_value[$];
  bit core_ready_level = 1'b0;
  longint core_reset_first = 0;

  function automatic void set_ready_level(input bit value);
    if (value != core_ready_level) begin
      core_ready_level = value;
      ready_change_time.push_back($time);
      ready_change_value.push_back(value);
    end
  endfunction

  function automatic bit ready_level_before(input longint moment);
    bit value;
    value = 1'b0;
    foreach (ready_change_time[index]) begin
      if (ready_change_time[index] < moment) value = ready_change_value[index];
    end
    return value;
  endfunction

  always @(negedge core_clk) begin
    if (core_reset_request) begin
      core_rst_n <= 1'b0;
      core_reset_request = 1'b0;
      core_low_edges = core_reset_length;
    end else if (core_low_edges == 0 && running) begin
      core_rst_n <= 1'b1;
    end
  end

  function automatic total_t core_tick(input int n);
    return CORE_TICK + ((n % 5 == 3) ? 128'd1 : 128'd0);
  endfunction

  // one command of the Time bases chapter, applied in the step cycle n; returns 1 when the
  // command takes the whole increment (step, set-time)
  function automatic bit core_command(input int tb, input total_t tick);
    int kind;
    total_t magnitude;
    kind = draw_range(command_state, 0, 9);
    if (kind <= 2) begin
      // rate word, mostly near the nominal, sometimes far off
      rate[tb] = draw_percent(command_state, 70) ? int'(draw(command_state) % 2_800_000) - 1_400_000
                                                 : int'(draw(command_state) % (1 << 28)) - (1 << 27);
      rates_done++;
      return 1'b0;
    end else if (kind <= 4) begin
      // step by a small or a large signed amount
      magnitude = draw_percent(command_state, 60) ? total_t'(draw(command_state) % 5000) * NS + total_t'(draw(command_state))
                                                  : total_t'(draw(command_state) % 3) * SEC + total_t'(draw(command_state) % 1_000_000_000) * NS;
      if (draw_percent(command_state, 50)) dom_total[tb] = (dom_total[tb] + tick + MOD_TIME - (magnitude % MOD_TIME)) % MOD_TIME;
      else dom_total[tb] = (dom_total[tb] + tick + magnitude) % MOD_TIME;
      epoch[tb]++;
      steps_done++;
      return 1'b1;
    end else if (kind == 5) begin
      magnitude = total_t'(draw(command_state) % 100_000) * SEC + total_t'(draw(command_state) % 1_000_000_000) * NS +
                  total_t'(draw(command_state));
      dom_total[tb] = magnitude % MOD_TIME;
      pending[tb] = 0;
      epoch[tb]++;
      sets_done++;
      return 1'b1;
    end
    // a slew, often long enough to run at its bound over many samples
    case (draw_range(command_state, 0, 3))
      0: slew_bound[tb] = 64'd1 << 28;
      1: slew_bound[tb] = 64'd1 << 30;
      2: slew_bound[tb] = longint'(draw(command_state) % (1 << 29));
      default: slew_bound[tb] = (64'd1 << 31) - 1;
    endcase
    pending[tb] = longint'(draw(command_state) % 400_000) * (64'd1 << 32) / 100;
    if (draw_percent(command_state, 50)) pending[tb] = -pending[tb];
    epoch[tb]++;
    slews_done++;
    return 1'b0;
  endfunction

  always @(posedge core_clk) begin
    int n;
    total_t tick;
    longint slew;
    int rate_max;
    longint bound_max;
    n = core_cycle;
    if (!core_rst_n) begin
      if (!core_low_prev) begin
        core_reset_first = $time;
      end
      if (core_low_edges > 0) core_low_edges--;
      set_ready_level(1'b0);
      core_cycle = 0;
      free_total = '0;
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        dom_total[tb] = '0;
        epoch[tb] = '0;
        rate[tb] = 0;
        pending[tb] = 0;
        slew_bound[tb] = 64'd1 << 28;
        next_command[tb] = 40 + draw_range(command_state, 0, 200);
      end
      pending_valid = 1'b0;
      // toggles of samples held before this reset may still be taken
      foreach (toggled[index]) toggled[index].uncertain = 1'b1;
      foreach (pipeline[index]) pipeline[index].sample.uncertain = 1'b1;
      core_reset_window = 1'b1;
      core_bus <= '0;
    end else begin
      // the sample of cycle k is complete, and its flag toggles, at the edge that ends cycle k + 2
      if (pending_valid && n == pending_cycle + 2) begin
        pending_sample.toggle = $time;
        pending_sample.taken_edges = 0;
        pending_sample.uncertain = 1'b0;
        toggled.push_back(pending_sample);
        pending_valid = 1'b0;
      end
      if (n == 15) set_ready_level(1'b1);
      if (n >= 15 && (n - 15) % WIDE_SAMPLE_PERIOD == 0) begin
        pending_sample.value[0] = (free_total + OFFSET_K) % MOD_TIME;
        pending_sample.value[1] = (free_total + OFFSET_K) % MOD_COUNT;
        for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
          pending_sample.value[2+tb] = (dom_total[tb] + OFFSET_K) % MOD_TIME;
          pending_sample.epoch[tb] = epoch[tb];
        end
        pending_sample.reload = n == 15;
        pending_valid = 1'b1;
        pending_cycle = n;
      end

      // increment from cycle n to n + 1
      if (n >= 4) begin
        tick = core_tick(n);
        free_total = (free_total + tick) % MOD_TIME;
        for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
          if (directed_steps[tb]) begin
            directed_steps[tb] = 1'b0;
            dom_total[tb] = (dom_total[tb] + tick + directed_amount) % MOD_TIME;
            epoch[tb]++;
            continue;
          end
          if (n >= next_command[tb] && !draining) begin
            next_command[tb] = n + draw_range(command_state, 40, 400);
            if (core_command(tb, tick)) continue;
          end
          slew = 0;
          if (pending[tb] != 0 && slew_bound[tb] != 0) begin
            if (pending[tb] >= slew_bound[tb] || -pending[tb] >= slew_bound[tb]) begin
              slew = pending[tb] > 0 ? slew_bound[tb] : -slew_bound[tb];
            end else begin
              slew = pending[tb];
            end
            pending[tb] -= slew;
          end
          dom_total[tb] = (dom_total[tb] + tick + MOD_TIME + total_t'(signed_t'(rate[tb]) + signed_t'(slew))) % MOD_TIME;
        end
      end
      core_cycle = n + 1;

      rate_max = 0;
      bound_max = 0;
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        if ((rate[tb] < 0 ? -rate[tb] : rate[tb]) > rate_max) rate_max = rate[tb] < 0 ? -rate[tb] : rate[tb];
        if (slew_bound[tb] > bound_max) bound_max = slew_bound[tb];
      end
      rate_history.push_back(rate_max);
      bound_history.push_back(bound_max);
      if (rate_history.size() > 41) begin
        void'(rate_history.pop_front());
        void'(bound_history.pop_front());
      end

      begin
        fz_time_bus_t bus;
        bus.free_time = time_of(free_total);
        bus.count = free_total[79:0];
        for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
          bus.dom[tb] = time_of(dom_total[tb]);
          bus.epoch[tb] = epoch[tb];
        end
        core_bus <= bus;
      end
    end
    core_low_prev = !core_rst_n;
  end

  // wide side: model of the copy, predicted for the cycle that starts at each wide edge
  int wide_cycle = 0;
  int wide_low_edges = 30;
  bit wide_low_prev = 1'b0;
  bit wide_started = 1'b0;
  total_t lead[NUM_VALUES];
  fz_epoch_t lead_epoch[NUM_DOMAINS];
  total_t absorb_left[NUM_VALUES];
  fz_time_bus_t lead_history[$];
  bit first_since_reset = 1'b1;
  bit sync_history[$];
  bit expect_ready = 1'b0;
  bit expect_sample = 1'b0;
  bit expect_reload = 1'b0;
  bit expect_absorb = 1'b0;
  bit expect_stale = 1'b0;
  longint wide_edge_prev = 0;
  bit stale_prev = 1'b0;
  bit core_reset_window = 1'b0;
  bit apply_now[NUM_VALUES];
  bit absorb_now[NUM_VALUES];
  bit quiet_history[NUM_VALUES][$];
  fz_time_bus_t dut_lead_history[$];

  typedef struct {
    sample_t sample;
    int take;
    total_t compare[NUM_VALUES];
    fz_epoch_t compare_epoch[NUM_DOMAINS];
    bit reload;
    bit level_dropped;
  } taken_t;

  taken_t pipeline[$];
  taken_t ready_watch[$];

  int samples_applied = 0;
  int reloads = 0;
  int absorbs = 0;
  int epoch_loads = 0;
  int stales = 0;
  int uncertain_taken = 0;
  int uncertain_dropped = 0;
  int bound_checks = 0;
  int residue_checks = 0;
  bit [15:0] phases_hit = '0;

  function automatic fz_time_bus_t model_bus();
    fz_time_bus_t bus;
    bus.free_time = time_of(lead[0]);
    bus.count = lead[1][79:0];
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      bus.dom[tb] = time_of(lead[2+tb]);
      bus.epoch[tb] = lead_epoch[tb];
    end
    return bus;
  endfunction

  always @(negedge wide_clk) begin
    if (wide_reset_request) begin
      wide_rst_n <= 1'b0;
      wide_reset_request = 1'b0;
      wide_low_edges = wide_reset_length;
    end else if (wide_low_edges == 0 && running && (wide_release_phase < 0 ||
               (core_cycle % WIDE_SAMPLE_PERIOD) == wide_release_phase)) begin
      if (!wide_rst_n && wide_release_phase >= 0) phases_hit[core_cycle % WIDE_SAMPLE_PERIOD] = 1'b1;
      wide_rst_n <= 1'b1;
      wide_release_phase = -1;
    end
  end

  always @(posedge wide_clk) begin
    longint now;
    int t;
    bit sync_now;
    fz_time_bus_t expect_lead;
    fz_time_bus_t expect_time;
    now = $time;
    t = wide_cycle;

    // an uncertain sample is settled by the design's pulse of cycle t
    if (settle_pending) begin
      settle_pending = 1'b0;
      if (sample_pulse === 1'b1) uncertain_taken++;
      else begin
        uncertain_dropped++;
        restore_model();
      end
    end

    // outputs of cycle t against the model
    if (!done_r && wide_started && wide_rst_n) begin
      expect_lead = model_bus();
      expect_time = lead_history.size() == LEAD_DELAY ? lead_history[0] : '0;
      checks += 8;
      if (lead_bus !== expect_lead) begin
        fail($sformatf("wide cycle %0d: lead bus %h, expected %h", t, lead_bus, expect_lead));
      end
      if (time_bus !== expect_time) begin
        fail($sformatf("wide cycle %0d: time bus %h, expected %h", t, time_bus, expect_time));
      end
      if (dut_lead_history.size() == LEAD_DELAY && time_bus !== dut_lead_history[0]) begin
        fail($sformatf("wide cycle %0d: time bus is not the lead bus of 12 cycles before", t));
      end
      if (dut_lead_history.size() < LEAD_DELAY && time_bus !== '0) fail("time bus not zero in its first 12 cycles");
      if (ready !== expect_ready) fail($sformatf("wide cycle %0d: ready %b, expected %b", t, ready, expect_ready));
      if (sample_pulse !== expect_sample || reload_pulse !== expect_reload || absorb_pulse !== expect_absorb ||
          stale_pulse !== expect_stale) begin
        fail($sformatf("wide cycle %0d: pulses sample %b reload %b absorb %b stale %b, expected %b %b %b %b", t,
                       sample_pulse, reload_pulse, absorb_pulse, stale_pulse, expect_sample, expect_reload,
                       expect_absorb, expect_stale));
      end
      check_motion(t);
    end

    if (!done_r && !wide_rst_n && wide_low_prev) begin
      checks++;
      if (time_bus !== '0 || lead_bus !== '0 || ready !== 1'b0) fail("buses or ready not zero in wide reset");
    end

    if (wide_rst_n && wide_started) begin
      dut_lead_history.push_back(lead_bus);
      if (dut_lead_history.size() > LEAD_DELAY) void'(dut_lead_history.pop_front());
    end

    // toggles count the wide edges strictly after them
    foreach (toggled[index]) begin
      if (now > toggled[index].toggle) toggled[index].taken_edges++;
    end

    if (!wide_rst_n) begin
      if (wide_low_edges > 0) wide_low_edges--;
      wide_cycle = 0;
      wide_started = 1'b1;
      for (int value = 0; value < NUM_VALUES; value++) begin
        lead[value] = '0;
        absorb_left[value] = '0;
        quiet_history[value].delete();
      end
      for (int tb = 0; tb < NUM_DOMAINS; tb++) lead_epoch[tb] = '0;
      lead_history.delete();
      dut_lead_history.delete();
      pipeline.delete();
      ready_watch.delete();
      sync_history.delete();
      first_since_reset = 1'b1;
      stale_prev = 1'b0;
      settle_pending = 1'b0;
      motion_cycle = -1;
      for (int value = 0; value < NUM_VALUES; value++) lead_window[value].delete();
      expect_ready = 1'b0;
      expect_sample = 1'b0;
      expect_reload = 1'b0;
      expect_absorb = 1'b0;
      expect_stale = 1'b0;
      // toggles that reach their take cycle before cycle 3 are not taken
      while (toggled.size() != 0 && toggled[0].taken_edges >= 1) void'(toggled.pop_front());
    end else if (wide_started) begin
      advance_model(t, now);
      wide_cycle = t + 1;
    end
    wide_low_prev = !wide_rst_n;
    wide_edge_prev = now;
  end

  // the model's cycle t + 1 from cycle t, and the pulses of cycle t + 1
  task automatic advance_model(input int t, input longint now);
    int next;
    bit sync_next;
    taken_t entry;
    bit applied;
    next = t + 1;

    // synchronized ready level of cycle t + 1, usable from cycle 2
    sync_next = ready_level_before(wide_edge_prev);
    sync_history.push_back(sync_next);
    stale_prev = expect_stale;
    expect_stale = next >= 3 && !sync_next && sync_history[sync_history.size()-2];
    if (expect_stale) stales++;

    // a toggle whose second wide edge is this one: the take cycle is t + 1
    while (toggled.size() != 0 && toggled[0].taken_edges >= 2) begin
      if (next >= 3) begin
        entry.sample = toggled[0];
        entry.take = next;
        entry.reload = 1'b0;
        entry.level_dropped = 1'b0;
        pipeline.push_back(entry);
      end
      void'(toggled.pop_front());
    end

    // the lead bus in cycle t, kept for the wide bus and the compares
    lead_history.push_back(model_bus());
    if (lead_history.size() > LEAD_DELAY) void'(lead_history.pop_front());

    // cycle t + 1 by the rule without a sample, absorbs included
    for (int value = 0; value < NUM_VALUES; value++) begin
      total_t step;
      total_t absorb;
      step = t >= 4 ? nominal(t - 3) - nominal(t - 4) : '0;
      absorb = absorb_left[value] > ABSORB_STEP ? ABSORB_STEP : absorb_left[value];
      absorb_now[value] = absorb != 0;
      absorb_left[value] -= absorb;
      lead[value] = add_mod(lead[value], modulus(value) + step - absorb, value);
      apply_now[value] = 1'b0;
    end

    // compare in cycle s = c + 4, with the lead bus of cycle s, and apply in cycle n = c + 11
    expect_sample = 1'b0;
    expect_reload = 1'b0;
    expect_absorb = 1'b0;
    for (int index = 0; index < pipeline.size(); index++) begin
      if (pipeline[index].take + 4 == next) begin
        for (int value = 0; value < NUM_VALUES; value++) pipeline[index].compare[value] = lead[value];
        for (int tb = 0; tb < NUM_DOMAINS; tb++) pipeline[index].compare_epoch[tb] = lead_epoch[tb];
      end
    end
    settle_pending = 1'b0;
    while (pipeline.size() != 0 && pipeline[0].take + 11 == next) begin
      entry = pipeline.pop_front();
      if (entry.sample.uncertain) begin
        // held before a core reset: applied or not, as the design's o_sample of cycle n shows
        save_model();
        settle_pending = 1'b1;
      end
      apply_sample(entry, next);
    end

    // readiness: low from the cycle after a stale pulse, up when a reload reaches the wide bus with
    // the ready level high in every cycle from its take cycle on
    if (stale_prev) expect_ready = 1'b0;
    while (ready_watch.size() != 0 && ready_watch[0].take + 23 <= next) begin
      entry = ready_watch.pop_front();
      if (entry.take + 23 == next && entry.reload && !entry.level_dropped) expect_ready = 1'b1;
    end
    foreach (pipeline[index]) if (!sync_next) pipeline[index].level_dropped = 1'b1;
    foreach (ready_watch[index]) if (!sync_next) ready_watch[index].level_dropped = 1'b1;

    for (int value = 0; value < NUM_VALUES; value++) begin
      quiet_history[value].push_back(!apply_now[value] && !absorb_now[value]);
      if (quiet_history[value].size() > 25) void'(quiet_history[value].pop_front());
    end
  endtask

  // model state before an uncertain sample, restored when the design did not apply it
  bit settle_pending = 1'b0;
  total_t saved_lead[NUM_VALUES];
  total_t saved_absorb[NUM_VALUES];
  fz_epoch_t saved_epoch[NUM_DOMAINS];
  bit saved_first;
  bit saved_ready;
  int saved_counts[3];

  task automatic save_model();
    for (int value = 0; value < NUM_VALUES; value++) begin
      saved_lead[value] = lead[value];
      saved_absorb[value] = absorb_left[value];
    end
    for (int tb = 0; tb < NUM_DOMAINS; tb++) saved_epoch[tb] = lead_epoch[tb];
    saved_first = first_since_reset;
    saved_counts = '{samples_applied, reloads, absorbs};
  endtask

  task automatic restore_model();
    for (int value = 0; value < NUM_VALUES; value++) begin
      lead[value] = saved_lead[value];
      absorb_left[value] = saved_absorb[value];
      apply_now[value] = 1'b0;
      quiet_history[value][quiet_history[value].size()-1] = !absorb_now[value];
    end
    for (int tb = 0; tb < NUM_DOMAINS; tb++) lead_epoch[tb] = saved_epoch[tb];
    first_since_reset = saved_first;
    samples_applied = saved_counts[0];
    reloads = saved_counts[1];
    absorbs = saved_counts[2];
    void'(ready_watch.pop_back());
    expect_sample = 1'b0;
    expect_reload = 1'b0;
    expect_absorb = 1'b0;
  endtask

  task automatic apply_sample(input taken_t entry, input int n);
    signed_t lambda[NUM_VALUES];
    bit reload;
    bit outright[NUM_VALUES];
    reload = first_since_reset || entry.sample.reload;
    for (int value = 0; value < NUM_VALUES; value++) begin
      lambda[value] = difference(entry.compare[value], entry.sample.value[value], value);
      outright[value] = value >= 2 && entry.sample.epoch[value-2] != entry.compare_epoch[value-2];
      if (!outright[value] && lambda[value] >= signed_t'(LEAD_LIMIT)) reload = 1'b1;
    end
    expect_sample = 1'b1;
    expect_reload = reload;
    samples_applied++;
    if (reload) reloads++;
    for (int value = 0; value < NUM_VALUES; value++) begin
      total_t target;
      target = add_mod(entry.sample.value[value], modulus(value) + nominal(n - 4) - nominal(entry.take + 4 - 4), value);
      if (reload || outright[value] || lambda[value] <= 0) begin
        if (!reload && outright[value]) epoch_loads++;
        lead[value] = target;
        absorb_left[value] = '0;
        apply_now[value] = 1'b1;
      end else begin
        absorb_left[value] = total_t'(lambda[value]);
        expect_absorb = 1'b1;
      end
    end
    if (expect_absorb) absorbs++;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) lead_epoch[tb] = entry.sample.epoch[tb];
    first_since_reset = 1'b0;
    entry.reload = reload;
    ready_watch.push_back(entry);
  endtask

  // motion of the design's lead bus from cycle to cycle, by the model's sample and absorb cycles
  fz_time_bus_t motion_prev;
  int motion_cycle = -1;
  total_t lead_window[NUM_VALUES][$];

  task automatic check_motion(input int t);
    total_t now_value;
    signed_t moved;
    total_t step;
    bit epoch_moved;
    for (int value = 0; value < NUM_VALUES; value++) begin
      now_value = bus_value(lead_bus, value);
      if (motion_cycle == t - 1 && t >= 5) begin
        moved = difference(now_value, bus_value(motion_prev, value), value);
        epoch_moved = value >= 2 && lead_bus.epoch[value-2] != motion_prev.epoch[value-2];
        step = nominal(t - 4) - nominal(t - 5);
        checks++;
        if (moved < 0 && !expect_reload && !epoch_moved) begin
          fail($sformatf("wide cycle %0d: value %0d moved back by %0d units", t, value, -moved));
        end
        if (!apply_now[value] && (moved > signed_t'(step) || moved < signed_t'(step) - signed_t'(ABSORB_STEP))) begin
          fail($sformatf("wide cycle %0d: value %0d advanced %0d units outside a sample", t, value, moved));
        end
      end
      // 25 plain cycles make exactly 64 ns
      lead_window[value].push_back(now_value);
      if (lead_window[value].size() > 26) void'(lead_window[value].pop_front());
      if (lead_window[value].size() == 26 && quiet_history[value].size() == 25 && t >= 30) begin
        bit quiet = 1'b1;
        foreach (quiet_history[value][index]) quiet &= quiet_history[value][index];
        if (quiet) begin
          residue_checks++;
          if (difference(now_value, lead_window[value][0], value) != signed_t'(128'd1 << 38)) begin
            fail($sformatf("wide cycle %0d: value %0d advanced %0d units in 25 plain cycles", t, value,
                           difference(now_value, lead_window[value][0], value)));
          end
        end
      end
    end
    motion_prev = lead_bus;
    motion_cycle = t;
  endtask

  // bound of the wide bus against the core bus at every edge of either clock, while o_ready is high
  task automatic check_bound();
    signed_t error;
    signed_t widen;
    int rate_max;
    longint bound_max;
    if (ready !== 1'b1) core_reset_window = 1'b0;
    if (ready !== 1'b1 || done_r || core_reset_window) return;
    rate_max = 0;
    bound_max = 0;
    foreach (rate_history[index]) begin
      if (rate_history[index] > rate_max) rate_max = rate_history[index];
      if (bound_history[index] > bound_max) bound_max = bound_history[index];
    end
    widen = 39 * (signed_t'(rate_max) + signed_t'(bound_max));
    for (int value = 0; value < NUM_VALUES; value++) begin
      if (value >= 2 && time_bus.epoch[value-2] != core_bus.epoch[value-2]) continue;
      error = difference(bus_value(time_bus, value), bus_value(core_bus, value), value);
      bound_checks++;
      if (value < 2 && (error <= signed_t'(BOUND_LOW) || error >= signed_t'(BOUND_HIGH))) begin
        fail($sformatf("value %0d off the core bus by %0d units", value, error));
      end
      if (value >= 2 && (error <= signed_t'(BOUND_LOW) - widen || error >= signed_t'(BOUND_HIGH) + widen)) begin
        fail($sformatf("time base %0d off the core bus by %0d units, allowed %0d more", value - 2, error, widen));
      end
    end
  endtask

  always @(posedge core_clk or posedge wide_clk) begin
    #1;
    check_bound();
  end

  // directed runs: with the copy settled, a step of time base 1 or of all four, and after the sample
  // that carries it a reset of one domain for the given number of its own edges
  int directed_done = 0;
  int directed_checks = 0;
  int core_reset_edges = 0;
  int wide_reset_edges = 0;

  always @(posedge core_clk) if (!core_rst_n) core_reset_edges++;
  always @(posedge wide_clk) if (!wide_rst_n) wide_reset_edges++;

  task automatic directed_check(input bit ok, input string what);
    checks++;
    directed_checks++;
    if (!ok) fail($sformatf("directed run %0d: %s", directed_done, what));
  endtask

  task automatic directed_run(input bit wide, input int edges, input bit several);
    fz_epoch_t [NUM_DOMAINS-1:0] stepped;
    int quiet;
    int cycles;
    int edges_before;
    int sample_cycle;
    int ready_cycle;
    int after;
    int stale_after;
    int reload_after;
    int bound_start;
    longint reset_edge;

    // settled copy
    quiet = 0;
    cycles = 0;
    while (quiet < 40 && cycles < 400) begin
      @(negedge wide_clk);
      #1;
      quiet = ready === 1'b1 ? quiet + 1 : 0;
      cycles++;
    end
    directed_check(quiet == 40, "copy not ready before the step");

    // step, and the sample that carries it
    directed_amount = total_t'(draw(reset_state) % 5000) * NS + total_t'(draw(reset_state));
    @(posedge core_clk);
    #1;
    directed_steps = several ? '1 : NUM_DOMAINS'(2);
    wait (directed_steps == '0);
    for (int tb = 0; tb < NUM_DOMAINS; tb++) stepped[tb] = epoch[tb];
    directed_check(stepped[1] != '0, "no epoch on time base 1");
    cycles = 0;
    do begin
      @(negedge wide_clk);
      #1;
      cycles++;
    end while (lead_bus.epoch !== stepped && cycles < 100);
    directed_check(lead_bus.epoch === stepped && sample_pulse === 1'b1, "step not carried onto the lead bus by a sample");
    repeat (draw(reset_state) % 8) @(negedge wide_clk);
    #1;

    if (wide) begin
      // wide reset: both buses restart, and the first sample is a reload that readies the copy
      edges_before = wide_reset_edges;
      wide_reset_length = edges;
      wide_release_phase = -1;
      wide_reset_request = 1'b1;
      @(negedge wide_clk);
      #1;
      while (wide_rst_n === 1'b0) begin
        @(negedge wide_clk);
        #1;
      end
      directed_check(wide_reset_edges - edges_before == edges,
                     $sformatf("wide reset low at %0d edges, meant %0d", wide_reset_edges - edges_before, edges));
      sample_cycle = -1;
      ready_cycle = -1;
      for (int cycle = 0; cycle <= 60 && ready_cycle < 0; cycle++) begin
        if (cycle > 0) begin
          @(negedge wide_clk);
          #1;
        end
        if (sample_cycle < 0 && sample_pulse === 1'b1) begin
          sample_cycle = cycle;
          directed_check(reload_pulse === 1'b1, "first sample after a wide reset is no reload");
          directed_check(cycle >= 14, $sformatf("first sample applied in wide cycle %0d", cycle));
          directed_check(lead_bus.epoch === stepped, "first sample after a wide reset without the epochs");
        end
        if (sample_cycle < 0) begin
          directed_check(lead_bus.epoch === '0 && (cycle > 4 || lead_bus === '0),
                         $sformatf("lead bus in wide cycle %0d before the first sample", cycle));
        end
        if (cycle < 12) directed_check(time_bus === '0, $sformatf("time bus in wide cycle %0d", cycle));
        if (ready === 1'b1) ready_cycle = cycle;
      end
      directed_check(sample_cycle >= 0 && ready_cycle == sample_cycle + 12 && ready_cycle <= 46,
                     $sformatf("ready rose in wide cycle %0d, reload in %0d", ready_cycle, sample_cycle));
      directed_check(time_bus.epoch === stepped, "wide bus without the epochs as ready rises");
    end else begin
      // core reset: the copy runs on, goes stale, and is readied by the reload after the reset
      edges_before = core_reset_edges;
      @(posedge core_clk);
      #1;
      core_reset_length = 1;
      core_reset_request = 1'b1;
      @(posedge core_clk);
      reset_edge = $time;
      #1;
      after = 0;
      stale_after = -1;
      reload_after = -1;
      ready_cycle = -1;
      for (int cycle = 0; cycle < 80 && ready_cycle < 0; cycle++) begin
        @(negedge wide_clk);
        #1;
        if (wide_edge_prev > reset_edge) after++;
        if (after == 0) continue;
        if (stale_after < 0 && stale_pulse === 1'b1) begin
          stale_after = after;
          directed_check(after <= 3, $sformatf("stale in the cycle of wide edge %0d after the core reset", after));
        end
        if (stale_after >= 0 && after == stale_after + 1) directed_check(ready === 1'b0, "ready high after stale");
        if (reload_after < 0 && sample_pulse === 1'b1 && lead_bus.epoch === '0) begin
          reload_after = after;
          directed_check(reload_pulse === 1'b1, "first sample after a core reset is no reload");
        end
        if (reload_after < 0) begin
          directed_check(lead_bus.epoch === stepped && lead_bus.count != '0, "copy did not run on through a core reset");
        end
        if (stale_after >= 0 && after > stale_after + 1 && ready === 1'b1) begin
          ready_cycle = after;
          directed_check(reload_after >= 0 && after == reload_after + 12 && time_bus.epoch === '0,
                         $sformatf("ready rose at wide edge %0d, reload at %0d", after, reload_after));
          directed_check(wide_edge_prev - reset_edge <= 18 * CORE_CLOCK + 25 * WIDE_CLOCK,
                         $sformatf("ready rose %0d fs after the core reset", wide_edge_prev - reset_edge));
        end
      end
      directed_check(core_reset_edges - edges_before == 1 && core_rst_n === 1'b1,
                     $sformatf("core reset low at %0d edges", core_reset_edges - edges_before));
      directed_check(stale_after > 0 && ready_cycle > 0, "core reset not seen or copy not readied");
    end

    // the copy within its bound from the first sample after the reset
    bound_start = bound_checks;
    repeat (48) @(negedge wide_clk);
    #1;
    directed_check(ready === 1'b1 && bound_checks > bound_start, "copy not held to its bound after the reset");
    directed_done++;
  endtask

  initial begin
    o_checks = 0;
    o_errors = 0;
    wait (done_r);
    if (resets_core == 0 || resets_wide == 0 || resets_both == 0 || absorbs == 0 || epoch_loads == 0 ||
        reloads < resets_core + resets_wide + resets_both || stales < resets_core || residue_checks == 0 ||
        bound_checks == 0 || steps_done == 0 || sets_done == 0 || slews_done == 0 ||
        directed_done != DIRECTED_RUNS) begin
      fail("stimulus too thin");
    end
    $display("tb_wide_time: case %0d (periods %0d/%0d fs): %0d samples, %0d reloads, %0d absorbs, %0d epoch loads, %0d stale, uncertain %0d taken %0d dropped, %0d bound checks, %0d residue checks, resets %0d/%0d/%0d, commands %0d/%0d/%0d/%0d",
             CASE_INDEX, CORE_CLOCK, WIDE_CLOCK, samples_applied, reloads, absorbs, epoch_loads, stales,
             uncertain_taken, uncertain_dropped, bound_checks, residue_checks, resets_core, resets_wide,
             resets_both, rates_done, steps_done, sets_done, slews_done);
    $display("tb_wide_time: case %0d: %0d directed resets after a stepped sample, %0d checks", CASE_INDEX,
             directed_done, directed_checks);
    o_checks = checks;
    o_errors = errors;
    o_phases = phases_hit;
  end

endmodule

module tb_wide_time;
  import fz_cdc_tb_pkg::*;

  timeunit 1fs; timeprecision 1fs;

  localparam int NUM_CASES = 5;
  localparam int CYCLES = 30_000;
  localparam int DIRECTED_CYCLES = 3_000;

  localparam longint CASE_WIDE_PERIOD[NUM_CASES] = '{
      WIDE_PERIOD, WIDE_PERIOD, WIDE_PERIOD, WIDE_PERIOD_FAST, WIDE_PERIOD_SLOW
  };
  localparam bit CASE_ALIGNED[NUM_CASES] = '{1, 0, 0, 0, 0};

  int seed;
  int checks[NUM_CASES];
  int errors[NUM_CASES];
  bit done[NUM_CASES];
  bit [15:0] phases[NUM_CASES];
  bit [15:0] phases_all;
  int total;
  bit all_done;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  for (genvar index = 0; index < NUM_CASES; index++) begin : g_case
    tb_wide_time_case #(
        .CASE_INDEX(index),
        .CORE_CLOCK(CORE_PERIOD),
        .WIDE_CLOCK(CASE_WIDE_PERIOD[index]),
        .ALIGNED   (CASE_ALIGNED[index]),
        .CYCLES    (CYCLES)
    ) u_case (
        .i_seed  (seed),
        .o_checks(checks[index]),
        .o_errors(errors[index]),
        .o_done  (done[index]),
        .o_phases(phases[index])
    );
  end

  // cycle watchdog on a clock of its own
  logic watch_clk = 1'b0;
  int watch_cycles = 0;
  always #(CORE_PERIOD / 2) watch_clk = ~watch_clk;
  always @(posedge watch_clk) begin
    watch_cycles <= watch_cycles + 1;
    if (watch_cycles > CYCLES + DIRECTED_CYCLES + 2_000) $fatal(1, "tb_wide_time: watchdog expired");
  end

  initial begin
    all_done = 1'b0;
    while (!all_done) begin
      #(CORE_PERIOD);
      all_done = 1'b1;
      for (int index = 0; index < NUM_CASES; index++) if (!done[index]) all_done = 1'b0;
    end
    #(CORE_PERIOD);
    total = 0;
    phases_all = '0;
    for (int index = 0; index < NUM_CASES; index++) begin
      total += checks[index];
      phases_all |= phases[index];
    end
    for (int index = 0; index < NUM_CASES; index++) begin
      if (errors[index] != 0) $fatal(1, "tb_wide_time: case %0d failed %0d checks", index, errors[index]);
    end
    // every phase of the sample period at the end of a wide reset
    if (phases_all != 16'hFFFF) $fatal(1, "tb_wide_time: wide resets ended at phases %b only", phases_all);
    $display("tb_wide_time: %0d checks passed", total);
    $finish;
  end

endmodule
