module tb_short_reset;

  import fz_pkg::*;
  import fz_frame_pkg::*;
  import fz_env_pkg::*;
  import fz_tb_util_pkg::*;
  import fz_top_env_pkg::*;
  import fz_regmap_pkg::*;

  // set by the block's file list
  parameter int NUM_PORTS = 8;

  localparam int INSTANCES = 6;
  localparam int RESET_DRAIN_CYCLES = SHORT_RESET_DRAIN;
  localparam int RUN_CYCLES = 3000;
  localparam longint unsigned WATCHDOG_EDGES = 20_000;

  // registers that fz_regmap_pkg leaves out
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam int TB_PPS_CTRL = 16'h28;
  localparam int TB_PPS_COMPENSATION = 16'h2C;
  localparam int TB_PPS_WIDTH = 16'h30;

  // reset values from the registers chapter
  localparam logic [31:0] ID_RESET = 32'h465A_0100;
  localparam logic [31:0] AGE_RESET = 32'h000A_7A12;
  localparam logic [31:0] PPS_WIDTH_RESET = 32'd31_250_000;
  localparam logic [31:0] DRAIN_STATUS_RESET = 32'h0000_0001;
  localparam int IRQ_DRAIN_DONE = 11;

  // BUILD bits 27:24 and the WIDE_READY and WIDE_NOT_READY interrupts belong to the wide ports,
  // which the port list of this top does not have yet, so they are not judged
  localparam logic [31:0] BUILD_JUDGED = 32'hF0FF_FFFF;
  localparam logic [31:0] IRQ_JUDGED = 32'hCFFF_FFFF;
  localparam logic [31:0] BUILD_EXPECTED = {12'd0, 4'(NUM_DOMAINS), 5'd0, 3'b111, 8'(NUM_PORTS)};

  localparam fz_xgmii_t ERROR_COLUMN = '{data: 32'hFEFE_FEFE, ctrl: 4'hF};

  // abort beat after each reset, by this cycle at the latest
  localparam int ABORT_BY = 100;
  // an access that got no response by then is a failure
  localparam int ACCESS_LIMIT = 64;

  // The trapped-frame beat offered in cycle 0 after each reset: a whole frame of one beat from
  // port 0, eight octets long and so malformed for its length (CPU path, Framing), which the
  // receive unit only counts. A frame for software would set SWQ, which the IRQ_STATUS reads
  // below judge.
  localparam logic [7:0] TRAPPED_KEEP = 8'hFF;
  localparam logic [3:0] TRAPPED_USER = 4'h8;
  // o_cpu_in_tready is low in cycle 0 after reset and high from cycle 1, since no frame waits in
  // the decided queue, so the beat is taken in cycle 1 (CPU path, Stalls, and Interface, Clock
  // and reset)
  localparam int READY_LOW_CYCLES = 1;
  localparam int TRAPPED_TAKEN = 1;

  // the mid-operation reset lands at these cycles from the start of a frame on the inputs: before
  // it, inside the shim only, on the output's start word, inside the frame at both ends, inside
  // the frame at the output only, and after it
  localparam int FRAME_CYCLE = 2200;
  localparam int RESET_OFFSET[INSTANCES] = '{-3, 5, 12, 16, 30, 60};

  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] expected;
    logic [1:0] resp;
    int not_before;
    bit first;
    string name;
  } access_t;

  typedef struct packed {
    fz_xgmii_t [NUM_PORTS-1:0] mac_rx;
    fz_xgmii_t [NUM_PORTS-1:0] pcs_tx;
    logic cpu_in_tready;
    logic cpu_out_tvalid;
    logic [63:0] cpu_out_tdata;
    logic [7:0] cpu_out_tkeep;
    logic cpu_out_tlast;
    logic [3:0] cpu_out_tuser;
    fz_axil_rsp_t axil;
    logic irq;
    logic [NUM_DOMAINS-1:0] pps;
  } outputs_t;

  typedef struct packed {
    logic rst_n;
    fz_xgmii_t pcs_rx;
    fz_xgmii_t mac_tx;
    logic cpu_out_tready;
    logic cpu_in_tvalid;
    logic [63:0] cpu_in_tdata;
    fz_axil_req_t axil;
  } inputs_t;

  // one XGMII direction of port 0 by the Interface chapter's reset rules: idle in reset with an
  // error column in the first reset cycle for a cut frame, the input idled after reset until a
  // start in lane 0, and every other word SHIM_LATENCY cycles later
  class xgmii_line;
    string name;
    fz_xgmii_t expected[$];
    bit either[$];
    bit in_frame;
    bit resync;
    bit reset_before;
    bit power_up = 1;
    int words;
    fz_checker checks;

    function new(string name, fz_checker checks);
      this.name = name;
      this.checks = checks;
    endfunction

    static function bit has_control(fz_xgmii_t word, logic [7:0] code);
      for (int column = 0; column < 4; column++)
        if (word.ctrl[column] && word.data[8*column+:8] == code) return 1;
      return 0;
    endfunction

    static function bit starts_frame(fz_xgmii_t word);
      return word.ctrl[0] && word.data[7:0] == XGMII_START;
    endfunction

    function void compare(fz_xgmii_t seen, longint unsigned edge_number);
      fz_xgmii_t want;
      bit loose;
      if (expected.size() == 0) return;
      want = expected.pop_front();
      loose = either.pop_front();
      if (loose) begin
        checks.check(seen === XGMII_IDLE_WORD || seen === ERROR_COLUMN, $sformatf(
                     "%s edge %0d: %09h in the first reset cycle after power-up, idle or an error column expected",
                     name, edge_number, seen));
        want = seen;
      end else if (seen !== want) begin
        checks.check(0, $sformatf("%s edge %0d: %09h, expected %09h", name, edge_number, seen, want));
      end else begin
        words++;
      end
      if (starts_frame(want)) in_frame = 1;
      if (has_control(want, XGMII_TERM) || want === ERROR_COLUMN) in_frame = 0;
    endfunction

    // the edge that samples rst_n and the input word
    function void step(bit rst_n, fz_xgmii_t word);
      if (!rst_n) begin
        bit first = !reset_before;
        expected.delete();
        either.delete();
        expected.push_back(first && in_frame ? ERROR_COLUMN : XGMII_IDLE_WORD);
        either.push_back(first && power_up);
        repeat (SHIM_LATENCY - 1) begin
          expected.push_back(XGMII_IDLE_WORD);
          either.push_back(0);
        end
        in_frame = 0;
        resync = 1;
        reset_before = 1;
        return;
      end
      reset_before = 0;
      power_up = 0;
      if (expected.size() == 0) return;
      if (resync && starts_frame(word)) resync = 0;
      expected.push_back(resync ? XGMII_IDLE_WORD : word);
      either.push_back(0);
    endfunction
  endclass

  // one block from power-up to the end of the run
  class block_run;
    int index;
    int reset_edges;
    int phase;
    longint unsigned edge_count;
    longint signed cycle = -1;
    bit finished;
    inputs_t in_r;
    bit reset_before;
    bit reset_edge_seen;

    xgmii_line rx_line;
    xgmii_line tx_line;
    fz_xgmii_gen rx_gen = new();
    fz_xgmii_gen tx_gen = new();
    int reset_at;

    // register port
    access_t script[$];
    access_t op;
    bit op_active;
    longint signed offered;
    longint signed taken;
    bit aw_done;
    bit w_done;
    bit ar_done;
    fz_axil_checker protocol;
    int answered;

    // interrupt and 1PPS expectations, cycles from the last reset
    longint signed enable_executed;
    longint signed clear_executed;
    int pps_first[NUM_DOMAINS];
    int pps_width[NUM_DOMAINS];

    // trapped-frame stream: the beat offered from cycle 0 until taken, the cycle in which it was
    // taken and the cycles with ready low after each reset, judged at the end of the run so that
    // the other checks still run in Verilator, which stops at the first error
    bit trapped_offered;
    logic [63:0] trapped_data;
    longint signed trapped_taken[2] = '{-1, -1};
    int ready_low[2];
    longint signed ready_low_first[2];

    // generated-frame stream

    int transfers;
    bit beat_waiting;
    logic [76:0] beat_held;
    fz_checker checks;

    function new(int index, fz_checker checks);
      this.index = index;
      this.checks = checks;
      reset_edges = 1 + index % 3;
      rx_line = new($sformatf("instance %0d mac_rx", index), checks);
      tx_line = new($sformatf("instance %0d pcs_tx", index), checks);
      protocol = new($sformatf("tb_short_reset instance %0d", index));
      rx_gen.record_sent = 0;
      tx_gen.record_sent = 0;
      in_r = '0;
      in_r.pcs_rx = XGMII_IDLE_WORD;
      in_r.mac_tx = XGMII_IDLE_WORD;
    endfunction

    function void add(bit write, logic [15:0] addr, logic [31:0] data, logic [31:0] mask, logic [31:0] expected,
                      logic [1:0] resp, int not_before, string name, bit first = 0);
      access_t access;
      access.write = write;
      access.addr = addr;
      access.data = data;
      access.mask = mask;
      access.expected = expected;
      access.resp = resp;
      access.not_before = not_before;
      access.first = first;
      access.name = name;
      script.push_back(access);
    endfunction

    function void read(logic [15:0] addr, logic [31:0] expected, string name, int not_before = 0,
                       logic [31:0] mask = '1, logic [1:0] resp = AXIL_OKAY, bit first = 0);
      add(0, addr, 0, mask, expected, resp, not_before, name, first);
    endfunction

    function void write(logic [15:0] addr, logic [31:0] data, string name, int not_before = 0);
      add(1, addr, data, 0, 0, AXIL_OKAY, not_before, name);
    endfunction

    // accesses after every reset: reset values first, from the first cycle on, then the settings
    // of the interrupt and of two 1PPS outputs, and the post-reset window's end
    function void plan_after_reset();
      logic [31:0] clock_id = $urandom;
      int threshold[NUM_DOMAINS];
      script.delete();
      enable_executed = -1;
      clear_executed = -1;
      transfers = 0;
      beat_waiting = 0;
      trapped_offered = 1;
      trapped_data = {$urandom, $urandom};
      foreach (pps_first[t]) pps_first[t] = -1;

      read(REG_ID, ID_RESET, "ID", 0, '1, AXIL_OKAY, 1);
      read(REG_BUILD, BUILD_EXPECTED, "BUILD", 0, BUILD_JUDGED);
      read(REG_AGE, AGE_RESET, "AGE");
      read(REG_DRAIN_STATUS, DRAIN_STATUS_RESET, "DRAIN_STATUS in the post-reset window");
      read(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
      read(REG_CLOCK_ID_HI, 0, "CLOCK_ID_HI");
      read(REG_CLOCK_ID_LO, 0, "CLOCK_ID_LO");
      read(tb_reg(0, TB_PPS_CTRL), 0, "TB_PPS_CTRL of time base 0");
      read(tb_reg(0, TB_PPS_WIDTH), PPS_WIDTH_RESET, "TB_PPS_WIDTH of time base 0");
      if (NUM_PORTS < MAX_PORTS) read(port_reg(NUM_PORTS, 16'h00), 0, "PORT_CTRL of an unmapped port", 0, '1, AXIL_SLVERR);

      write(REG_CLOCK_ID_LO, clock_id, "CLOCK_ID_LO");
      read(REG_CLOCK_ID_LO, clock_id, "CLOCK_ID_LO written");
      write(REG_IRQ_ENABLE, 32'(1) << IRQ_DRAIN_DONE, "IRQ_ENABLE");
      read(REG_IRQ_ENABLE, 32'(1) << IRQ_DRAIN_DONE, "IRQ_ENABLE written");

      // A compensation of 10^9 - h puts the threshold at h ns, which the time base, equal to
      // the free-running counter until a command, first reaches in cycle 4 + ceil(5 h / 16).
      pps_width[0] = 3 + index;
      pps_width[3] = 1;
      threshold[0] = $urandom_range(2000, 6000);
      threshold[3] = $urandom_range(2000, 6000);
      foreach (threshold[t]) begin
        if (t != 0 && t != 3) continue;
        write(tb_reg(t, TB_PPS_WIDTH), t == 0 ? pps_width[t] : 0, $sformatf("TB_PPS_WIDTH of time base %0d", t));
        write(tb_reg(t, TB_PPS_COMPENSATION), 1_000_000_000 - threshold[t],
              $sformatf("TB_PPS_COMPENSATION of time base %0d", t));
        write(tb_reg(t, TB_PPS_CTRL), 1, $sformatf("TB_PPS_CTRL of time base %0d", t));
        pps_first[t] = 4 + (5 * threshold[t] + 15) / 16 + 1;
      end
      read(tb_reg(0, TB_PPS_WIDTH), pps_width[0], "TB_PPS_WIDTH of time base 0 written");
      read(tb_reg(3, TB_PPS_CTRL), 1, "TB_PPS_CTRL of time base 3 written");

      read(REG_DRAIN_STATUS, 0, "DRAIN_STATUS after the post-reset window", RESET_DRAIN_CYCLES + 100);
      read(REG_IRQ_STATUS, 32'(1) << IRQ_DRAIN_DONE, "IRQ_STATUS after the post-reset window", 0, IRQ_JUDGED);
      write(REG_IRQ_STATUS, 32'(1) << IRQ_DRAIN_DONE, "IRQ_STATUS clear");
      read(REG_IRQ_STATUS, 0, "IRQ_STATUS cleared", 0, IRQ_JUDGED);
    endfunction

    // Before the mid-operation reset, a write is left taken but not executed on the odd
    // instances and a read on the even ones. Reset must drop both, so CLOCK_ID_HI reads zero again.
    function void plan_cut_access();
      if (index % 2 == 0) read(REG_ID, ID_RESET, "read cut by reset", reset_at - 1);
      else write(REG_CLOCK_ID_HI, 32'hC0FF_EE00 | index, "write cut by reset", reset_at - 1);
    endfunction

    function fz_bytes_t plain_frame(int number);
      fz_frame frame = new();
      frame.src_mac = {16'h0200, 16'(index), 16'(number)};
      frame.dst_mac = {16'h0200, 32'($urandom)};
      frame.enc = ENC_L2;
      frame.ethertype = 16'h88B5;
      repeat ($urandom_range(80, 120)) frame.payload.push_back(8'($urandom));
      return frame.build_with_fcs();
    endfunction

    function void send_frames(int number);
      fz_xgmii_frame rx_frame = new();
      fz_xgmii_frame tx_frame = new();
      rx_frame.data = plain_frame(number);
      tx_frame.data = plain_frame(number + 100);
      rx_gen.push(rx_frame);
      tx_gen.push(tx_frame);
    endfunction

    function logic [76:0] beat_of(outputs_t outs);
      return {outs.cpu_out_tdata, outs.cpu_out_tkeep, outs.cpu_out_tlast, outs.cpu_out_tuser};
    endfunction

    // every ready and valid low, no interrupt and no pulse, in a cycle after a reset edge with
    // reset still low
    function void check_in_reset(outputs_t outs);
      checks.check(!outs.cpu_in_tready && !outs.cpu_out_tvalid && !outs.axil.awready && !outs.axil.wready &&
                   !outs.axil.arready && !outs.axil.bvalid && !outs.axil.rvalid && !outs.irq && outs.pps == 0,
                   $sformatf("instance %0d edge %0d in reset: cpu ready %b valid %b, axil %p, irq %b, pps %b",
                             index, edge_count, outs.cpu_in_tready, outs.cpu_out_tvalid, outs.axil, outs.irq,
                             outs.pps));
    endfunction

    function void check_known(outputs_t outs);
      checks.check(!$isunknown(outs), $sformatf("instance %0d edge %0d: outputs known (%p)", index, edge_count, outs));
    endfunction

    function void check_stream(outputs_t outs);
      logic [76:0] beat = beat_of(outs);
      if (beat_waiting)
        checks.check(outs.cpu_out_tvalid && beat == beat_held, $sformatf(
                     "instance %0d cycle %0d: generated beat held until ready", index, cycle));
      beat_waiting = outs.cpu_out_tvalid && !in_r.cpu_out_tready;
      beat_held = beat;
      if (outs.cpu_out_tvalid && in_r.cpu_out_tready) begin
        transfers++;
        if (transfers == 1)
          checks.check(outs.cpu_out_tlast && outs.cpu_out_tkeep == 0 && outs.cpu_out_tdata == 0 &&
                       outs.cpu_out_tuser == 4'h8, $sformatf(
                       "instance %0d cycle %0d: first generated transfer after reset is the abort beat (last %b keep %02h data %016h user %h)",
                       index, cycle, outs.cpu_out_tlast, outs.cpu_out_tkeep, outs.cpu_out_tdata, outs.cpu_out_tuser));
        else
          checks.check(0, $sformatf("instance %0d cycle %0d: generated transfer %0d with every context disabled",
                                    index, cycle, transfers));
      end
      if (cycle == ABORT_BY)
        checks.check(transfers == 1, $sformatf("instance %0d: abort beat taken by cycle %0d after reset %0d",
                                               index, ABORT_BY, phase));
    endfunction

    function void check_levels(outputs_t outs);
      bit irq_expected = enable_executed >= 0 && cycle >= enable_executed + 2 && cycle >= RESET_DRAIN_CYCLES + 2 &&
          (clear_executed < 0 || cycle <= clear_executed + 1);
      logic [NUM_DOMAINS-1:0] pps_expected = '0;
      if (outs.cpu_in_tready !== 1'b1) begin
        if (ready_low[phase] == 0) ready_low_first[phase] = cycle;
        ready_low[phase]++;
      end
      if (in_r.cpu_in_tvalid && outs.cpu_in_tready === 1'b1) begin
        if (trapped_taken[phase] < 0) trapped_taken[phase] = cycle;
        trapped_offered = 0;
      end
      checks.check(outs.irq === irq_expected, $sformatf(
                   "instance %0d cycle %0d after reset %0d: o_irq %b, expected %b (DRAIN_DONE in cycle %0d, enable executed %0d, clear executed %0d)",
                   index, cycle, phase, outs.irq, irq_expected, RESET_DRAIN_CYCLES, enable_executed, clear_executed));
      for (int t = 0; t < NUM_DOMAINS; t++)
        pps_expected[t] = pps_first[t] >= 0 && cycle >= pps_first[t] && cycle < pps_first[t] + pps_width[t];
      checks.check(outs.pps === pps_expected, $sformatf(
                   "instance %0d cycle %0d after reset %0d: o_pps %b, expected %b (pulses from cycles %0d and %0d)",
                   index, cycle, phase, outs.pps, pps_expected, pps_first[0], pps_first[3]));
    endfunction

    // the access in flight against the registers chapter's timing: taken in the cycle offered
    // when that is the first after reset, a response two cycles after it is taken
    function void check_access(outputs_t outs);
      fz_axil_req_t req = in_r.axil;
      fz_axil_rsp_t rsp = outs.axil;
      if (cycle == 0)
        checks.check(rsp.awready && rsp.wready && rsp.arready, $sformatf(
                     "instance %0d: every address and data ready in the first cycle after reset %0d (%b%b%b)",
                     index, phase, rsp.awready, rsp.wready, rsp.arready));
      if (rsp.bvalid && !(op_active && op.write && taken >= 0))
        checks.check(0, $sformatf("instance %0d cycle %0d: write response with no write taken", index, cycle));
      if (rsp.rvalid && !(op_active && !op.write && taken >= 0))
        checks.check(0, $sformatf("instance %0d cycle %0d: read response with no read taken", index, cycle));
      if (!op_active) return;

      if (op.write) begin
        if (req.awvalid && rsp.awready) aw_done = 1;
        if (req.wvalid && rsp.wready) w_done = 1;
        if (aw_done && w_done && taken < 0) begin
          taken = cycle;
          if (op.addr == REG_IRQ_ENABLE) enable_executed = cycle + 1;
          if (op.addr == REG_IRQ_STATUS) clear_executed = cycle + 1;
        end
      end else if (req.arvalid && rsp.arready) begin
        ar_done = 1;
        taken = cycle;
      end
      if (op.first && cycle == offered)
        checks.check(taken == cycle, $sformatf("instance %0d: %s offered in the first cycle after reset %0d taken in it",
                                               index, op.name, phase));

      if ((op.write && rsp.bvalid) || (!op.write && rsp.rvalid)) begin
        logic [1:0] resp = op.write ? rsp.bresp : rsp.rresp;
        checks.check(cycle == taken + 2, $sformatf("instance %0d: %s answered in cycle %0d, two after it was taken in %0d",
                                                   index, op.name, cycle, taken));
        checks.check(resp == op.resp, $sformatf("instance %0d: %s response %b, expected %b", index, op.name, resp,
                                                op.resp));
        if (!op.write)
          checks.check((rsp.rdata & op.mask) == (op.expected & op.mask), $sformatf(
                       "instance %0d cycle %0d after reset %0d: %s reads %08h, expected %08h under mask %08h", index,
                       cycle, phase, op.name, rsp.rdata, op.expected, op.mask));
        op_active = 0;
        answered++;
      end else if (cycle - offered > ACCESS_LIMIT) begin
        checks.check(0, $sformatf("instance %0d: %s got no response in %0d cycles", index, op.name, ACCESS_LIMIT));
        op_active = 0;
      end
    endfunction

    // request of the next cycle, numbered next
    function fz_axil_req_t next_access(longint signed next);
      fz_axil_req_t req = '0;
      if (!op_active && script.size() != 0 && script[0].not_before <= next) begin
        op = script.pop_front();
        op_active = 1;
        offered = next;
        taken = -1;
        aw_done = 0;
        w_done = 0;
        ar_done = 0;
      end
      if (!op_active) return req;
      if (op.write) begin
        req.awvalid = !aw_done;
        req.awaddr = op.addr;
        req.wvalid = !w_done;
        req.wdata = op.data;
        req.wstrb = 4'hF;
        req.bready = 1;
      end else begin
        req.arvalid = !ar_done;
        req.araddr = op.addr;
        req.rready = 1;
      end
      return req;
    endfunction

    function inputs_t tick(outputs_t outs);
      inputs_t ins;
      bit rst_now = in_r.rst_n;
      bit rst_next;
      longint signed next;
      edge_count++;

      // outputs of the cycle that ends at this edge
      if (reset_edge_seen) check_known(outs);
      if (!rst_now && reset_before) check_in_reset(outs);
      rx_line.compare(outs.mac_rx[0], edge_count);
      tx_line.compare(outs.pcs_tx[0], edge_count);
      if (rst_now && cycle >= 0) begin
        check_stream(outs);
        check_levels(outs);
        check_access(outs);
      end
      protocol.sample(rst_now, in_r.axil, outs.axil);
      rx_line.step(rst_now, in_r.pcs_rx);
      tx_line.step(rst_now, in_r.mac_tx);
      if (!rst_now) reset_edge_seen = 1;

      // reset of the next cycle: power-up reset, then one cycle in mid-operation
      if (cycle < 0) rst_next = phase != 0 || edge_count >= reset_edges;
      else rst_next = !(phase == 0 && cycle + 1 == reset_at);
      if (!rst_next) begin
        if (cycle >= 0) begin
          checks.check(script.size() == 0 && op_active && taken == cycle, $sformatf(
                       "instance %0d: every access before the mid-operation reset answered, the last taken in its final cycle",
                       index));
          phase++;
        end
        op_active = 0;
        cycle = -1;
      end else if (!rst_now) begin
        cycle = 0;
        plan_after_reset();
        if (phase == 0) begin
          reset_at = FRAME_CYCLE + RESET_OFFSET[index];
          plan_cut_access();
        end
      end else begin
        cycle++;
      end
      reset_before = !rst_now;
      next = cycle;
      if (cycle >= 0 && rst_now && !finished) begin
        if (phase == 0 && cycle == FRAME_CYCLE - 300) send_frames(1);
        if (phase == 0 && cycle == FRAME_CYCLE) send_frames(2);
        if (phase == 1 && cycle == 300) send_frames(3);
        if (phase == 1 && cycle == RUN_CYCLES) finished = 1;
      end

      // inputs of the next cycle
      ins.rst_n = rst_next;
      ins.pcs_rx = rx_gen.next(edge_count + 1);
      ins.mac_tx = tx_gen.next(edge_count + 1);
      ins.cpu_out_tready = $urandom_range(1);
      ins.cpu_in_tvalid = rst_next && trapped_offered;
      ins.cpu_in_tdata = trapped_data;
      ins.axil = rst_next ? next_access(next) : '0;
      in_r = ins;
      return ins;
    endfunction
  endclass

  fz_checker checks = new("tb_short_reset");

  logic clk = 1'b0;
  initial forever #1.6 clk = ~clk;

  inputs_t ins[INSTANCES];
  outputs_t outs[INSTANCES];
  fz_time_bus_t start_bus[INSTANCES];
  block_run runs[INSTANCES];

  for (genvar i = 0; i < INSTANCES; i++) begin : g_block
    fz_xgmii_t [NUM_PORTS-1:0] pcs_rx;
    fz_xgmii_t [NUM_PORTS-1:0] mac_tx;
    fz_xgmii_t [NUM_PORTS-1:0] mac_rx;
    fz_xgmii_t [NUM_PORTS-1:0] pcs_tx;
    logic cpu_in_tready;
    logic cpu_out_tvalid;
    logic [63:0] cpu_out_tdata;
    logic [7:0] cpu_out_tkeep;
    logic cpu_out_tlast;
    logic [3:0] cpu_out_tuser;
    fz_axil_rsp_t axil;
    logic irq;
    logic [NUM_DOMAINS-1:0] pps;

    always_comb begin
      pcs_rx = {NUM_PORTS{XGMII_IDLE_WORD}};
      mac_tx = {NUM_PORTS{XGMII_IDLE_WORD}};
      pcs_rx[0] = ins[i].pcs_rx;
      mac_tx[0] = ins[i].mac_tx;
    end

    always_comb begin
      outs[i] = {mac_rx, pcs_tx, cpu_in_tready, cpu_out_tvalid, cpu_out_tdata, cpu_out_tkeep, cpu_out_tlast,
                 cpu_out_tuser, axil, irq, pps};
    end

    fz_top #(
        .NUM_PORTS(NUM_PORTS),
        .RESET_DRAIN_CYCLES(RESET_DRAIN_CYCLES)
    ) dut (
        .i_clk(clk),
        .i_rst_n(ins[i].rst_n),
        .i_pcs_rx(pcs_rx),
        .o_mac_rx(mac_rx),
        .i_mac_tx(mac_tx),
        .o_pcs_tx(pcs_tx),
        .i_cpu_in_tvalid(ins[i].cpu_in_tvalid),
        .o_cpu_in_tready(cpu_in_tready),
        .i_cpu_in_tdata(ins[i].cpu_in_tdata),
        .i_cpu_in_tkeep(TRAPPED_KEEP),
        .i_cpu_in_tlast(1'b1),
        .i_cpu_in_tuser(TRAPPED_USER),
        .o_cpu_out_tvalid(cpu_out_tvalid),
        .i_cpu_out_tready(ins[i].cpu_out_tready),
        .o_cpu_out_tdata(cpu_out_tdata),
        .o_cpu_out_tkeep(cpu_out_tkeep),
        .o_cpu_out_tlast(cpu_out_tlast),
        .o_cpu_out_tuser(cpu_out_tuser),
        .i_axil_awvalid(ins[i].axil.awvalid),
        .o_axil_awready(axil.awready),
        .i_axil_awaddr(ins[i].axil.awaddr),
        .i_axil_awprot(3'd0),
        .i_axil_wvalid(ins[i].axil.wvalid),
        .o_axil_wready(axil.wready),
        .i_axil_wdata(ins[i].axil.wdata),
        .i_axil_wstrb(ins[i].axil.wstrb),
        .o_axil_bvalid(axil.bvalid),
        .i_axil_bready(ins[i].axil.bready),
        .o_axil_bresp(axil.bresp),
        .i_axil_arvalid(ins[i].axil.arvalid),
        .o_axil_arready(axil.arready),
        .i_axil_araddr(ins[i].axil.araddr),
        .i_axil_arprot(3'd0),
        .o_axil_rvalid(axil.rvalid),
        .i_axil_rready(ins[i].axil.rready),
        .o_axil_rdata(axil.rdata),
        .o_axil_rresp(axil.rresp),
        .o_irq(irq),
        .i_pps(1'b0),
        .i_event(2'd0),
        .o_pps(pps)
    );

    // the time bus is an observation point of the Interface chapter
    assign start_bus[i] = dut.u_phc.o_time_bus;
  end

  // Outputs and time bus before the first edge, folded into one word per instance. Words that
  // differ show that the simulator gave each instance a random state of its own.
  function automatic logic [63:0] fold(logic [$bits(fz_time_bus_t)+$bits(outputs_t)-1:0] bits);
    logic [63:0] sum = '0;
    for (int k = 0; k < $bits(bits); k += 64) sum ^= 64'(bits >> k);
    return sum;
  endfunction

  logic [63:0] start_state[INSTANCES];

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    foreach (ins[i]) begin
      runs[i] = new(i, checks);
      ins[i] = runs[i].in_r;
    end
    #1;
    foreach (start_state[i]) begin
      start_state[i] = fold({start_bus[i], outs[i]});
      checks.note($sformatf("instance %0d starts from state %016h, reset low for %0d edges", i, start_state[i],
                            runs[i].reset_edges));
    end
  end

  longint unsigned edges;

  always @(posedge clk) begin
    bit done;
    done = 1;
    edges++;
    if (edges > WATCHDOG_EDGES) $fatal(1, "tb_short_reset: watchdog at edge %0d", edges);
    foreach (runs[i]) begin
      ins[i] <= runs[i].tick(outs[i]);
      done &= runs[i].finished;
    end
    if (done) wrap_up();
  end

  function automatic void wrap_up();
    int distinct = 0;
    foreach (runs[i]) begin
      bit seen_before = 0;
      for (int k = 0; k < i; k++) if (start_state[k] == start_state[i]) seen_before = 1;
      if (!seen_before) distinct++;
      foreach (runs[i].ready_low[phase]) begin
        checks.check(runs[i].ready_low[phase] == READY_LOW_CYCLES && runs[i].ready_low_first[phase] == 0, $sformatf(
                     "instance %0d: trapped-frame ready low in cycle 0 only after reset %0d (low in %0d cycles, the first %0d)",
                     i, phase, runs[i].ready_low[phase], runs[i].ready_low_first[phase]));
        checks.check(runs[i].trapped_taken[phase] == TRAPPED_TAKEN, $sformatf(
                     "instance %0d: trapped-frame beat offered in cycle 0 after reset %0d taken in cycle %0d (taken in %0d)",
                     i, phase, TRAPPED_TAKEN, runs[i].trapped_taken[phase]));
      end
      checks.check(runs[i].protocol.violations == 0, $sformatf("instance %0d register port keeps AXI4-Lite", i));
      checks.check(runs[i].rx_line.words > 5_000 && runs[i].tx_line.words > 5_000, $sformatf(
                   "instance %0d XGMII words matched: %0d and %0d", i, runs[i].rx_line.words, runs[i].tx_line.words));
      checks.check(runs[i].script.size() == 0 && !runs[i].op_active, $sformatf(
                   "instance %0d answered every access (%0d)", i, runs[i].answered));
      runs[i].protocol.report();
    end
    checks.note($sformatf("%0d instances from %0d distinct start states", INSTANCES, distinct));
    checks.finish();
  endfunction

endmodule
