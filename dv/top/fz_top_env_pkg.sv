package fz_top_env_pkg;

  import fz_pkg::*;
  import fz_frame_pkg::*;
  import fz_env_pkg::*;
  import fz_tb_util_pkg::*;
  import fz_model_pkg::*;

  localparam int PORTS = 8;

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
  // never run backward, and domains equal to the free-running time until the first command
  class fz_time_checker;
    fz_checker checks;
    bit domains_follow_free = 1;
    fz_time_bus_t last;
    bit have_last;
    int cycles_checked;
    int faults;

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
      end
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

    function void finish();
      checks.check(faults == 0 && cycles_checked > 0, $sformatf(
                   "time bus followed the time unit's rules in %0d cycles (%0d faults)", cycles_checked, faults));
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
        copy.not_before = edge_number + 1;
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

    function fz_top_in_t tick(fz_top_out_t outs, fz_time_bus_t bus, bit bus_valid);
      fz_top_in_t ins;
      longint unsigned sample_edge = edge_count + 1;

      // outputs of the cycle that ends at this edge
      if (bus_valid && outputs_defined) begin
        time_bus.record(bus, edge_count);
        if (check_time && in_r.rst_n) time_checker.sample(bus, cycle_of(edge_count));
      end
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

    // writes the pcap side files and closes them
    function void close(string outdir);
      int fd;
      if (check_time) time_checker.finish();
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

endpackage
