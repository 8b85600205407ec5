package fz_wide_env_pkg;

  import fz_frame_pkg::*;
  import fz_tb_util_pkg::*;
  import fz_pkg::WIDE_LANES;
  import fz_pkg::fz_xgmii_wide_t;
  import fz_pkg::XGMII_IDLE_WIDE_WORD;

  localparam int WIDE_MAX_SLOTS = 8;
  localparam int WIDE_PREAMBLE_LEN = 8;
  localparam real WIDE_LANE_NS = 0.32;
  localparam real WIDE_PERIOD_NS = 2.56;
  localparam real CORE_PERIOD_NS = 3.2;

  // gaps in octets, the ending character of the frame before included
  localparam int RX_MIN_GAP = 5;
  localparam int TX_NOMINAL_GAP = 12;
  localparam int TX_MAX_DEFICIT = 3;

  localparam fz_xgmii_wide_t ERROR_WIDE_WORD = '{data: 64'hFEFE_FEFE_FEFE_FEFE, ctrl: 8'hFF};

  typedef enum int {
    GAP_RECEIVE,
    GAP_DEFICIT
  } fz_wide_gap_e;

  typedef enum int {
    END_TERMINATE,
    END_ERROR,
    END_NONE
  } fz_wide_end_e;

  // wide outputs as the testbench samples them, and the inputs for the next edge
  typedef struct {
    fz_xgmii_wide_t mac_rx[WIDE_MAX_SLOTS];
    fz_xgmii_wide_t pcs_tx[WIDE_MAX_SLOTS];
  } fz_wide_out_t;

  typedef struct {
    bit             rst_n;
    fz_xgmii_wide_t pcs_rx[WIDE_MAX_SLOTS];
    fz_xgmii_wide_t mac_tx[WIDE_MAX_SLOTS];
  } fz_wide_in_t;

  // octet position on a line, eight a word
  function automatic longint signed lane_position(longint unsigned edge_number, int lane);
    return longint'(edge_number) * WIDE_LANES + lane;
  endfunction

  // one frame on a 64-bit xgmii line

  class fz_wide_frame;
    fz_bytes_t data;
    longint unsigned start_edge;
    int start_lane;
    real start_time;
    longint signed start_position;
    longint unsigned end_edge;
    // the ending character, or the lane after the last byte when none follows
    longint signed end_position;
    int gap_octets = -1;
    bit terminated;
    bit preamble_ok;
    int error_positions[$];
    int error_lanes[$];
    bit shares_end_word;

    // source requests
    int lane_request = -1;
    int gap_request;
    int error_at[$];
    fz_wide_end_e ending = END_TERMINATE;
    bit share_word;
    longint unsigned not_before;
    string kind = "frame";
    bit legal = 1;
    int tag;

    function int error_count();
      return error_positions.size();
    endfunction
  endclass

  // 64-bit xgmii word source. A receive source gives the shortest gap of at least 5 octets that
  // puts the next start in lane 0 or 4. A transmit source keeps a deficit idle count, so gaps run
  // from 9 to 15 octets and average 12.

  class fz_wide_gen;
    fz_wide_gap_e gap_mode;
    fz_wide_frame queue[$];
    fz_wide_frame sent[$];
    fz_wide_frame current;
    byte unsigned line[$];
    bit line_ctrl[$];
    int gap_done = 1 << 20;
    int gap_deficit_rule;
    int deficit;
    int end_lane;
    longint unsigned end_edge;
    bit any_sent;
    string name;

    function new(string name, fz_wide_gap_e gap_mode);
      this.name = name;
      this.gap_mode = gap_mode;
    endfunction

    function void push(fz_wide_frame frame);
      queue.push_back(frame);
    endfunction

    function bit busy();
      return current != null || queue.size() != 0;
    endfunction

    local function void load(fz_wide_frame frame);
      bit error_here[int];
      foreach (frame.error_at[i]) error_here[frame.error_at[i]] = 1;
      line.delete();
      line_ctrl.delete();
      line.push_back(8'hFB);
      line_ctrl.push_back(1);
      repeat (6) begin
        line.push_back(8'h55);
        line_ctrl.push_back(0);
      end
      line.push_back(8'hD5);
      line_ctrl.push_back(0);
      foreach (frame.data[i]) begin
        line.push_back(error_here.exists(i) ? 8'hFE : frame.data[i]);
        line_ctrl.push_back(error_here.exists(i));
      end
      if (frame.ending != END_NONE) begin
        line.push_back(frame.ending == END_ERROR ? 8'hFE : 8'hFD);
        line_ctrl.push_back(1);
      end
    endfunction

    // Deficit idle count: the nominal 12 octets are cut by up to 3 to reach lane 0 or 4 while
    // the deficit stays within 3, and stretched to the next such lane otherwise.
    local function int deficit_gap(int lane);
      int misalign = (lane + TX_NOMINAL_GAP) % 4;
      if (misalign == 0) return TX_NOMINAL_GAP;
      if (deficit + misalign <= TX_MAX_DEFICIT) begin
        deficit += misalign;
        return TX_NOMINAL_GAP - misalign;
      end
      deficit -= 4 - misalign;
      return TX_NOMINAL_GAP + 4 - misalign;
    endfunction

    local function bit may_start(int lane, longint unsigned edge_number);
      fz_wide_frame next_frame;
      int need;
      if (queue.size() == 0 || queue[0].not_before > edge_number) return 0;
      next_frame = queue[0];
      if (next_frame.share_word) begin
        if (!any_sent || end_lane > 3 || end_edge != edge_number)
          $fatal(1, "%s: a start that shares its word needs the frame before to end in lanes 0 to 3 of it", name);
        return lane == 4;
      end
      if (next_frame.lane_request >= 0 && next_frame.lane_request != lane) return 0;
      if (!any_sent) return 1;
      need = (gap_mode == GAP_RECEIVE) ? RX_MIN_GAP : gap_deficit_rule;
      if (next_frame.gap_request > need) need = next_frame.gap_request;
      return gap_done >= need;
    endfunction

    // word for the edge at which the block samples it
    function fz_xgmii_wide_t next(longint unsigned edge_number);
      fz_xgmii_wide_t word = XGMII_IDLE_WIDE_WORD;
      for (int lane = 0; lane < WIDE_LANES; lane++) begin
        if (current == null && lane % 4 == 0 && may_start(lane, edge_number)) begin
          current = queue.pop_front();
          current.start_edge = edge_number;
          current.start_lane = lane;
          current.start_position = lane_position(edge_number, lane);
          current.gap_octets = any_sent ? gap_done : -1;
          current.preamble_ok = 1;
          load(current);
        end
        if (current == null) begin
          gap_done++;
          continue;
        end
        word.data[8*lane+:8] = line.pop_front();
        word.ctrl[lane] = line_ctrl.pop_front();
        if (line.size() == 0) begin
          // an error in place of the terminate is a byte of the frame, which the next control ends
          bit has_end = current.ending == END_TERMINATE;
          end_lane = has_end ? lane : lane + 1;
          end_edge = edge_number;
          current.end_edge = edge_number;
          current.end_position = lane_position(edge_number, end_lane);
          current.terminated = current.ending == END_TERMINATE;
          gap_done = has_end ? 1 : 0;
          if (gap_mode == GAP_DEFICIT) gap_deficit_rule = deficit_gap(end_lane % WIDE_LANES);
          sent.push_back(current);
          current = null;
          any_sent = 1;
        end
      end
      return word;
    endfunction
  endclass

  // 64-bit xgmii word sink, rebuilds frames with their start lane, start word, start time, the
  // gap before each and its error characters

  class fz_wide_mon;
    string name;
    fz_wide_frame frames[$];
    fz_wide_frame current;
    fz_wide_frame last_frame;
    int index;
    int errors;
    int starts_in_lane[WIDE_LANES];
    longint signed last_end_position = -1;

    function new(string name);
      this.name = name;
    endfunction

    local function void fault(string what, longint unsigned edge_number, int lane);
      errors++;
      if (errors <= 5) $display("%s: %s at edge %0d lane %0d", name, what, edge_number, lane);
    endfunction

    local function void begin_frame(longint unsigned edge_number, int lane, real time_ns);
      current = new();
      current.start_edge = edge_number;
      current.start_lane = lane;
      current.start_time = time_ns + WIDE_LANE_NS * lane;
      current.start_position = lane_position(edge_number, lane);
      current.gap_octets = (last_end_position >= 0) ? int'(current.start_position - last_end_position) : -1;
      current.preamble_ok = 1;
      if (last_frame != null && last_frame.end_edge == edge_number) last_frame.shares_end_word = 1;
      starts_in_lane[lane]++;
      index = 1;
    endfunction

    local function void finish(longint unsigned edge_number, int lane, bit terminated);
      current.end_edge = edge_number;
      current.end_position = lane_position(edge_number, lane);
      current.terminated = terminated;
      frames.push_back(current);
      last_frame = current;
      last_end_position = current.end_position;
      current = null;
    endfunction

    local function void note_error(int lane);
      current.error_positions.push_back(current.data.size());
      current.error_lanes.push_back(lane);
    endfunction

    function void sample (fz_xgmii_wide_t word, longint unsigned edge_number, real time_ns);
      for (int lane = 0; lane < WIDE_LANES; lane++) begin
        logic [7:0] octet = word.data[8*lane+:8];
        logic ctrl = word.ctrl[lane];
        bit start = ctrl && octet == 8'hFB;
        if (current == null) begin
          if (start) begin
            if (lane % 4 != 0) fault("start outside lanes 0 and 4", edge_number, lane);
            begin_frame(edge_number, lane, time_ns);
          end else if (!(ctrl && (octet == 8'h07 || octet == 8'hFE))) begin
            fault($sformatf("%s %02h outside a frame", ctrl ? "control" : "data", octet), edge_number, lane);
          end
          continue;
        end

        // preamble and sfd
        if (index < WIDE_PREAMBLE_LEN) begin
          if (ctrl && octet == 8'hFE) begin
            current.preamble_ok = 0;
            index++;
            continue;
          end
          if (ctrl) begin
            finish(edge_number, lane, octet == 8'hFD);
            if (start && lane % 4 == 0) begin_frame(edge_number, lane, time_ns);
            else if (start) fault("start outside lanes 0 and 4", edge_number, lane);
            continue;
          end
          if (octet != ((index == WIDE_PREAMBLE_LEN - 1) ? 8'hD5 : 8'h55)) current.preamble_ok = 0;
          index++;
          continue;
        end

        // frame bytes up to the first control character other than an error
        if (ctrl && octet == 8'hFD) begin
          finish(edge_number, lane, 1);
        end else if (ctrl && octet == 8'hFE) begin
          note_error(lane);
          current.data.push_back(octet);
        end else if (ctrl) begin
          finish(edge_number, lane, 0);
          if (start && lane % 4 == 0) begin_frame(edge_number, lane, time_ns);
          else if (start) fault("start outside lanes 0 and 4", edge_number, lane);
        end else begin
          current.data.push_back(octet);
        end
      end
    endfunction
  endclass

  // Wide clock from the seed: exactly 5/4 of the core clock at a fixed phase, or a period 100 ppm
  // longer or shorter, whose phase slips slowly. +wide_ppm= (a multiple of 25, so that the half
  // period is a whole number of femtoseconds) and +wide_phase_fs= override the draw.
  class fz_wide_clock;
    int ppm;
    longint unsigned period_fs;
    longint unsigned phase_fs;

    function void choose();
      int draw = $urandom_range(2);
      ppm = (draw == 0) ? 0 : (draw == 1) ? 100 : -100;
      void'($value$plusargs("wide_ppm=%d", ppm));
      if (ppm < -200 || ppm > 200) $fatal(1, "wide clock period %0d ppm is outside the +-200 ppm the block assumes", ppm);
      if (ppm % 25 != 0) $fatal(1, "wide clock period %0d ppm is not a multiple of 25", ppm);
      period_fs = 64'(64'sd2_560_000 + 64'sd256 * longint'(ppm) / 100);
      phase_fs  = $urandom_range(int'(period_fs) - 1);
      void'($value$plusargs("wide_phase_fs=%d", phase_fs));
      if (phase_fs >= period_fs) $fatal(1, "wide clock phase %0d fs is not below its period", phase_fs);
    endfunction

    function real half_period_ns();
      return real'(period_fs) / 2.0e6;
    endfunction

    function real phase_ns();
      return real'(phase_fs) / 1.0e6;
    endfunction

    function string describe();
      return $sformatf("wide clock %0d fs (%s), first rising edge %0d fs after time zero", period_fs,
                       (ppm == 0) ? "exactly 5/4 of the core clock" : $sformatf("period %s%0d ppm from 2.56 ns", (ppm > 0) ? "+" : "", ppm),
                       phase_fs);
    endfunction
  endclass

  // the wide ports of one block: a source and monitor on every input, a monitor on every output,
  // the wide reset, word traces and the pcap files

  class fz_wide_env;
    string name;
    fz_checker checks;
    int slots;
    fz_wide_gen rx_gen[WIDE_MAX_SLOTS];
    fz_wide_gen tx_gen[WIDE_MAX_SLOTS];
    fz_wide_mon rx_in_mon[WIDE_MAX_SLOTS];
    fz_wide_mon tx_in_mon[WIDE_MAX_SLOTS];
    fz_wide_mon mac_rx_mon[WIDE_MAX_SLOTS];
    fz_wide_mon pcs_tx_mon[WIDE_MAX_SLOTS];
    int mac_rx_handled[WIDE_MAX_SLOTS];
    int pcs_tx_handled[WIDE_MAX_SLOTS];
    int rx_in_handled[WIDE_MAX_SLOTS];
    int tx_in_handled[WIDE_MAX_SLOTS];

    fz_pcap pcap_out;
    fz_pcap pcap_in;
    int out_bad[$];
    string out_bad_reason[$];
    int in_bad[$];
    string in_bad_reason[$];

    bit trace_words;
    fz_xgmii_wide_t rx_in_words[WIDE_MAX_SLOTS][$];
    fz_xgmii_wide_t tx_in_words[WIDE_MAX_SLOTS][$];
    fz_xgmii_wide_t rx_out_words[WIDE_MAX_SLOTS][$];
    fz_xgmii_wide_t tx_out_words[WIDE_MAX_SLOTS][$];
    real edge_times[$];

    longint unsigned edge_count;
    longint signed last_reset_edge = -1;
    bit rst_n;
    int reset_cycles_left;
    bit outputs_defined;
    bit reset_seen_prev;
    bit reset_checks_armed;
    int reset_violations;
    fz_wide_in_t in_r;
    bit in_valid;

    function new(string name, string outdir, int slots, fz_checker checks);
      this.name = name;
      this.slots = slots;
      this.checks = checks;
      if (slots < 1 || slots > WIDE_MAX_SLOTS) $fatal(1, "%s: %0d wide slots", name, slots);
      for (int s = 0; s < WIDE_MAX_SLOTS; s++) begin
        rx_gen[s] = new($sformatf("pcs_rx_wide[%0d]", s), GAP_RECEIVE);
        tx_gen[s] = new($sformatf("mac_tx_wide[%0d]", s), GAP_DEFICIT);
        rx_in_mon[s] = new($sformatf("pcs_rx_wide[%0d]", s));
        tx_in_mon[s] = new($sformatf("mac_tx_wide[%0d]", s));
        mac_rx_mon[s] = new($sformatf("mac_rx_wide[%0d]", s));
        pcs_tx_mon[s] = new($sformatf("pcs_tx_wide[%0d]", s));
      end
      pcap_out = new({outdir, "/", name, "_wide.pcap"});
      pcap_in  = new({outdir, "/", name, "_wide_in.pcap"});
      rst_n = 0;
      reset_cycles_left = 8;
    endfunction

    function longint signed cycle_of(longint unsigned edge_number);
      return longint'(edge_number) - last_reset_edge - 1;
    endfunction

    function void assert_reset(int cycles);
      rst_n = 0;
      reset_cycles_left = cycles;
    endfunction

    function bit inputs_idle();
      for (int s = 0; s < slots; s++) if (rx_gen[s].busy() || tx_gen[s].busy()) return 0;
      return 1;
    endfunction

    // idle, or the error column that closes a frame cut by reset
    static function bit reset_word_ok(fz_xgmii_wide_t word);
      return word == XGMII_IDLE_WIDE_WORD || word == ERROR_WIDE_WORD;
    endfunction

    // called once at every wide edge with the outputs sampled there and the edge's time
    function fz_wide_in_t tick(fz_wide_out_t outs, real time_ns);
      fz_wide_in_t ins;
      if (trace_words) edge_times.push_back(time_ns);

      // outputs of the cycle that ends at this edge, and the inputs that the block took at it
      for (int s = 0; s < slots; s++) begin
        if (outputs_defined) begin
          mac_rx_mon[s].sample(outs.mac_rx[s], edge_count, time_ns);
          pcs_tx_mon[s].sample(outs.pcs_tx[s], edge_count, time_ns);
        end
        if (in_valid) begin
          rx_in_mon[s].sample(in_r.pcs_rx[s], edge_count, time_ns);
          tx_in_mon[s].sample(in_r.mac_tx[s], edge_count, time_ns);
        end
        if (trace_words) begin
          rx_out_words[s].push_back(outs.mac_rx[s]);
          tx_out_words[s].push_back(outs.pcs_tx[s]);
          rx_in_words[s].push_back(in_valid ? in_r.pcs_rx[s] : XGMII_IDLE_WIDE_WORD);
          tx_in_words[s].push_back(in_valid ? in_r.mac_tx[s] : XGMII_IDLE_WIDE_WORD);
        end
      end

      // the first reset cycle after power-up may show state from before any reset
      if (reset_seen_prev) outputs_defined = 1;
      if (reset_seen_prev && in_valid && !in_r.rst_n) begin
        if (reset_checks_armed) begin
          bit ok = 1;
          for (int s = 0; s < slots; s++) ok &= reset_word_ok(outs.mac_rx[s]) && reset_word_ok(outs.pcs_tx[s]);
          if (!ok) begin
            reset_violations++;
            checks.check(0, $sformatf("%s: wide outputs idle or an error column in reset at edge %0d", name,
                                      edge_count));
          end
        end
        reset_checks_armed = 1;
      end
      reset_seen_prev = in_valid && !in_r.rst_n;
      if (in_valid && !in_r.rst_n) last_reset_edge = edge_count;

      // inputs for the next edge
      if (reset_cycles_left > 0) begin
        reset_cycles_left--;
        rst_n = reset_cycles_left == 0;
      end
      ins.rst_n = rst_n;
      for (int s = 0; s < WIDE_MAX_SLOTS; s++) begin
        ins.pcs_rx[s] = (s < slots) ? rx_gen[s].next(edge_count + 1) : XGMII_IDLE_WIDE_WORD;
        ins.mac_tx[s] = (s < slots) ? tx_gen[s].next(edge_count + 1) : XGMII_IDLE_WIDE_WORD;
      end
      in_r = ins;
      in_valid = 1;
      collect();
      edge_count++;
      return ins;
    endfunction

    local function string fault_reason(fz_wide_frame frame);
      if (frame.error_count() != 0) return "error characters sent on purpose";
      if (!frame.terminated) return "ended without a terminate on purpose";
      if (!frame.preamble_ok) return "damaged preamble";
      if (frame.data.size() < 64) return "runt sent on purpose";
      return "";
    endfunction

    local function void record(fz_pcap pcap, fz_wide_frame frame, ref int bad[$], ref string reasons[$]);
      string reason = fault_reason(frame);
      longint unsigned stamp = longint'(frame.start_time);
      if (frame.data.size() == 0) return;
      pcap.write(frame.data, stamp);
      frame.tag = pcap.count;
      if (reason != "") begin
        bad.push_back(pcap.count);
        reasons.push_back(reason);
      end
    endfunction

    // every finished frame of a monitor goes to the pcap files
    function void collect();
      for (int s = 0; s < slots; s++) begin
        for (; mac_rx_handled[s] < mac_rx_mon[s].frames.size(); mac_rx_handled[s]++)
          record(pcap_out, mac_rx_mon[s].frames[mac_rx_handled[s]], out_bad, out_bad_reason);
        for (; pcs_tx_handled[s] < pcs_tx_mon[s].frames.size(); pcs_tx_handled[s]++)
          record(pcap_out, pcs_tx_mon[s].frames[pcs_tx_handled[s]], out_bad, out_bad_reason);
        for (; rx_in_handled[s] < rx_in_mon[s].frames.size(); rx_in_handled[s]++)
          record(pcap_in, rx_in_mon[s].frames[rx_in_handled[s]], in_bad, in_bad_reason);
        for (; tx_in_handled[s] < tx_in_mon[s].frames.size(); tx_in_handled[s]++)
          record(pcap_in, tx_in_mon[s].frames[tx_in_handled[s]], in_bad, in_bad_reason);
      end
    endfunction

    local function void write_bad(string path, int bad[$], string reasons[$]);
      int fd;
      if (bad.size() == 0) return;
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      foreach (bad[i]) $fwrite(fd, "%0d %s\n", bad[i], reasons[i]);
      $fclose(fd);
    endfunction

    // closes the captures and decodes them with checksum and FCS checking
    function void close(string outdir);
      string out_path = {outdir, "/", name, "_wide.pcap"};
      string in_path = {outdir, "/", name, "_wide_in.pcap"};
      collect();
      pcap_out.close();
      pcap_in.close();
      write_bad({out_path, ".bad"}, out_bad, out_bad_reason);
      write_bad({in_path, ".bad"}, in_bad, in_bad_reason);
      checks.note($sformatf("pcap: %0d frames from the wide outputs (%0d listed as faulty on purpose), %0d from the inputs",
                            pcap_out.count, out_bad.size(), pcap_in.count));
      checks.pcap_check({"--nonempty --fcs ", out_path, " ", in_path});
    endfunction
  endclass

endpackage
