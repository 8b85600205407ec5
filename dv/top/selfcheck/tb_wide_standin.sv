module tb_wide_standin;

  // The two clocks need a time unit of their own: 2.56 ns and 100 ppm from it are only exact in
  // femtoseconds, and the tools' default units would round both periods.
  timeunit 1ns;
  timeprecision 1fs;

  import fz_pkg::*;
  import fz_frame_pkg::*;
  import fz_tb_util_pkg::*;
  import fz_env_pkg::*;
  import fz_pkg::fz_xgmii_wide_t;
  import fz_pkg::XGMII_IDLE_WIDE_WORD;
  import fz_wide_env_pkg::*;

`ifndef FZ_NUM_WIDE
`define FZ_NUM_WIDE 4
`endif

  localparam int NUM_PORTS = 8;
  localparam int NUM_WIDE = `FZ_NUM_WIDE;
  localparam int WIDE_SLOTS = (NUM_WIDE == 0) ? 1 : NUM_WIDE;
  localparam int FIRST_WIDE = NUM_PORTS - NUM_WIDE;
  // The figures of the interface and edit engine chapters are held here, apart from the values
  // that the source and the stand-in are built from, so that a wrong value there is caught.
  localparam int LATENCY = 12;
  localparam int LEGAL_RX_GAP = 5;
  localparam int TX_GAP_MEAN = 12;
  localparam int TX_GAP_LOW = 9;
  localparam int TX_GAP_HIGH = 15;
  localparam int DEFICIT_SPAN = 3;
  localparam int MINIMUM_FRAME_WORDS = 10;
  localparam real LANE_NS = 0.32;
  localparam longint unsigned WATCHDOG_EDGES = 400_000;

  localparam int GAP5_FRAMES = 120;
  localparam int MINIMUM_FRAMES = 60;
  localparam int MIXED_FRAMES = 120;
  localparam int DAMAGED_ITEMS = 60;
  localparam int DEFICIT_FRAMES = 200;

  // signals of the stand-in
  logic clk = 1'b0;
  logic wide_clk = 1'b0;
  logic rst_n = 1'b0;
  logic wide_rst_n = 1'b0;
  fz_xgmii_t [NUM_PORTS-1:0] pcs_rx = '{default: XGMII_IDLE_WORD};
  fz_xgmii_t [NUM_PORTS-1:0] mac_rx;
  fz_xgmii_t [NUM_PORTS-1:0] mac_tx = '{default: XGMII_IDLE_WORD};
  fz_xgmii_t [NUM_PORTS-1:0] pcs_tx;
  fz_xgmii_wide_t [WIDE_SLOTS-1:0] pcs_rx_wide = '{default: XGMII_IDLE_WIDE_WORD};
  fz_xgmii_wide_t [WIDE_SLOTS-1:0] mac_rx_wide;
  fz_xgmii_wide_t [WIDE_SLOTS-1:0] mac_tx_wide = '{default: XGMII_IDLE_WIDE_WORD};
  fz_xgmii_wide_t [WIDE_SLOTS-1:0] pcs_tx_wide;
  logic cpu_in_tready;
  logic cpu_out_tvalid;
  logic [63:0] cpu_out_tdata;
  logic [7:0] cpu_out_tkeep;
  logic cpu_out_tlast;
  logic [3:0] cpu_out_tuser;
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic [1:0] axil_bresp;
  logic axil_arready;
  logic axil_rvalid;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic irq;
  logic [NUM_DOMAINS-1:0] pps_out;

  fz_standin_wide_top #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_WIDE (NUM_WIDE)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_wide_clk(wide_clk),
      .i_wide_rst_n(wide_rst_n),
      .i_pcs_rx(pcs_rx),
      .o_mac_rx(mac_rx),
      .i_mac_tx(mac_tx),
      .o_pcs_tx(pcs_tx),
      .i_pcs_rx_wide(pcs_rx_wide),
      .o_mac_rx_wide(mac_rx_wide),
      .i_mac_tx_wide(mac_tx_wide),
      .o_pcs_tx_wide(pcs_tx_wide),
      .i_cpu_in_tvalid(1'b0),
      .o_cpu_in_tready(cpu_in_tready),
      .i_cpu_in_tdata(64'd0),
      .i_cpu_in_tkeep(8'd0),
      .i_cpu_in_tlast(1'b0),
      .i_cpu_in_tuser(4'd0),
      .o_cpu_out_tvalid(cpu_out_tvalid),
      .i_cpu_out_tready(1'b1),
      .o_cpu_out_tdata(cpu_out_tdata),
      .o_cpu_out_tkeep(cpu_out_tkeep),
      .o_cpu_out_tlast(cpu_out_tlast),
      .o_cpu_out_tuser(cpu_out_tuser),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr(16'd0),
      .i_axil_awprot(3'd0),
      .i_axil_wvalid(1'b0),
      .o_axil_wready(axil_wready),
      .i_axil_wdata(32'd0),
      .i_axil_wstrb(4'd0),
      .o_axil_bvalid(axil_bvalid),
      .i_axil_bready(1'b0),
      .o_axil_bresp(axil_bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(axil_arready),
      .i_axil_araddr(16'd0),
      .i_axil_arprot(3'd0),
      .o_axil_rvalid(axil_rvalid),
      .i_axil_rready(1'b0),
      .o_axil_rdata(axil_rdata),
      .o_axil_rresp(axil_rresp),
      .o_irq(irq),
      .i_pps(1'b0),
      .i_event(2'd0),
      .o_pps(pps_out)
  );

  fz_checker checks;
  fz_wide_env env;
  fz_wide_clock wide_clock = new();
  string outdir;
  int seed = 1;
  bit clocks_on;
  bit env_running;

  // clocks, each in a loop of its own
  initial begin
    wait (clocks_on);
    forever #(CORE_PERIOD_NS / 2.0) clk = ~clk;
  end

  initial begin
    wait (clocks_on);
    #(wide_clock.phase_ns());
    forever begin
      wide_clk = 1'b1;
      #(wide_clock.half_period_ns());
      wide_clk = 1'b0;
      #(wide_clock.half_period_ns());
    end
  end

  // wide sources and monitors
  always @(posedge wide_clk) begin
    if (env_running) begin
      fz_wide_out_t outs;
      fz_wide_in_t  ins;
      for (int s = 0; s < WIDE_MAX_SLOTS; s++) begin
        outs.mac_rx[s] = (s < WIDE_SLOTS) ? mac_rx_wide[s] : XGMII_IDLE_WIDE_WORD;
        outs.pcs_tx[s] = (s < WIDE_SLOTS) ? pcs_tx_wide[s] : XGMII_IDLE_WIDE_WORD;
      end
      ins = env.tick(outs, $realtime);
      wide_rst_n <= ins.rst_n;
      for (int s = 0; s < WIDE_SLOTS; s++) begin
        pcs_rx_wide[s] <= ins.pcs_rx[s];
        mac_tx_wide[s] <= ins.mac_tx[s];
      end
      if (env.edge_count > WATCHDOG_EDGES) $fatal(1, "tb_wide_standin: watchdog at wide edge %0d", env.edge_count);
    end
  end

  // core side: reset, and frames on the narrow entries of the wide ports, which must be ignored
  fz_xgmii_gen narrow_rx[NUM_PORTS];
  fz_xgmii_gen narrow_tx[NUM_PORTS];
  longint unsigned core_edges;
  real core_first_time;
  real core_last_time;
  int narrow_words_checked;
  int narrow_faults;

  always @(posedge clk) begin
    if (env_running) begin
      if (core_edges == 0) core_first_time = $realtime;
      core_last_time = $realtime;
      if (core_edges >= 8) rst_n <= 1'b1;
      if (core_edges >= 10) begin
        for (int p = FIRST_WIDE; p < NUM_PORTS; p++) begin
          if (mac_rx[p] !== XGMII_IDLE_WORD || pcs_tx[p] !== XGMII_IDLE_WORD) begin
            narrow_faults++;
            if (narrow_faults <= 5)
              $error("narrow entry %0d of a wide port not idle at core edge %0d: %09h %09h", p, core_edges,
                     mac_rx[p], pcs_tx[p]);
          end
          narrow_words_checked++;
        end
      end
      for (int p = FIRST_WIDE; p < NUM_PORTS; p++) begin
        pcs_rx[p] <= narrow_rx[p].next(core_edges + 1);
        mac_tx[p] <= narrow_tx[p].next(core_edges + 1);
      end
      core_edges++;
    end
  end

  // frames of an exact length with FCS: 0 Ethernet, 1 UDP/IPv4, 2 UDP/IPv6, each with 0 to 2 tags
  function automatic fz_bytes_t sized_frame(int length, int slot, int index);
    fz_frame frame = new();
    fz_bytes_t data;
    int kind = $urandom_range(2);
    frame.vlans = ($urandom_range(3) == 0) ? $urandom_range(1, 2) : 0;
    if (kind == 2 && length < 66 + 4 * frame.vlans) kind = 1;
    frame.src_mac = {16'h0200, 16'(slot), 16'(index)};
    frame.dst_mac = {16'h0200, 32'($urandom)};
    frame.tci[0] = 16'($urandom);
    frame.tci[1] = 16'($urandom);
    case (kind)
      0: begin
        frame.enc = ENC_L2;
        frame.ethertype = 16'h88B5;
        repeat (length - 18 - 4 * frame.vlans) frame.payload.push_back(8'($urandom));
      end
      1: begin
        frame.enc = ENC_IPV4;
        frame.udp_src = 16'd9;
        frame.udp_dst = 16'd9;
        repeat (length - 46 - 4 * frame.vlans) frame.payload.push_back(8'($urandom));
      end
      default: begin
        frame.enc = ENC_IPV6;
        frame.udp_src = 16'd9;
        frame.udp_dst = 16'd9;
        repeat (length - 66 - 4 * frame.vlans) frame.payload.push_back(8'($urandom));
      end
    endcase
    data = frame.build_with_fcs();
    if (data.size() != length) $fatal(1, "frame of kind %0d is %0d octets, asked for %0d", kind, data.size(), length);
    return data;
  endfunction

  // a Sync or Delay_Req over Ethernet, UDP/IPv4 or UDP/IPv6, at its own length
  function automatic fz_bytes_t ptp_frame(int slot, int index);
    fz_frame frame = new();
    frame.enc = fz_enc_e'($urandom_range(2));
    frame.vlans = $urandom_range(2);
    frame.tci[0] = 16'($urandom);
    frame.tci[1] = 16'($urandom);
    frame.src_mac = {16'h0200, 16'(slot), 16'(index)};
    frame.ptp = new($urandom_range(1) ? 4'h0 : 4'h1);
    frame.ptp.sequence_id = 16'(index);
    frame.ptp.correction = 64'($urandom);
    return frame.build_with_fcs();
  endfunction

  function automatic int short_or_long(int shortest, int short_limit, int longest);
    return ($urandom_range(3) != 0) ? $urandom_range(shortest, short_limit) : $urandom_range(shortest, longest);
  endfunction

  function automatic fz_wide_frame make(fz_bytes_t data, string kind);
    fz_wide_frame frame = new();
    frame.data = data;
    frame.kind = kind;
    return frame;
  endfunction

  // A runt, a frame with error characters, a frame ended by an error or by nothing, or a pair in
  // which the second start shares the word of the first frame's terminate.
  function automatic void push_damaged(fz_wide_gen gen, int slot, int index);
    int choice = $urandom_range(5);
    fz_wide_frame frame;
    if (choice == 5) begin
      fz_wide_frame first;
      fz_wide_frame second;
      int lane = $urandom_range(1) ? 4 : 0;
      int length = $urandom_range(64, 200);
      while ((lane + length) % 8 > 3) length++;
      first = make(sized_frame(length, slot, index), "before a shared word");
      first.lane_request = lane;
      first.gap_request = $urandom_range(5, 24);
      first.legal = 0;
      second = make(sized_frame(short_or_long(64, 160, 1518), slot, index + 1), "shared word");
      second.share_word = 1;
      second.legal = 0;
      gen.push(first);
      gen.push(second);
      return;
    end
    if (choice <= 1) begin
      fz_bytes_t data = ($urandom_range(1) == 0) ? ptp_frame(slot, index) : sized_frame(64, slot, index);
      int length = $urandom_range(1, 63);
      while (data.size() > length) void'(data.pop_back());
      frame = make(data, "runt");
      if (choice == 1) frame.ending = fz_wide_end_e'($urandom_range(1, 2));
    end else if (choice <= 3) begin
      frame = make(sized_frame(short_or_long(64, 128, 1518), slot, index), "error characters");
      repeat ($urandom_range(1, 2)) frame.error_at.push_back($urandom_range(frame.data.size() - 1));
      if (choice == 3) frame.ending = END_ERROR;
    end else begin
      frame = make(sized_frame(short_or_long(64, 128, 1518), slot, index), "no terminate");
      frame.ending = END_NONE;
    end
    frame.gap_request = $urandom_range(5, 24);
    frame.legal = 0;
    gen.push(frame);
  endfunction

  // receive: line rate at the 5-octet gap, back-to-back minimum frames in lane 4 and then lane 0,
  // mixed frames at the shortest legal gap, then damaged input
  function automatic void queue_receive(int slot);
    fz_wide_gen gen = env.rx_gen[slot];
    fz_wide_frame frame;
    for (int i = 0; i < GAP5_FRAMES; i++) begin
      int length = short_or_long(16, 64, 378) * 4 + 3;
      frame = make(sized_frame(length, slot, i), "gap 5");
      if (i == 0) frame.lane_request = 4;
      gen.push(frame);
    end
    for (int i = 0; i < 2 * MINIMUM_FRAMES; i++) begin
      frame = make(sized_frame(64, slot, 1000 + i), (i < MINIMUM_FRAMES) ? "minimum, lane 4" : "minimum, lane 0");
      if (i == 0) frame.lane_request = 4;
      if (i == MINIMUM_FRAMES) frame.lane_request = 0;
      gen.push(frame);
    end
    for (int i = 0; i < MIXED_FRAMES; i++) begin
      fz_bytes_t data = ($urandom_range(3) == 0) ? ptp_frame(slot, 2000 + i) :
          sized_frame(short_or_long(64, 300, 1518), slot, 2000 + i);
      gen.push(make(data, "mixed"));
    end
    for (int i = 0; i < DAMAGED_ITEMS; i++) push_damaged(gen, slot, 3000 + 2 * i);
  endfunction

  // transmit: the deficit idle count over mixed frames and over frames of 64 to 67 octets, then
  // damaged input
  function automatic void queue_transmit(int slot);
    fz_wide_gen gen = env.tx_gen[slot];
    for (int i = 0; i < DEFICIT_FRAMES; i++) begin
      fz_bytes_t data = ($urandom_range(3) == 0) ? ptp_frame(slot, 4000 + i) :
          sized_frame(short_or_long(64, 100, 1518), slot, 4000 + i);
      gen.push(make(data, "deficit, mixed"));
    end
    for (int i = 0; i < DEFICIT_FRAMES; i++)
      gen.push(make(sized_frame($urandom_range(64, 67), slot, 5000 + i), "deficit, short"));
    for (int i = 0; i < DAMAGED_ITEMS; i++) push_damaged(gen, slot, 6000 + 2 * i);
  endfunction

  // the source's frames against what its own monitor rebuilt from the words
  function automatic void check_sent(string where, fz_wide_gen gen, fz_wide_mon mon);
    checks.check(mon.frames.size() == gen.sent.size(), $sformatf(
                 "%s: %0d frames rebuilt from %0d sent", where, mon.frames.size(), gen.sent.size()));
    foreach (gen.sent[i]) begin
      fz_wide_frame a = gen.sent[i];
      fz_wide_frame b;
      fz_bytes_t expected = a.data;
      int errors_expected[$];
      bit error_here[int];
      real expected_time;
      bit next_shares = (i + 1 < gen.sent.size()) && gen.sent[i+1].share_word;
      if (i >= mon.frames.size()) break;
      b = mon.frames[i];
      expected_time = (real'(wide_clock.phase_fs) + real'(b.start_edge) * real'(wide_clock.period_fs)) * 1.0e-6 +
          LANE_NS * b.start_lane;
      checks.check(b.start_time > expected_time - 1.0e-6 && b.start_time < expected_time + 1.0e-6, $sformatf(
                   "%s: frame %0d starts at %.6f ns, its word's edge and lane give %.6f ns", where, i, b.start_time,
                   expected_time));
      foreach (a.error_at[j]) error_here[a.error_at[j]] = 1;
      foreach (error_here[k]) begin
        expected[k] = 8'hFE;
        errors_expected.push_back(k);
      end
      if (a.ending == END_ERROR) begin
        errors_expected.push_back(expected.size());
        expected.push_back(8'hFE);
      end
      checks.check(b.start_edge == a.start_edge && b.start_lane == a.start_lane && b.gap_octets == a.gap_octets &&
                   b.end_position == a.end_position && b.terminated == a.terminated && b.preamble_ok &&
                   b.data == expected && b.error_positions == errors_expected && b.shares_end_word == next_shares,
                   $sformatf("%s: frame %0d (%s) rebuilt as sent: edge %0d/%0d lane %0d/%0d gap %0d/%0d, %0d/%0d octets",
                             where, i, a.kind, b.start_edge, a.start_edge, b.start_lane, a.start_lane,
                             b.gap_octets, a.gap_octets, b.data.size(), expected.size()));
    end
    checks.check(mon.errors == 0, $sformatf("%s: no framing fault outside frames (%0d)", where, mon.errors));
  endfunction

  // the shortest gap of at least 5 octets that puts the next start in lane 0 or 4
  function automatic int receive_gap(longint signed end_position);
    int gap = LEGAL_RX_GAP;
    while ((end_position + gap) % 4 != 0) gap++;
    return gap;
  endfunction

  int gap5_seen;
  int lane4_starts;
  int lane0_starts;
  int shared_words;
  int min_receive_gap = 1 << 30;
  int deficit_runs;
  longint deficit_gap_sum;
  int deficit_gaps;
  int deficit_low = 0;
  int deficit_high = 0;
  int tx_gap_min = 1 << 30;
  int tx_gap_max;

  // the deficit stays within 0 to 3, so over one run it spans at most 3
  function automatic void end_run(string where, int low, int high);
    deficit_runs++;
    checks.check(high - low <= DEFICIT_SPAN, $sformatf(
                 "%s: deficit spans %0d to %0d over a run of back-to-back frames", where, low, high));
  endfunction

  // the gaps, lanes and rates that the chapters give, on the frames as the input monitor saw them
  function automatic void check_rules(string where, fz_wide_gen gen, fz_wide_mon mon, bit transmit);
    int running = 0;
    int run_low = 0;
    int run_high = 0;
    int run_length = 0;
    longint run_sum = 0;
    int below_five = 0;
    int shares = 0;
    for (int i = 0; i < gen.sent.size() && i < mon.frames.size(); i++) begin
      fz_wide_frame a = gen.sent[i];
      fz_wide_frame b = mon.frames[i];
      fz_wide_frame previous;
      bit back_to_back;
      checks.check(b.start_lane == 0 || b.start_lane == 4, $sformatf(
                   "%s: frame %0d starts in lane %0d", where, i, b.start_lane));
      if (b.start_lane == 4) lane4_starts++;
      else lane0_starts++;
      if (i == 0) continue;
      previous = mon.frames[i-1];
      if (b.gap_octets < LEGAL_RX_GAP) below_five++;
      if (a.share_word) begin
        shares++;
        checks.check(b.start_lane == 4 && previous.shares_end_word && previous.terminated &&
                     previous.end_position % 8 <= 3 && b.gap_octets == 4 - previous.end_position % 8,
                     $sformatf("%s: frame %0d starts in lane 4 of the word of the terminate before it (gap %0d)",
                               where, i, b.gap_octets));
        continue;
      end
      back_to_back = a.legal && gen.sent[i-1].legal && a.gap_request == 0 && a.lane_request < 0;
      if (!transmit) begin
        if (a.legal) begin
          checks.check(b.gap_octets >= LEGAL_RX_GAP, $sformatf(
                       "%s: legal receive gap of %0d octets before frame %0d", where, b.gap_octets, i));
          if (b.gap_octets < min_receive_gap) min_receive_gap = b.gap_octets;
        end
        if (back_to_back)
          checks.check(b.gap_octets == receive_gap(previous.end_position), $sformatf(
                       "%s: gap before frame %0d is %0d octets, the shortest legal is %0d", where, i, b.gap_octets,
                       receive_gap(previous.end_position)));
        if (back_to_back && a.kind == "gap 5") begin
          checks.check(b.gap_octets == 5, $sformatf("%s: frame %0d follows a 5-octet gap (%0d)", where, i,
                                                     b.gap_octets));
          gap5_seen++;
        end
        if (back_to_back && a.kind == previous.kind && a.kind.substr(0, 6) == "minimum")
          checks.check(b.start_edge - previous.start_edge == MINIMUM_FRAME_WORDS && b.gap_octets == 8 &&
                       b.start_lane == ((a.kind == "minimum, lane 4") ? 4 : 0), $sformatf(
                       "%s: minimum frame %0d starts %0d words after the one previous, in lane %0d", where, i,
                       b.start_edge - previous.start_edge, b.start_lane));
        continue;
      end

      // deficit idle count: each gap within 9 to 15 octets and the deficit within 3 of where the run began
      if (!back_to_back) begin
        if (run_length != 0) end_run(where, run_low, run_high);
        running = 0;
        run_low = 0;
        run_high = 0;
        run_length = 0;
        run_sum = 0;
        checks.check(b.gap_octets >= TX_GAP_LOW || !a.legal, $sformatf(
                     "%s: transmit gap of %0d octets before frame %0d", where, b.gap_octets, i));
        continue;
      end
      running += TX_GAP_MEAN - b.gap_octets;
      run_length++;
      run_sum += b.gap_octets;
      deficit_gap_sum += b.gap_octets;
      deficit_gaps++;
      if (running < run_low) run_low = running;
      if (running > run_high) run_high = running;
      if (running < deficit_low) deficit_low = running;
      if (running > deficit_high) deficit_high = running;
      if (b.gap_octets < tx_gap_min) tx_gap_min = b.gap_octets;
      if (b.gap_octets > tx_gap_max) tx_gap_max = b.gap_octets;
      checks.check(b.gap_octets >= TX_GAP_LOW && b.gap_octets <= TX_GAP_HIGH &&
                   (previous.end_position + b.gap_octets) % 4 == 0 && running >= -DEFICIT_SPAN &&
                   running <= DEFICIT_SPAN, $sformatf(
                   "%s: transmit gap of %0d octets before frame %0d, deficit %0d since the run began", where,
                   b.gap_octets, i, running));
    end
    if (transmit && run_length != 0) end_run(where, run_low, run_high);
    checks.check(below_five == shares, $sformatf(
                 "%s: %0d gaps below 5 octets, each before a start that shares its word (%0d)", where, below_five,
                 shares));
    shared_words += shares;
  endfunction

  // every frame through the stand-in 12 wide cycles later, unchanged, with its gap
  function automatic void check_delay(string where, fz_wide_mon sent, fz_wide_mon seen, real period_ns);
    checks.check(seen.frames.size() == sent.frames.size(), $sformatf(
                 "%s: %0d frames out, %0d in", where, seen.frames.size(), sent.frames.size()));
    foreach (seen.frames[i]) begin
      fz_wide_frame a;
      fz_wide_frame b;
      real delay;
      if (i >= sent.frames.size()) break;
      a = sent.frames[i];
      b = seen.frames[i];
      delay = b.start_time - a.start_time;
      checks.check(b.start_edge == a.start_edge + LATENCY && b.start_lane == a.start_lane &&
                   delay > LATENCY * period_ns - 1.0e-6 && delay < LATENCY * period_ns + 1.0e-6,
                   $sformatf("%s: frame %0d %0d cycles and %.6f ns later in lane %0d (in lane %0d)", where, i,
                             longint'(b.start_edge) - longint'(a.start_edge), delay, b.start_lane, a.start_lane));
      checks.check(b.data == a.data && b.terminated == a.terminated && b.preamble_ok == a.preamble_ok &&
                   b.error_positions == a.error_positions && b.error_lanes == a.error_lanes &&
                   b.shares_end_word == a.shares_end_word && b.end_position - b.start_position ==
                   a.end_position - a.start_position, $sformatf("%s: frame %0d unchanged", where, i));
      if (i > 0)
        checks.check(b.gap_octets == a.gap_octets, $sformatf(
                     "%s: gap before frame %0d is %0d octets, sent with %0d", where, i, b.gap_octets, a.gap_octets));
    end
    checks.check(seen.errors == 0, $sformatf("%s: no framing fault outside frames (%0d)", where, seen.errors));
  endfunction

  // exact word comparison over the delay line
  function automatic void check_words(string where, fz_xgmii_wide_t in_words[$], fz_xgmii_wide_t out_words[$],
                                      longint first_edge);
    int mismatches = 0;
    int compared = 0;
    for (longint edge_number = first_edge; edge_number < out_words.size(); edge_number++) begin
      fz_xgmii_wide_t expected = (edge_number < first_edge + LATENCY) ? XGMII_IDLE_WIDE_WORD :
          in_words[edge_number-LATENCY];
      if (out_words[edge_number] !== expected) begin
        if (mismatches < 5)
          $error("%s edge %0d: saw %018h expected %018h", where, edge_number, out_words[edge_number], expected);
        mismatches++;
      end
      compared++;
    end
    checks.check(mismatches == 0 && compared > 0, $sformatf(
                 "%s: words equal the input %0d cycles later (%0d of %0d differ)", where, LATENCY, mismatches,
                 compared));
  endfunction

  // a copy of one good output frame with its FCS broken must be rejected by the decode
  function automatic void check_negative();
    string path = {outdir, "/tb_wide_standin_wide_negative.pcap"};
    fz_pcap pcap = new(path);
    fz_bytes_t data;
    foreach (env.mac_rx_mon[0].frames[i])
      if (env.mac_rx_mon[0].frames[i].terminated && env.mac_rx_mon[0].frames[i].error_count() == 0 &&
          env.mac_rx_mon[0].frames[i].data.size() >= 64) begin
        data = env.mac_rx_mon[0].frames[i].data;
        break;
      end
    checks.check(data.size() != 0, "a good frame for the negative capture");
    if (data.size() != 0) begin
      data[data.size()-1] ^= 8'h01;
      pcap.write(data, 0);
    end
    pcap.close();
    checks.pcap_check({"--fcs ", path}, 1);
  endfunction

  initial begin
    automatic string simulator = "sim";
    longint first_edge;
    real wide_period;
    real core_period;
    real measured_ppm;
    longint unsigned edges;
    int frames_in;
`ifdef VERILATOR
    simulator = "verilator";
`endif
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("outdir=%s", outdir))
      outdir = $sformatf("build/selfcheck/%s/tb_wide_standin.seed%0d", simulator, seed);
    void'($system({"mkdir -p ", outdir}));
    void'($urandom(seed));
    if (NUM_WIDE < 1) $fatal(1, "tb_wide_standin needs at least one wide port");
    wide_clock.choose();
    checks = new("tb_wide_standin");
    checks.note(wide_clock.describe());
    env = new("tb_wide_standin", outdir, NUM_WIDE, checks);
    env.trace_words = 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      narrow_rx[p] = new();
      narrow_tx[p] = new();
    end
    for (int p = FIRST_WIDE; p < NUM_PORTS; p++)
      for (int i = 0; i < 40; i++) begin
        automatic fz_xgmii_frame frame = new();
        frame.data = sized_frame(short_or_long(64, 128, 600), p, 9000 + i);
        frame.gap_request = $urandom_range(0, 8);
        narrow_rx[p].push(frame);
        frame = new();
        frame.data = sized_frame(short_or_long(64, 128, 600), p, 9500 + i);
        narrow_tx[p].push(frame);
      end
    env_running = 1;
    clocks_on = 1;

    // stimulus once the wide reset is over
    repeat (16) @(posedge wide_clk);
    first_edge = env.last_reset_edge + 1;
    for (int s = 0; s < NUM_WIDE; s++) begin
      queue_receive(s);
      queue_transmit(s);
    end
    while (!env.inputs_idle()) @(posedge wide_clk);
    repeat (LATENCY + 16) @(posedge wide_clk);

    for (int s = 0; s < NUM_WIDE; s++) begin
      automatic string rx = $sformatf("rx slot %0d", s);
      automatic string tx = $sformatf("tx slot %0d", s);
      frames_in += env.rx_in_mon[s].frames.size() + env.tx_in_mon[s].frames.size();
      check_sent({rx, " source"}, env.rx_gen[s], env.rx_in_mon[s]);
      check_sent({tx, " source"}, env.tx_gen[s], env.tx_in_mon[s]);
      check_rules(rx, env.rx_gen[s], env.rx_in_mon[s], 0);
      check_rules(tx, env.tx_gen[s], env.tx_in_mon[s], 1);
    end

    // clock periods from the edges' own times
    edges = env.edge_times.size();
    wide_period = (env.edge_times[edges-1] - env.edge_times[0]) / real'(edges - 1);
    core_period = (core_last_time - core_first_time) / real'(core_edges - 1);
    measured_ppm = (wide_period / (core_period * 0.8) - 1.0) * 1.0e6;
    checks.check(wide_period > real'(wide_clock.period_fs) * 1.0e-6 - 1.0e-9 &&
                 wide_period < real'(wide_clock.period_fs) * 1.0e-6 + 1.0e-9, $sformatf(
                 "wide period %.7f ns over %0d edges, chosen %0d fs", wide_period, edges, wide_clock.period_fs));
    checks.check(core_period > CORE_PERIOD_NS - 1.0e-9 && core_period < CORE_PERIOD_NS + 1.0e-9, $sformatf(
                 "core period %.7f ns over %0d edges", core_period, core_edges));
    checks.check(measured_ppm > wide_clock.ppm - 0.01 && measured_ppm < wide_clock.ppm + 0.01 &&
                 measured_ppm >= -200.0 && measured_ppm <= 200.0, $sformatf(
                 "wide period %.3f ppm from 4/5 of the core period, chosen %0d", measured_ppm, wide_clock.ppm));

    for (int s = 0; s < NUM_WIDE; s++) begin
      automatic string rx = $sformatf("mac_rx_wide[%0d]", s);
      automatic string tx = $sformatf("pcs_tx_wide[%0d]", s);
      check_delay(rx, env.rx_in_mon[s], env.mac_rx_mon[s], wide_period);
      check_delay(tx, env.tx_in_mon[s], env.pcs_tx_mon[s], wide_period);
      check_words(rx, env.rx_in_words[s], env.rx_out_words[s], first_edge);
      check_words(tx, env.tx_in_words[s], env.tx_out_words[s], first_edge);
    end

    checks.check(gap5_seen == NUM_WIDE * (GAP5_FRAMES - 1), $sformatf(
                 "%0d frames after a 5-octet gap at line rate", gap5_seen));
    checks.check(min_receive_gap == LEGAL_RX_GAP, $sformatf("shortest legal receive gap %0d octets", min_receive_gap));
    checks.check(lane4_starts > 0 && lane0_starts > 0, $sformatf(
                 "starts in lane 4 (%0d) and lane 0 (%0d)", lane4_starts, lane0_starts));
    checks.check(shared_words > 0, $sformatf("%0d starts that share a word with a terminate", shared_words));
    checks.check(deficit_gaps > 0 &&
                 deficit_gap_sum <= longint'(TX_GAP_MEAN) * deficit_gaps + DEFICIT_SPAN * deficit_runs &&
                 deficit_gap_sum >= longint'(TX_GAP_MEAN) * deficit_gaps - DEFICIT_SPAN * deficit_runs,
                 $sformatf("transmit gaps average %.4f octets over %0d back-to-back gaps in %0d runs",
                           real'(deficit_gap_sum) / real'(deficit_gaps), deficit_gaps, deficit_runs));
    checks.check(narrow_faults == 0 && narrow_words_checked > 0, $sformatf(
                 "narrow entries of wide ports idle in %0d words (%0d not)", narrow_words_checked, narrow_faults));
    checks.check(narrow_rx[NUM_PORTS-1].sent.size() > 0, "frames offered on a narrow entry of a wide port");
    checks.check(env.reset_violations == 0, "wide outputs quiet in reset");
    checks.note($sformatf(
                "%0d frames in on %0d wide slots, %0d lane-4 and %0d lane-0 starts, %0d after 5-octet gaps, %0d shared words",
                frames_in, NUM_WIDE, lane4_starts, lane0_starts, gap5_seen, shared_words));
    checks.note($sformatf("transmit gaps %0d to %0d octets, average %.4f, deficit within %0d to %0d of each run's start",
                          tx_gap_min, tx_gap_max, real'(deficit_gap_sum) / real'(deficit_gaps), deficit_low,
                          deficit_high));
    env.close(outdir);
    check_negative();
    checks.finish();
  end

endmodule
