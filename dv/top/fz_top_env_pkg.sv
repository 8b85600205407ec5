package fz_top_env_pkg;

  import fz_pkg::*;
  import fz_frame_pkg::*;
  import fz_env_pkg::*;
  import fz_tb_util_pkg::*;
  import fz_model_pkg::*;

  localparam int PORTS = 8;

  // post-reset drain window: the registers chapter's length, which the block keeps by default, and
  // the short one that the testbench builds the block with
  localparam int DEFAULT_RESET_DRAIN = 1 << 19;
  localparam int SHORT_RESET_DRAIN = 1024;

  // block outputs as the testbench samples them at a clock edge
  typedef struct {
    fz_xgmii_t    mac_rx[PORTS];
    fz_xgmii_t    pcs_tx[PORTS];
    bit           cpu_in_ready;
    fz_beat_t     cpu_out;
    fz_axil_rsp_t axil;
    bit           irq;
    logic [3:0]   pps;
  } fz_top_out_t;

  // block inputs for the next edge
  typedef struct {
    bit           rst_n;
    fz_xgmii_t    pcs_rx[PORTS];
    fz_xgmii_t    mac_tx[PORTS];
    fz_beat_t     cpu_in;
    bit           cpu_out_ready;
    fz_axil_req_t axil;
    bit           pps;
    logic [1:0]   event_in;
  } fz_top_in_t;

  // a frame observed at an output, with its cycle and where it came from
  class fz_seen;
    string where;
    int port;
    fz_bytes_t data;
    longint unsigned cycle;
    int pcap_index;
  endclass

  typedef class fz_top_env;

  // time bus against the time unit's rules: exact free-running time and count, domains that
  // never run backward, and domains equal to the free-running time until the first command.
  // A domain's epoch may change only by one, in the step cycle of a command that pulsed
  // o_phase_change ten cycles before, and its time must grow in every other cycle.
  class fz_time_checker;
    fz_checker checks;
    bit domains_follow_free = 1;
    fz_time_bus_t last;
    bit have_last;
    int cycles_checked;
    int faults;
    logic [NUM_DOMAINS-1:0] step_allowed[longint];
    int steps_seen;
    int phase_changes;

    function new(fz_checker checks);
      this.checks = checks;
    endfunction

    function void sample (fz_time_bus_t bus, longint signed cycle);
      u128_t expected = free_total(cycle);
      bit ok = 1;
      if (cycle < 0) return;
      ok &= bus.free_time == time_norm(expected);
      ok &= count_total(bus.count) == expected % (u128_t'(1) << 80);
      for (int i = 0; i < NUM_DOMAINS; i++) begin
        ok &= bus.dom[i].ns < 30'd1_000_000_000;
        if (domains_follow_free) ok &= bus.dom[i] == bus.free_time && bus.epoch[i] == 0;
        if (have_last && cycle > 5 && bus.epoch[i] == last.epoch[i])
          ok &= time_total(bus.dom[i]) > time_total(last.dom[i]);
        if (have_last && cycle > 5 && bus.epoch[i] != last.epoch[i]) begin
          ok &= step_allowed.exists(cycle) && step_allowed[cycle][i] && bus.epoch[i] == fz_epoch_t'(last.epoch[i] + 1);
          steps_seen++;
        end
      end
      if (step_allowed.exists(cycle)) step_allowed.delete(cycle);
      if (!ok) begin
        faults++;
        if (faults <= 5)
          checks.check(0, $sformatf(
                       "time bus in cycle %0d: free %p count %p dom0 %p", cycle, bus.free_time, bus.count, bus.dom[0]));
      end
      last = bus;
      have_last = cycle >= 0;
      cycles_checked++;
    endfunction

    // a step or set-time taken in cycle a pulses o_phase_change in a + 1 and shows in a + 11
    function void phase_change(logic [NUM_DOMAINS-1:0] pulses, longint signed cycle);
      if (cycle < 0 || pulses == 0) return;
      phase_changes++;
      if (step_allowed.exists(cycle + 10)) step_allowed[cycle+10] |= pulses;
      else step_allowed[cycle+10] = pulses;
    endfunction

    function void reset();
      step_allowed.delete();
      have_last = 0;
    endfunction

    function void finish();
      checks.note(
          $sformatf(
          "time bus: %0d cycles, %0d epoch changes, %0d phase changes", cycles_checked, steps_seen, phase_changes));
      checks.check(faults == 0 && cycles_checked > 0, $sformatf(
                   "time bus followed the time unit's rules in %0d cycles (%0d faults, %0d epoch changes, %0d phase changes)",
                   cycles_checked,
                   faults,
                   steps_seen,
                   phase_changes
                   ));
    endfunction
  endclass

  // store-and-forward switch: ptp of a transparent domain is flooded, other ptp is trapped to
  // the cpu port, data goes by destination, and generated frames leave by their side band
  class fz_switch;
    fz_top_env env;
    int handled[PORTS];
    int trap_delay = 16;
    int forward_delay_min = 16;
    int forward_delay_max = 400;
    bit flood_domain[256];
    bit [PORTS-1:0] flood_mask = '1;
    int fixed_delay = -1;
    int generated_delay = 1;
    int forwarded;
    int trapped;
    int dropped_bad;
    int sent_from_cpu;
    int cpu_handled;
    fz_stream_frame cpu_log[$];

    function new(fz_top_env env);
      this.env = env;
    endfunction

    static function void push_ptp_first(fz_xgmii_gen gen, fz_xgmii_frame frame);
      int position = gen.queue.size();
      foreach (gen.queue[i]) begin
        fz_bytes_t body = gen.queue[i].data;
        fz_parsed  parsed;
        repeat (4) void'(body.pop_back());
        parsed = parse_frame(body);
        if (!parsed.is_ptp) begin
          position = i;
          break;
        end
      end
      gen.queue.insert(position, frame);
    endfunction

    function void step(longint unsigned edge_number);
      for (int p = 0; p < env.num_ports; p++) begin
        while (handled[p] < env.mac_rx_mon[p].frames.size()) begin
          fz_xgmii_frame frame = env.mac_rx_mon[p].frames[handled[p]];
          fz_bytes_t body = frame.data;
          fz_parsed parsed;
          handled[p]++;
          if (frame.error_char || !frame.terminated || !fcs_ok(body)) begin
            dropped_bad++;
            continue;
          end
          repeat (4) void'(body.pop_back());
          parsed = parse_frame(body);
          if (parsed.is_ptp && flood_domain[parsed.ptp.domain]) begin
            for (int q = 0; q < env.num_ports; q++) begin
              fz_xgmii_frame copy;
              if (q == p || !flood_mask[q]) continue;
              copy = new();
              copy.data = body;
              append_fcs(copy.data);
              copy.not_before = edge_number +
                  ((fixed_delay >= 0) ? fixed_delay : $urandom_range(forward_delay_min, forward_delay_max));
              copy.tag = 1000 * p + handled[p];
              push_ptp_first(env.tx_gen[q], copy);
              forwarded++;
            end
          end else if (parsed.is_ptp) begin
            fz_stream_frame trap = new();
            trap.data = body;
            trap.port = p;
            trap.not_before = edge_number + trap_delay;
            env.cpu_in.push(trap);
            trapped++;
          end
        end
      end

      // generated frames out of the port in their side band, ptp ahead of data
      while (cpu_handled < env.cpu_out.frames.size()) begin
        fz_stream_frame frame = env.cpu_out.frames[cpu_handled];
        fz_xgmii_frame  copy = new();
        cpu_handled++;
        copy.data = frame.data;
        append_fcs(copy.data);
        copy.not_before = edge_number + generated_delay;
        if (frame.port < env.num_ports) push_ptp_first(env.tx_gen[frame.port], copy);
        sent_from_cpu++;
      end
    endfunction
  endclass

  class fz_top_env;
    string name;
    fz_checker checks;

    // build of the block under test
    int num_ports = PORTS;
    bit use_tc = 1;
    bit use_p2p = 1;
    bit use_ipv6 = 1;

    fz_xgmii_gen rx_gen[PORTS];
    fz_xgmii_gen tx_gen[PORTS];
    fz_xgmii_mon rx_in_mon[PORTS];
    fz_xgmii_mon tx_in_mon[PORTS];
    fz_xgmii_mon mac_rx_mon[PORTS];
    fz_xgmii_mon pcs_tx_mon[PORTS];
    fz_stream_src cpu_in;
    fz_stream_sink cpu_out;
    fz_axil_host host;
    fz_time_history time_bus;
    fz_pps_source pps_source;

    // pin levels of the 1PPS input and the two event inputs from an edge on, when a testbench draws them
    bit input_levels_on;
    bit [2:0] input_levels[longint unsigned];
    bit [2:0] input_level_now;

    fz_pcap pcap_xgmii;
    fz_pcap pcap_cpu;
    int xgmii_bad[$];
    string xgmii_bad_reason[$];

    // word traces for the exact delay-line comparison
    bit trace_words;
    logic [NUM_DOMAINS-1:0] pps_words[longint unsigned];
    fz_xgmii_t rx_in_words[PORTS][$];
    fz_xgmii_t tx_in_words[PORTS][$];
    fz_xgmii_t rx_out_words[PORTS][$];
    fz_xgmii_t tx_out_words[PORTS][$];
    bit rst_words[$];
    fz_beat_t cpu_out_beats[$];
    longint unsigned cpu_out_beat_edges[$];
    bit access_after_reset;
    logic [15:0] access_address;
    bit cpu_in_after_reset;
    bit cpu_in_abandon_at_reset;
    fz_bytes_t cpu_in_first_frame;
    // offered in the first cycle after each reset: one frame per XGMII input and AXI4-Lite accesses
    fz_bytes_t rx_after_reset[PORTS];
    fz_bytes_t tx_after_reset[PORTS];
    fz_axil_op_t axil_after_reset[$];
    longint unsigned release_edges[$];
    int cut_frames;

    longint unsigned edge_count;
    longint signed last_reset_edge = -1;
    bit rst_n;
    int reset_cycles_left;
    fz_top_in_t in_r;
    bit cpu_out_ready_r;
    fz_beat_t cpu_in_beat_r;
    int mac_rx_handled[PORTS];
    int pcs_tx_handled[PORTS];
    int cpu_out_handled;
    fz_seen emitted[$];
    fz_time_checker time_checker;
    fz_switch switch_model;
    bit check_time;
    bit use_switch;
    bit reset_seen_prev;
    bit outputs_defined;
    bit reset_checks_armed;
    int reset_violations;
    int follow_ups_checked;
    int transparent_checked;
    longint unsigned reset_drain_cycles = DEFAULT_RESET_DRAIN;
    // start edges of input frames that a test's model says the edit engine refused a request set;
    // such a frame leaves unedited with its FCS inverted
    bit refused_rx[PORTS][longint unsigned];
    bit refused_tx[PORTS][longint unsigned];

    // an idle environment belongs to a test module that shares the build but does not run
    function new(string name, string outdir, bit idle = 0);
      this.name = name;
      num_ports = fz_build::num_ports;
      use_tc = fz_build::use_tc;
      use_p2p = fz_build::use_p2p;
      use_ipv6 = fz_build::use_ipv6;
      checks = new(name);
      foreach (rx_gen[p]) begin
        rx_gen[p] = new();
        tx_gen[p] = new();
        rx_in_mon[p] = new($sformatf("pcs_rx[%0d]", p));
        tx_in_mon[p] = new($sformatf("mac_tx[%0d]", p));
        mac_rx_mon[p] = new($sformatf("mac_rx[%0d]", p));
        pcs_tx_mon[p] = new($sformatf("pcs_tx[%0d]", p));
        // input frames are kept by the input monitors
        rx_gen[p].record_sent = 0;
        tx_gen[p].record_sent = 0;
      end
      cpu_in = new();
      cpu_out = new("cpu_out");
      host = new();
      time_bus = new();
      pps_source = new();
      pps_source.schedule(64'hFFFF_FFFF_FFFF);
      if (!idle) begin
        pcap_xgmii = new({outdir, "/", name, "_xgmii.pcap"});
        pcap_cpu   = new({outdir, "/", name, "_cpu.pcap"});
      end
      rst_n = 0;
      reset_cycles_left = 8;
      time_checker = new(checks);
      switch_model = new(this);
    endfunction

    // spec cycle number of the value sampled or driven at an edge
    function longint signed cycle_of(longint unsigned edge_number);
      return longint'(edge_number) - last_reset_edge - 1;
    endfunction

    function void assert_reset(int cycles);
      rst_n = 0;
      reset_cycles_left = cycles;
    endfunction

    function bit in_reset();
      return !rst_n;
    endfunction

    function fz_top_in_t tick(fz_top_out_t outs, fz_time_bus_t bus, bit bus_valid,
                              logic [NUM_DOMAINS-1:0] phase_change = '0);
      fz_top_in_t ins;
      longint unsigned sample_edge = edge_count + 1;

      // outputs of the cycle that ends at this edge
      if (bus_valid && outputs_defined) begin
        time_bus.record(bus, edge_count);
        if (trace_words) pps_words[edge_count] = outs.pps;
        if (check_time && in_r.rst_n) begin
          time_checker.phase_change(phase_change, cycle_of(edge_count));
          time_checker.sample(bus, cycle_of(edge_count));
        end
      end
      if (!in_r.rst_n) time_checker.reset();
      for (int p = 0; p < num_ports; p++) begin
        if (outputs_defined) begin
          mac_rx_mon[p].sample(outs.mac_rx[p], edge_count);
          pcs_tx_mon[p].sample(outs.pcs_tx[p], edge_count);
        end
        if (trace_words) begin
          rx_out_words[p].push_back(outs.mac_rx[p]);
          tx_out_words[p].push_back(outs.pcs_tx[p]);
        end
      end
      if (outputs_defined) cpu_out.sample(outs.cpu_out, cpu_out_ready_r, edge_count);
      if (reset_seen_prev) outputs_defined = 1;
      // the first reset cycle after power-up may show state from before any reset
      if (reset_seen_prev && !in_r.rst_n) begin
        if (reset_checks_armed) check_reset_outputs(outs);
        reset_checks_armed = 1;
      end
      reset_seen_prev = !in_r.rst_n;
      if (in_r.rst_n == 0) last_reset_edge = edge_count;

      // inputs for the next edge
      if (outputs_defined && outs.cpu_out.valid && cpu_out_ready_r) begin
        cpu_out_beats.push_back(outs.cpu_out);
        cpu_out_beat_edges.push_back(edge_count);
      end
      if (reset_cycles_left > 0) begin
        reset_cycles_left--;
        rst_n = reset_cycles_left == 0;
        if (rst_n) reset_released();
      end
      ins.rst_n = rst_n;
      if (trace_words) rst_words.push_back(rst_n);
      for (int p = 0; p < num_ports; p++) begin
        ins.pcs_rx[p] = rx_gen[p].next(sample_edge);
        ins.mac_tx[p] = tx_gen[p].next(sample_edge);
        rx_in_mon[p].sample(ins.pcs_rx[p], sample_edge);
        tx_in_mon[p].sample(ins.mac_tx[p], sample_edge);
        if (trace_words) begin
          rx_in_words[p].push_back(ins.pcs_rx[p]);
          tx_in_words[p].push_back(ins.mac_tx[p]);
        end
      end
      ins.cpu_in = cpu_in.next(outs.cpu_in_ready, sample_edge);
      ins.cpu_out_ready = cpu_out.ready();
      ins.axil = host.next(outs.axil, edge_count);
      if (input_levels_on) begin
        if (input_levels.exists(sample_edge)) input_level_now = input_levels[sample_edge];
        ins.pps = input_level_now[0];
        ins.event_in = input_level_now[2:1];
      end else begin
        ins.pps = pps_source.level(sample_edge);
        ins.event_in = 0;
      end
      cpu_out_ready_r = ins.cpu_out_ready;
      in_r = ins;
      for (int p = 0; p < num_ports; p++) begin
        attach_capture(rx_in_mon[p]);
        attach_capture(tx_in_mon[p]);
        attach_capture(mac_rx_mon[p]);
        attach_capture(pcs_tx_mon[p]);
      end
      collect();
      if (use_switch) switch_model.step(edge_count);
      edge_count++;
      return ins;
    endfunction

    // the next edge is the first one that samples reset high
    function void reset_released();
      release_edges.push_back(edge_count + 1);
      host.abandon();
      if (cpu_in_abandon_at_reset) cpu_in.abandon();
      if (access_after_reset) host.read(access_address, 1);
      if (cpu_in_after_reset) begin
        fz_stream_frame frame = new();
        frame.data = cpu_in_first_frame;
        frame.port = 0;
        frame.not_before = edge_count + 1;
        frame.tag = 1;
        cpu_in.queue.push_front(frame);
      end
      for (int i = axil_after_reset.size() - 1; i >= 0; i--) host.queue.push_front(axil_after_reset[i]);
      for (int p = 0; p < PORTS; p++) begin
        if (rx_after_reset[p].size() != 0) queue_first(rx_gen[p], rx_after_reset[p]);
        if (tx_after_reset[p].size() != 0) queue_first(tx_gen[p], tx_after_reset[p]);
      end
    endfunction

    local function void queue_first(fz_xgmii_gen gen, fz_bytes_t data);
      fz_xgmii_frame frame = new();
      frame.data = data;
      frame.not_before = edge_count + 1;
      gen.queue.push_front(frame);
    endfunction

    // bus value of the cycle before a start character, the shims' capture register
    function void attach_capture(fz_xgmii_mon mon);
      if (mon.current != null && !mon.current.has_capture && time_bus.has(mon.current.start_cycle - 1)) begin
        mon.current.capture = time_bus.at(mon.current.start_cycle - 1);
        mon.current.has_capture = 1;
      end
    endfunction

    // outputs in a cycle whose starting edge sampled reset low
    function void check_reset_outputs(fz_top_out_t outs);
      bit ok = 1;
      ok &= !outs.cpu_in_ready && !outs.cpu_out.valid;
      ok &= !outs.axil.awready && !outs.axil.wready && !outs.axil.arready;
      ok &= !outs.axil.bvalid && !outs.axil.rvalid;
      ok &= !outs.irq && outs.pps == 0;
      for (int p = 0; p < num_ports; p++) begin
        ok &= reset_word_ok(outs.mac_rx[p]);
        ok &= reset_word_ok(outs.pcs_tx[p]);
      end
      checks.check(ok, $sformatf(
                   "outputs quiet in reset at edge %0d (cpu ready %b valid %b, axil %p, irq %b pps %b, mac_rx[0] %09h pcs_tx[0] %09h)",
                   edge_count,
                   outs.cpu_in_ready,
                   outs.cpu_out.valid,
                   outs.axil,
                   outs.irq,
                   outs.pps,
                   outs.mac_rx[0],
                   outs.pcs_tx[0]
                   ));
    endfunction

    // idle, or the error word that closes a frame cut by reset
    static function bit reset_word_ok(fz_xgmii_t word);
      return word == XGMII_IDLE_WORD || (word.ctrl[0] && word.data[7:0] == 8'hFE && word.ctrl == 4'hF);
    endfunction

    // moves finished output frames into the pcap and the emitted list
    function void collect();
      for (int p = 0; p < num_ports; p++) begin
        while (mac_rx_handled[p] < mac_rx_mon[p].frames.size()) begin
          record("mac_rx", p, mac_rx_mon[p].frames[mac_rx_handled[p]]);
          mac_rx_handled[p]++;
        end
        while (pcs_tx_handled[p] < pcs_tx_mon[p].frames.size()) begin
          record("pcs_tx", p, pcs_tx_mon[p].frames[pcs_tx_handled[p]]);
          pcs_tx_handled[p]++;
        end
      end
      while (cpu_out_handled < cpu_out.frames.size()) begin
        fz_stream_frame frame = cpu_out.frames[cpu_out_handled];
        fz_seen seen = new();
        seen.where = "cpu_out";
        seen.port  = frame.port;
        seen.data  = frame.data;
        seen.cycle = frame.first_cycle;
        pcap_cpu.write(frame.data, cycle_ns(frame.first_cycle));
        seen.pcap_index = pcap_cpu.count;
        emitted.push_back(seen);
        cpu_out_handled++;
      end
    endfunction

    local function void record(string where, int port, fz_xgmii_frame frame);
      fz_seen seen = new();
      seen.where = where;
      seen.port  = port;
      seen.data  = frame.data;
      seen.cycle = frame.start_cycle;
      pcap_xgmii.write(frame.data, cycle_ns(frame.start_cycle));
      seen.pcap_index = pcap_xgmii.count;
      frame.tag = pcap_xgmii.count;
      emitted.push_back(seen);
      // framing faults are judged by the tests against the model, not by the pcap check
      if (frame.error_char || !frame.terminated)
        mark_bad_xgmii(pcap_xgmii.count, $sformatf("%s[%0d] ends in an XGMII error", where, port));
    endfunction

    function void note_cut(int count);
      cut_frames += count;
    endfunction

    function longint unsigned first_release();
      return release_edges.size() != 0 ? release_edges[0] : 0;
    endfunction

    // the testbench made this emitted frame faulty on purpose
    function void mark_bad_xgmii(int index, string reason);
      xgmii_bad.push_back(index);
      xgmii_bad_reason.push_back(reason);
    endfunction

    function void queue_rx(int port, fz_bytes_t data_with_fcs, int gap = 0, int tag = 0,
                           longint unsigned not_before = 0);
      fz_xgmii_frame frame = new();
      frame.data = data_with_fcs;
      frame.gap_request = gap;
      frame.tag = tag;
      frame.not_before = not_before;
      rx_gen[port].push(frame);
    endfunction

    function void queue_tx(int port, fz_bytes_t data_with_fcs, int gap = 0, int tag = 0,
                           longint unsigned not_before = 0);
      fz_xgmii_frame frame = new();
      frame.data = data_with_fcs;
      frame.gap_request = gap;
      frame.tag = tag;
      frame.not_before = not_before;
      tx_gen[port].push(frame);
    endfunction

    function bit inputs_idle();
      for (int p = 0; p < num_ports; p++) if (rx_gen[p].busy() || tx_gen[p].busy()) return 0;
      return !cpu_in.busy() && host.idle();
    endfunction

    // register fields that the invariants need, replayed from the writes completed since the
    // last reset and before an edge
    function fz_cfg_t config_at(longint unsigned edge_number);
      fz_cfg_t cfg = '0;
      longint unsigned since = 0;
      foreach (release_edges[i]) if (release_edges[i] <= edge_number) since = release_edges[i];
      for (int t = 0; t < NUM_DOMAINS; t++) cfg.tb[t].domain = 8'(t);
      cfg.global_cfg.drain_cycles = 32'h0008_0000;
      foreach (host.done[i]) begin
        fz_axil_done_t access = host.done[i];
        if (access.op.write && access.cycle >= since && access.cycle < edge_number)
          apply_write(cfg, access.op.addr, access.op.data);
      end
      return cfg;
    endfunction

    function void apply_write(ref fz_cfg_t cfg, input logic [15:0] addr, input logic [31:0] data);
      int block = (addr - 16'h0400) / 16'h80;
      int offset = addr % 16'h80;
      if (addr == 16'h0020) cfg.global_cfg.clock_id[63:32] = data;
      else if (addr == 16'h0024) cfg.global_cfg.clock_id[31:0] = data;
      else if (addr == 16'h002C) cfg.global_cfg.drain_cycles = data;
      else if (addr >= 16'h0400 && addr < 16'h0600) begin
        if (offset == 16'h00) {cfg.tb[block].map_valid, cfg.tb[block].domain} = data[8:0];
        if (offset == 16'h04 && use_tc) cfg.tb[block].tc_mode = fz_tc_mode_e'(data[1:0]);
      end else if (addr >= 16'h0800 && addr < 16'h0800 + 16'h80 * num_ports) begin
        int port = (addr - 16'h0800) / 16'h80;
        case (offset)
          16'h00: begin
            cfg.port[port].enable = data[0];
            cfg.port[port].sw_timestamps = data[1];
            cfg.port[port].peer_enable = data[2] && use_p2p;
            cfg.port[port].peer_two_step = data[3] && use_p2p;
          end
          16'h08:  cfg.port[port].rx_latency = data;
          16'h0C:  cfg.port[port].tx_latency = data;
          16'h10:  cfg.port[port].asymmetry = data;
          default: ;
        endcase
      end else if (addr >= 16'h0C00 && addr < 16'h0C00 + 16'h80 * num_ports && addr % 16'h20 == 0) begin
        int context_index = (addr - 16'h0C00) / 16'h20;
        cfg.ctx[context_index/NUM_DOMAINS][context_index%NUM_DOMAINS].role = fz_role_e'(data[1:0]);
      end
    endfunction

    // a drain window may cover the frame that starts at this edge: the post-reset window, or a
    // write that starts the window of the time base, with a margin for the write's own latency
    function bit drain_possible(longint unsigned edge_number, int tb);
      longint unsigned since = 0;
      foreach (release_edges[i]) if (release_edges[i] <= edge_number) since = release_edges[i];
      if (edge_number < since + reset_drain_cycles + 64) return 1;
      foreach (host.done[i]) begin
        fz_axil_done_t access = host.done[i];
        logic [15:0] addr = access.op.addr;
        bit starts = 0;
        if (!access.op.write || access.cycle < since || access.cycle > edge_number + 64) continue;
        if (addr == 16'h0400 + 16'h80 * tb + 16'h04) starts = 1;
        if (addr >= 16'h0C00 && addr < 16'h1000 && addr % 16'h20 == 0 && ((addr - 16'h0C00) / 16'h20) % NUM_DOMAINS == tb)
          starts = 1;
        if (starts && access.cycle + config_at(access.cycle).global_cfg.drain_cycles + 64 >= edge_number) return 1;
      end
      return 0;
    endfunction

    // every Follow_Up that the block generates: preciseOriginTimestamp plus correctionField is the
    // egress time of its Sync on the link, fraction included
    function void check_follow_ups();
      int checked = 0;
      foreach (cpu_out.frames[i]) begin
        fz_stream_frame frame = cpu_out.frames[i];
        fz_bytes_t data = frame.data;
        fz_parsed follow_up = parse_frame(data);
        fz_cfg_t cfg;
        fz_xgmii_frame sync_frame;
        fz_ptp_msg sync;
        int tb;
        s128_t total;
        s128_t egress;
        if (!follow_up.is_ptp || follow_up.ptp.msg_type != 4'h8 || frame.port >= num_ports || frame.abort) continue;
        cfg = config_at(frame.first_cycle);
        if ({follow_up.ptp.clock_id, follow_up.ptp.port_num} != {cfg.global_cfg.clock_id, 16'(frame.port + 1)})
          continue;
        foreach (pcs_tx_mon[frame.port].frames[k]) begin
          fz_xgmii_frame candidate = pcs_tx_mon[frame.port].frames[k];
          fz_bytes_t body = candidate.data;
          fz_parsed parsed;
          if (candidate.start_cycle >= frame.first_cycle || !candidate.has_capture) continue;
          repeat (4) void'(body.pop_back());
          parsed = parse_frame(body);
          if (parsed.is_ptp && parsed.ptp.msg_type == 4'h0 && parsed.ptp.two_step() &&
              parsed.ptp.sequence_id == follow_up.ptp.sequence_id && parsed.ptp.domain == follow_up.ptp.domain &&
              {parsed.ptp.clock_id, parsed.ptp.port_num} == {follow_up.ptp.clock_id, follow_up.ptp.port_num}) begin
            sync_frame = candidate;
            sync = parsed.ptp;
          end
        end
        tb = map_domain(cfg, follow_up.ptp.domain);
        total = (s128_t'(follow_up.ptp.ts_sec) * 1_000_000_000 + s128_t'(follow_up.ptp.ts_ns)) * 65536 +
            s128_t'(follow_up.ptp.correction);
        if (sync_frame != null && tb >= 0)
          egress = ts_units(
              ts_from_units(time_units(sync_frame.capture.dom[tb]) + s128_t'(cfg.port[frame.port].tx_latency))
          );
        checks.check(sync_frame != null && tb >= 0 && total == egress, $sformatf(
                     "Follow_Up %0d of port %0d: preciseOriginTimestamp plus correctionField %s its Sync's egress time",
                     follow_up.ptp.sequence_id,
                     frame.port,
                     sync_frame == null ? "has no Sync on the link for" : "equals"
                     ));
        checked++;
      end
      follow_ups_checked = checked;
    endfunction

    // runts and frames with error characters are judged word by word by the tests that send them,
    // against the edit engine's rules for short frames and request sets
    static function fz_bytes_t fcs_inverted(fz_bytes_t data);
      for (int k = 1; k <= 4 && k <= data.size(); k++) data[data.size()-k] ^= 8'hFF;
      return data;
    endfunction

    static function bit whole_frame(fz_xgmii_frame frame);
      return frame.terminated && !frame.error_char && frame.data.size() >= 64;
    endfunction

    // every transparent frame gains exactly its residence: on receive the model's edit with the
    // ingress count, on transmit the model's edit with the egress count, every other byte kept
    function void check_transparent();
      fz_rx_model rx_model = new();
      fz_tx_model tx_model = new();
      int checked = 0;
      for (int p = 0; p < num_ports; p++) begin
        int inputs[longint unsigned];
        foreach (rx_in_mon[p].frames[i]) inputs[rx_in_mon[p].frames[i].start_cycle] = i;
        foreach (mac_rx_mon[p].frames[i]) begin
          fz_xgmii_frame seen = mac_rx_mon[p].frames[i];
          fz_xgmii_frame sent;
          fz_bytes_t data;
          fz_cfg_t cfg;
          fz_rx_result rx;
          if (!inputs.exists(seen.start_cycle - SHIM_LATENCY)) continue;
          sent = rx_in_mon[p].frames[inputs[seen.start_cycle-SHIM_LATENCY]];
          if (!sent.has_capture || !whole_frame(sent)) continue;
          data = sent.data;
          cfg  = config_at(sent.start_cycle);
          rx   = rx_model.predict(p, data, sent.error_char, cfg, sent.capture, 0);
          if (rx.edited && refused_rx[p].exists(sent.start_cycle)) begin
            checks.check(seen.data == fcs_inverted(data), $sformatf(
                         "mac_rx[%0d] transparent frame at cycle %0d refused a request set leaves unedited with its FCS inverted",
                         p, cycle_of(seen.start_cycle)));
            checked++;
            continue;
          end
          // a Sync of a P2P time base also loses the link delay, which is not observed here
          if (!rx.edited || (cfg.tb[rx.tb].tc_mode == TC_P2P && rx.ptp.msg_type == MSG_SYNC)) continue;
          checks.check(seen.data == rx.out, $sformatf(
                       "mac_rx[%0d] transparent frame at cycle %0d carries exactly the ingress edit",
                       p,
                       cycle_of(
                           seen.start_cycle
                       )
                       ));
          checked++;
        end
      end
      for (int p = 0; p < num_ports; p++) begin
        int inputs[longint unsigned];
        foreach (tx_in_mon[p].frames[i]) inputs[tx_in_mon[p].frames[i].start_cycle] = i;
        foreach (pcs_tx_mon[p].frames[i]) begin
          fz_xgmii_frame seen = pcs_tx_mon[p].frames[i];
          fz_xgmii_frame sent;
          fz_bytes_t data;
          fz_bytes_t spoiled;
          fz_cfg_t cfg;
          fz_tx_result tx;
          if (!inputs.exists(seen.start_cycle - SHIM_LATENCY) || !seen.has_capture) continue;
          sent = tx_in_mon[p].frames[inputs[seen.start_cycle-SHIM_LATENCY]];
          if (!whole_frame(sent)) continue;
          data = sent.data;
          cfg  = config_at(sent.start_cycle);
          tx   = tx_model.predict(p, data, sent.error_char, cfg, seen.capture, '0);
          if (!tx.transparent || !tx.parsed.early_ok) continue;
          if (refused_tx[p].exists(sent.start_cycle)) begin
            checks.check(seen.data == fcs_inverted(data), $sformatf(
                         "pcs_tx[%0d] transparent frame at cycle %0d refused a request set leaves unedited with its FCS inverted",
                         p, cycle_of(seen.start_cycle)));
            checked++;
            continue;
          end
          spoiled = tx.out;
          for (int k = 1; k <= 4 && k <= spoiled.size(); k++) spoiled[spoiled.size()-k] ^= 8'hFF;
          checks.check(seen.data == tx.out || (seen.data == spoiled && drain_possible(seen.start_cycle, tx.parsed.tb)),
                       $sformatf(
                       "pcs_tx[%0d] transparent frame at cycle %0d carries exactly the egress edit",
                       p,
                       cycle_of(
                           seen.start_cycle
                       )
                       ));
          checked++;
        end
      end
      transparent_checked = checked;
    endfunction

    // writes the pcap side files and closes them
    function void close(string outdir);
      int fd;
      if (check_time) time_checker.finish();
      check_follow_ups();
      check_transparent();
      checks.note(
          $sformatf(
          "invariants: %0d Follow_Up and %0d transparent frames checked", follow_ups_checked, transparent_checked));
      pcap_xgmii.close();
      pcap_cpu.close();
      if (xgmii_bad.size() != 0) begin
        fd = $fopen({outdir, "/", name, "_xgmii.pcap.bad"}, "w");
        foreach (xgmii_bad[i]) $fwrite(fd, "%0d %s\n", xgmii_bad[i], xgmii_bad_reason[i]);
        $fclose(fd);
      end
      checks.pcap_check({"--fcs ", outdir, "/", name, "_xgmii.pcap --no-fcs ", outdir, "/", name, "_cpu.pcap"});
    endfunction
  endclass

  // an own two-step Sync of one context as the frame generator builds it, FCS appended
  function automatic fz_bytes_t own_sync_frame(const ref fz_cfg_t cfg, input int port, int tb,
                                               logic [15:0] sequence_id);
    fz_gen_desc_t desc = '0;
    fz_bytes_t data;
    desc.kind = GEN_SYNC;
    desc.port = fz_port_t'(port);
    desc.tb = fz_tb_t'(tb);
    desc.sequence_id = sequence_id;
    desc.two_step = 1;
    desc.log_interval = cfg.ctx[port][tb].log_sync_interval;
    data = gen_frame(cfg, desc);
    append_fcs(data);
    return data;
  endfunction

endpackage
