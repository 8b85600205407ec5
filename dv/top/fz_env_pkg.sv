package fz_env_pkg;

  import fz_pkg::*;
  import fz_frame_pkg::*;

  localparam int PREAMBLE_LEN = 8;
  localparam int MAX_FRAME_WORDS = 385;

  function automatic longint unsigned cycle_ns(longint unsigned cycle);
    return (cycle * 64'd16) / 64'd5;
  endfunction

  // one frame as seen on xgmii

  class fz_xgmii_frame;
    fz_bytes_t data;
    longint unsigned start_cycle;
    longint unsigned term_cycle;
    int term_lane;
    int gap_words;
    bit error_char;
    bit preamble_ok;
    bit terminated;
    int error_lane = -1;
    int error_index = -1;
    int error_after = -1;
    bit end_with_error;
    longint unsigned not_before;
    int gap_request;
    int tag;
    fz_time_bus_t capture;
    bit has_capture;
  endclass

  // xgmii word source, one per port and direction

  class fz_xgmii_gen;
    fz_xgmii_frame queue[$];
    fz_xgmii_frame sent[$];
    fz_xgmii_frame current;
    byte unsigned line[$];
    bit line_ctrl[$];
    int idle_left;
    int min_gap_words = 2;
    bit record_sent = 1;
    // words sent as they stand, ahead of the queued frames, for framing that a frame cannot describe
    fz_xgmii_t raw[$];

    function void push(fz_xgmii_frame frame);
      queue.push_back(frame);
    endfunction

    function bit busy();
      return current != null || queue.size() != 0 || raw.size() != 0;
    endfunction

    local function void load(fz_xgmii_frame frame);
      line.delete();
      line_ctrl.delete();
      line.push_back(8'hFB);
      line_ctrl.push_back(1);
      for (int i = 0; i < 6; i++) begin
        line.push_back(8'h55);
        line_ctrl.push_back(0);
      end
      line.push_back(8'hD5);
      line_ctrl.push_back(0);
      foreach (frame.data[i]) begin
        if (i == frame.error_after) begin
          line.push_back(8'hFE);
          line_ctrl.push_back(1);
        end else begin
          line.push_back(frame.data[i]);
          line_ctrl.push_back(0);
        end
      end
      line.push_back(frame.end_with_error ? 8'hFE : 8'hFD);
      line_ctrl.push_back(1);
      while (line.size() % 4 != 0) begin
        line.push_back(8'h07);
        line_ctrl.push_back(1);
      end
    endfunction

    function fz_xgmii_t next(longint unsigned cycle);
      fz_xgmii_t word = XGMII_IDLE_WORD;
      if (current == null && raw.size() != 0) return raw.pop_front();
      if (current == null) begin
        if (idle_left > 0) begin
          idle_left--;
          return word;
        end
        if (queue.size() == 0 || queue[0].not_before > cycle) return word;
        current = queue.pop_front();
        current.start_cycle = cycle;
        load(current);
      end
      for (int lane = 0; lane < 4; lane++) begin
        word.data[8*lane+:8] = line.pop_front();
        word.ctrl[lane] = line_ctrl.pop_front();
      end
      if (line.size() == 0) begin
        int term_lane = (current.data.size() + PREAMBLE_LEN) % 4;
        int gap = (current.gap_request > 0) ? current.gap_request : 0;
        int need = (term_lane == 0) ? 2 : 3;
        if (min_gap_words > need) need = min_gap_words;
        current.term_cycle = cycle;
        current.term_lane = term_lane;
        idle_left = (gap > need) ? gap : need;
        current.gap_words = idle_left;
        if (record_sent) sent.push_back(current);
        current = null;
      end
      return word;
    endfunction
  endclass

  // xgmii word sink, rebuilds frames

  class fz_xgmii_mon;
    fz_xgmii_frame frames[$];
    fz_xgmii_frame current;
    longint unsigned last_term;
    bit seen_term;
    int errors;
    int index;
    string name;

    function new(string name);
      this.name = name;
    endfunction

    function void sample (fz_xgmii_t word, longint unsigned cycle);
      for (int lane = 0; lane < 4; lane++) begin
        logic [7:0] octet = word.data[8*lane+:8];
        logic ctrl = word.ctrl[lane];
        if (current == null) begin
          if (ctrl && octet == 8'hFB) begin
            if (lane != 0) begin
              errors++;
              $display("%s: start in lane %0d at cycle %0d", name, lane, cycle);
            end
            begin_frame(cycle);
          end else if (!(ctrl && (octet == 8'h07 || octet == 8'h9C))) begin
            if (!(ctrl && octet == 8'hFE)) begin
              errors++;
              if (errors <= 5)
                $display(
                    "%s: unexpected %s %02h outside a frame at cycle %0d", name, ctrl ? "control" : "data", octet, cycle
                );
            end
          end
        end else if (index < PREAMBLE_LEN) begin
          if (ctrl || octet != ((index == 7) ? 8'hD5 : 8'h55)) current.preamble_ok = 0;
          // a control character in the word after the start ends the frame with no bytes
          if (ctrl && index >= 4 && octet != 8'hFE) begin
            if (octet != 8'hFD) begin
              current.error_char  = 1;
              current.error_index = 0;
            end
            finish(cycle, lane, octet == 8'hFD);
            if (lane == 0 && octet == 8'hFB) begin_frame(cycle);
            continue;
          end
          if (ctrl && index >= 4) begin
            current.error_char = 1;
            if (current.error_index < 0) current.error_index = 0;
            if (current.error_lane < 0) current.error_lane = lane;
          end
          index++;
        end else if (ctrl && octet == 8'hFD) begin
          finish(cycle, lane, 1);
        end else if (ctrl && octet == 8'hFE) begin
          current.error_char = 1;
          if (current.error_lane < 0) begin
            current.error_lane  = lane;
            current.error_index = current.data.size();
          end
          current.data.push_back(octet);
        end else if (ctrl) begin
          // a start character in lane 0 ends the frame and begins the next
          bit restart = lane == 0 && octet == 8'hFB;
          current.error_char = 1;
          if (current.error_index < 0) current.error_index = current.data.size();
          finish(cycle, lane, 0);
          if (restart) begin_frame(cycle);
        end else begin
          current.data.push_back(octet);
        end
      end
    endfunction

    local function void begin_frame(longint unsigned cycle);
      current = new();
      current.start_cycle = cycle;
      current.gap_words = seen_term ? int'(cycle - last_term - 1) : -1;
      current.preamble_ok = 1;
      index = 1;
    endfunction

    local function void finish(longint unsigned cycle, int lane, bit terminated);
      current.term_cycle = cycle;
      current.term_lane  = lane;
      current.terminated = terminated;
      frames.push_back(current);
      current   = null;
      last_term = cycle;
      seen_term = 1;
    endfunction
  endclass

  // fixed-latency pcs: a delay line of xgmii words

  class fz_pcs;
    fz_xgmii_t line[$];
    int latency;

    function new(int latency);
      this.latency = latency;
      repeat (latency) line.push_back(XGMII_IDLE_WORD);
    endfunction

    function fz_xgmii_t shift(fz_xgmii_t word);
      line.push_back(word);
      return line.pop_front();
    endfunction
  endclass

  // mac models: fcs added on transmit, checked and stripped on receive

  class fz_mac_rx;
    int good;
    int bad_fcs;
    int errored;

    function bit take(fz_xgmii_frame frame, output fz_bytes_t payload);
      payload = frame.data;
      if (frame.error_char || !frame.terminated || !frame.preamble_ok) begin
        errored++;
        return 0;
      end
      if (!fcs_ok(payload)) begin
        bad_fcs++;
        return 0;
      end
      repeat (4) void'(payload.pop_back());
      good++;
      return 1;
    endfunction
  endclass

  // link with delay, asymmetry, variation, outliers, loss, duplication and bit errors

  class fz_link;
    real delay_ns = 0.0;
    real mean_variation_ns = 0.0;
    real outlier_prob = 0.0;
    real outlier_ns = 0.0;
    real loss_prob = 0.0;
    real dup_prob = 0.0;
    real bit_error_prob = 0.0;
    int losses;
    int duplicates;
    int bit_errors;

    function real sample_delay();
      real value = delay_ns;
      if (mean_variation_ns > 0.0) value += -mean_variation_ns * $ln(1.0 - uniform());
      if (outlier_prob > 0.0 && uniform() < outlier_prob) value += outlier_ns;
      return value;
    endfunction

    static function real uniform();
      return real'($urandom) / 4294967296.0;
    endfunction

    function int copies();
      if (loss_prob > 0.0 && uniform() < loss_prob) begin
        losses++;
        return 0;
      end
      if (dup_prob > 0.0 && uniform() < dup_prob) begin
        duplicates++;
        return 2;
      end
      return 1;
    endfunction

    // flips one bit of the frame body, never the preamble
    function bit corrupt(ref fz_bytes_t data);
      int position;
      if (bit_error_prob <= 0.0 || uniform() >= bit_error_prob) return 0;
      position = $urandom_range(data.size() * 8 - 1);
      data[position/8] ^= 8'(1 << (position % 8));
      bit_errors++;
      return 1;
    endfunction
  endclass

  // axi4-stream frames

  class fz_stream_frame;
    fz_bytes_t data;
    int port;
    bit abort;
    bit sof_missing;
    // tkeep of a beat, by beat index, in place of the one the data length gives
    bit [7:0] keep_override[int];
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned not_before;
    int tag;
  endclass

  typedef struct packed {
    logic        valid;
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic [3:0]  user;
  } fz_beat_t;

  // cpu stream in driver (switch cpu port toward the block)

  class fz_stream_src;
    fz_stream_frame queue[$];
    fz_stream_frame current;
    fz_stream_frame sent[$];
    int offset;
    fz_beat_t beat = '0;
    int valid_percent = 100;
    int port_lsb;
    int sof_bit = 3;

    function void push(fz_stream_frame frame);
      queue.push_back(frame);
    endfunction

    function bit busy();
      return current != null || queue.size() != 0 || beat.valid;
    endfunction

    // drops the frame in flight, so the next beat offered starts a frame
    function void abandon();
      current = null;
      beat = '0;
    endfunction

    // ready is the value sampled at this edge for the beat offered before it
    function fz_beat_t next(bit ready, longint unsigned cycle);
      if (beat.valid && ready) begin
        if (beat.last) begin
          current.last_cycle = cycle;
          sent.push_back(current);
          current = null;
        end
        beat.valid = 0;
      end
      if (!beat.valid) begin
        if (current == null && queue.size() != 0 && queue[0].not_before <= cycle) begin
          current = queue.pop_front();
          current.first_cycle = cycle;
          offset = 0;
        end
        if (current != null && $urandom_range(99) < valid_percent) begin
          int count = current.data.size() - offset;
          if (count > 8) count = 8;
          beat = '0;
          beat.valid = 1;
          for (int i = 0; i < count; i++) begin
            beat.data[8*i+:8] = current.data[offset+i];
            beat.keep[i] = 1;
          end
          if (current.keep_override.exists(offset / 8)) beat.keep = current.keep_override[offset/8];
          beat.last = offset + count >= current.data.size();
          beat.user = 4'(current.port << port_lsb);
          beat.user[sof_bit] = (offset == 0) && !current.sof_missing;
          offset += count;
        end
      end
      return beat;
    endfunction
  endclass

  // cpu stream out collector (block toward the switch cpu port)

  class fz_stream_sink;
    fz_stream_frame frames[$];
    fz_stream_frame current;
    int ready_percent = 100;
    int port_lsb;
    int abort_bit = 3;
    int aborted;
    int errors;
    string name;

    function new(string name);
      this.name = name;
    endfunction

    function bit ready();
      return $urandom_range(99) < ready_percent;
    endfunction

    function void sample (fz_beat_t beat, bit ready, longint unsigned cycle);
      if (!(beat.valid && ready)) return;
      if (current == null) begin
        current = new();
        current.first_cycle = cycle;
        current.port = (beat.user >> port_lsb) & 3'h7;
      end
      for (int i = 0; i < 8; i++) begin
        if (beat.keep[i]) current.data.push_back(beat.data[8*i+:8]);
        else if (!beat.last && !beat.user[abort_bit]) begin
          errors++;
          $error("%s: sparse tkeep %02h mid-frame at cycle %0d", name, beat.keep, cycle);
        end
      end
      if (beat.last) begin
        current.last_cycle = cycle;
        current.abort = beat.user[abort_bit];
        if (current.abort) aborted++;
        else frames.push_back(current);
        current = null;
      end
    endfunction
  endclass

  // axi4-lite host

  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    int tag;
  } fz_axil_op_t;

  typedef struct {
    fz_axil_op_t op;
    logic [31:0] rdata;
    logic [1:0] resp;
    longint unsigned cycle;
    longint unsigned address_cycle;
  } fz_axil_done_t;

  typedef struct packed {
    logic        awvalid;
    logic [15:0] awaddr;
    logic        wvalid;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
    logic        bready;
    logic        arvalid;
    logic [15:0] araddr;
    logic        rready;
  } fz_axil_req_t;

  typedef struct packed {
    logic        awready;
    logic        wready;
    logic        bvalid;
    logic [1:0]  bresp;
    logic        arready;
    logic        rvalid;
    logic [31:0] rdata;
    logic [1:0]  rresp;
  } fz_axil_rsp_t;

  class fz_axil_host;
    fz_axil_op_t queue[$];
    fz_axil_done_t done[$];
    fz_axil_op_t active;
    bit busy_op;
    bit aw_done;
    bit w_done;
    fz_axil_req_t req = '0;
    int timeout_cycles = 2000;
    longint unsigned issued;
    longint unsigned address_cycle;

    function void write(logic [15:0] addr, logic [31:0] data, int tag = 0);
      fz_axil_op_t op;
      op.write = 1;
      op.addr  = addr;
      op.data  = data;
      op.strb  = 4'hF;
      op.tag   = tag;
      queue.push_back(op);
    endfunction

    function void read(logic [15:0] addr, int tag = 0);
      fz_axil_op_t op;
      op.write = 0;
      op.addr  = addr;
      op.data  = 0;
      op.strb  = 0;
      op.tag   = tag;
      queue.push_back(op);
    endfunction

    function bit idle();
      return !busy_op && queue.size() == 0;
    endfunction

    // a reset ends the access in flight without a response
    function void abandon();
      busy_op = 0;
      req = '0;
    endfunction

    // rsp holds the block's outputs sampled at this edge
    function fz_axil_req_t next(fz_axil_rsp_t rsp, longint unsigned cycle);
      if (busy_op) begin
        if (active.write) begin
          if (req.awvalid && rsp.awready) begin
            req.awvalid = 0;
            aw_done = 1;
            address_cycle = cycle;
          end
          if (req.wvalid && rsp.wready) begin
            req.wvalid = 0;
            w_done = 1;
          end
          if (req.bready && rsp.bvalid) begin
            fz_axil_done_t result;
            result.op = active;
            result.resp = rsp.bresp;
            result.rdata = 0;
            result.cycle = cycle;
            result.address_cycle = address_cycle;
            done.push_back(result);
            req.bready = 0;
            busy_op = 0;
          end else if (aw_done && w_done) begin
            req.bready = 1;
          end
        end else begin
          if (req.arvalid && rsp.arready) begin
            req.arvalid = 0;
            req.rready = 1;
            address_cycle = cycle;
          end
          if (req.rready && rsp.rvalid) begin
            fz_axil_done_t result;
            result.op = active;
            result.resp = rsp.rresp;
            result.rdata = rsp.rdata;
            result.cycle = cycle;
            result.address_cycle = address_cycle;
            done.push_back(result);
            req.rready = 0;
            busy_op = 0;
          end
        end
        if (busy_op && cycle - issued > timeout_cycles)
          $fatal(
              1,
              "axi4-lite %s at %04h got no response in %0d cycles",
              active.write ? "write" : "read",
              active.addr,
              timeout_cycles
          );
      end
      if (!busy_op && queue.size() != 0) begin
        active = queue.pop_front();
        busy_op = 1;
        aw_done = 0;
        w_done = 0;
        issued = cycle;
        req = '0;
        if (active.write) begin
          req.awvalid = 1;
          req.awaddr  = active.addr;
          req.wvalid  = 1;
          req.wdata   = active.data;
          req.wstrb   = active.strb;
        end else begin
          req.arvalid = 1;
          req.araddr  = active.addr;
        end
      end
      return req;
    endfunction
  endclass

  // axi4-lite protocol checker of the register port, bench side (master) and block side (slave)

  localparam logic [1:0] AXIL_OKAY = 2'b00;
  localparam logic [1:0] AXIL_SLVERR = 2'b10;

  class fz_axil_checker;
    string name;
    int print_limit = 20;
    int violations;
    longint unsigned writes;
    longint unsigned reads;
    longint unsigned edges;
    longint unsigned cycle;
    bit running;
    fz_axil_req_t last_req;
    fz_axil_rsp_t last_rsp;
    logic [15:0] write_addresses[$];
    int write_data;
    logic [15:0] writes_open[$];
    logic [15:0] reads_open[$];

    function new(string name);
      this.name = name;
    endfunction

    function void fail(string side, string rule);
      violations++;
      if (violations <= print_limit) $error("%s: axi4-lite %s broke the rule: %s, cycle %0d", name, side, rule, cycle);
    endfunction

    function bit legal_resp(logic [1:0] resp);
      return resp === AXIL_OKAY || resp === AXIL_SLVERR;
    endfunction

    // a reset drops every request held or answered, and the next edge starts afresh
    function void sample(logic rst_n, fz_axil_req_t req, fz_axil_rsp_t rsp);
      edges++;
      if (rst_n !== 1'b1) begin
        running = 0;
        cycle = 0;
        write_addresses.delete();
        write_data = 0;
        writes_open.delete();
        reads_open.delete();
        return;
      end

      // valid and ready known
      if ($isunknown({req.awvalid, req.wvalid, req.bready, req.arvalid, req.rready}))
        fail("master", $sformatf("valid or ready unknown (awvalid %b wvalid %b bready %b arvalid %b rready %b)",
                                 req.awvalid, req.wvalid, req.bready, req.arvalid, req.rready));
      if ($isunknown({rsp.awready, rsp.wready, rsp.bvalid, rsp.arready, rsp.rvalid}))
        fail("slave", $sformatf("valid or ready unknown (awready %b wready %b bvalid %b arready %b rvalid %b)",
                                rsp.awready, rsp.wready, rsp.bvalid, rsp.arready, rsp.rvalid));

      // payload known while valid
      if (req.awvalid === 1'b1 && $isunknown(req.awaddr))
        fail("master", $sformatf("awaddr %h unknown while awvalid", req.awaddr));
      if (req.wvalid === 1'b1 && $isunknown({req.wdata, req.wstrb}))
        fail("master", $sformatf("wdata %h or wstrb %b unknown while wvalid", req.wdata, req.wstrb));
      if (req.arvalid === 1'b1 && $isunknown(req.araddr))
        fail("master", $sformatf("araddr %h unknown while arvalid", req.araddr));
      if (rsp.bvalid === 1'b1 && $isunknown(rsp.bresp))
        fail("slave", $sformatf("bresp %b unknown while bvalid", rsp.bresp));
      if (rsp.rvalid === 1'b1 && $isunknown({rsp.rdata, rsp.rresp}))
        fail("slave", $sformatf("rdata %h or rresp %b unknown while rvalid", rsp.rdata, rsp.rresp));

      // a valid stays high, its payload unchanged, until its handshake
      if (running) begin
        if (last_req.awvalid === 1'b1 && last_rsp.awready !== 1'b1 &&
            (req.awvalid !== 1'b1 || req.awaddr !== last_req.awaddr))
          fail("master", $sformatf("write address %h dropped or changed to %h (awvalid %b) before awready",
                                   last_req.awaddr, req.awaddr, req.awvalid));
        if (last_req.wvalid === 1'b1 && last_rsp.wready !== 1'b1 &&
            (req.wvalid !== 1'b1 || req.wdata !== last_req.wdata || req.wstrb !== last_req.wstrb))
          fail("master", $sformatf("write data %h/%b dropped or changed to %h/%b (wvalid %b) before wready",
                                   last_req.wdata, last_req.wstrb, req.wdata, req.wstrb, req.wvalid));
        if (last_req.arvalid === 1'b1 && last_rsp.arready !== 1'b1 &&
            (req.arvalid !== 1'b1 || req.araddr !== last_req.araddr))
          fail("master", $sformatf("read address %h dropped or changed to %h (arvalid %b) before arready",
                                   last_req.araddr, req.araddr, req.arvalid));
        if (last_rsp.bvalid === 1'b1 && last_req.bready !== 1'b1 &&
            (rsp.bvalid !== 1'b1 || rsp.bresp !== last_rsp.bresp))
          fail("slave", $sformatf("write response %b dropped or changed to %b (bvalid %b) before bready",
                                  last_rsp.bresp, rsp.bresp, rsp.bvalid));
        if (last_rsp.rvalid === 1'b1 && last_req.rready !== 1'b1 &&
            (rsp.rvalid !== 1'b1 || rsp.rdata !== last_rsp.rdata || rsp.rresp !== last_rsp.rresp))
          fail("slave", $sformatf("read response %h/%b dropped or changed to %h/%b (rvalid %b) before rready",
                                  last_rsp.rdata, last_rsp.rresp, rsp.rdata, rsp.rresp, rsp.rvalid));
      end

      // Responses are matched against requests taken at earlier edges, so the handshakes of this
      // edge are recorded only after the responses have been judged.
      if (rsp.bvalid === 1'b1) begin
        if (writes_open.size() == 0)
          fail("slave", $sformatf("write response %b with no write whose address and data were both taken", rsp.bresp));
        else if (!legal_resp(rsp.bresp))
          fail("slave", $sformatf("write response %b to %h is neither OKAY nor SLVERR", rsp.bresp, writes_open[0]));
        if (req.bready === 1'b1 && writes_open.size() != 0) begin
          void'(writes_open.pop_front());
          writes++;
        end
      end
      if (rsp.rvalid === 1'b1) begin
        if (reads_open.size() == 0)
          fail("slave", $sformatf("read response %h/%b with no read address taken", rsp.rdata, rsp.rresp));
        else if (!legal_resp(rsp.rresp))
          fail("slave", $sformatf("read response %b to %h is neither OKAY nor SLVERR", rsp.rresp, reads_open[0]));
        if (req.rready === 1'b1 && reads_open.size() != 0) begin
          void'(reads_open.pop_front());
          reads++;
        end
      end

      // handshakes of this edge
      if (req.awvalid === 1'b1 && rsp.awready === 1'b1) write_addresses.push_back(req.awaddr);
      if (req.wvalid === 1'b1 && rsp.wready === 1'b1) write_data++;
      while (write_addresses.size() != 0 && write_data != 0) begin
        writes_open.push_back(write_addresses.pop_front());
        write_data--;
      end
      if (req.arvalid === 1'b1 && rsp.arready === 1'b1) reads_open.push_back(req.araddr);

      last_req = req;
      last_rsp = rsp;
      running = 1;
      cycle++;
    endfunction

    function void report();
      $display("%s: axi4-lite checker saw %0d writes and %0d reads answered, %0d violations", name, writes, reads,
               violations);
    endfunction
  endclass

  // time bus history, read at the phc boundary

  class fz_time_history;
    localparam int DEPTH = 8192;
    fz_time_bus_t ring[DEPTH];
    longint unsigned newest = 0;
    bit valid;

    function void record(fz_time_bus_t value, longint unsigned cycle);
      ring[cycle%DEPTH] = value;
      newest = cycle;
      valid = 1;
    endfunction

    function bit has(longint unsigned cycle);
      return valid && cycle <= newest && newest - cycle < DEPTH;
    endfunction

    function fz_time_bus_t at(longint unsigned cycle);
      if (!has(cycle)) $fatal(1, "time bus at cycle %0d not recorded (newest %0d)", cycle, newest);
      return ring[cycle%DEPTH];
    endfunction
  endclass

  // noisy 1pps: one edge a second of cycles, with jitter and glitches ahead of the edge

  class fz_pps_source;
    longint unsigned next_edge;
    longint unsigned period_cycles = 64'd312_500_000;
    int width_cycles = 1000;
    int jitter_cycles;
    real glitch_prob;
    int glitch_lead = 100;
    int glitch_width = 2;
    longint unsigned edges[$];
    longint unsigned glitches[$];
    longint unsigned high_until;
    longint signed glitch_at = -1;

    function void schedule(longint unsigned edge_cycle);
      next_edge = edge_cycle;
      glitch_at = -1;
      if (glitch_prob > 0.0 && fz_link::uniform() < glitch_prob && edge_cycle > glitch_lead)
        glitch_at = edge_cycle - glitch_lead;
    endfunction

    function bit level(longint unsigned cycle);
      if (cycle == next_edge) begin
        edges.push_back(cycle);
        high_until = cycle + width_cycles;
        schedule(cycle + period_cycles + $urandom_range(2 * jitter_cycles) - jitter_cycles);
      end
      if (glitch_at >= 0 && cycle >= glitch_at && cycle < glitch_at + glitch_width) begin
        if (cycle == glitch_at) glitches.push_back(cycle);
        return 1;
      end
      return cycle < high_until;
    endfunction
  endclass

endpackage
