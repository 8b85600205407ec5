// one pair of clocks around one FIFO, with its own resets, traffic and scoreboard
module tb_cdc_fifo_case #(
    parameter int     CASE_INDEX = 0,
    parameter int     WIDTH      = 16,
    parameter int     DEPTH      = 8,
    parameter longint WR_PERIOD  = 64'd2_560_000,
    parameter longint RD_PERIOD  = 64'd3_200_000,
    parameter bit     ALIGNED    = 1'b0,
    parameter int     CYCLES     = 20_000,
    parameter bit     BOTH_READ_FIRST = 1'b0
) (
    input  int i_seed,
    output int o_checks,
    output int o_errors,
    output bit o_done
);
  import fz_cdc_tb_pkg::*;

  timeunit 1fs; timeprecision 1fs;

  localparam bit WIDE_WRITES = WR_PERIOD < CORE_PERIOD;
  localparam longint RUN_TIME = longint'(CYCLES) * CORE_PERIOD;
  localparam longint SLOT_TIME = 64'd1_600_000_000;
  localparam int ERROR_LIMIT = 20;

  // flush figures of the chapter for this pair of clocks
  localparam int WR_RESET_FIRST = WIDE_WRITES ? 13 : 11;
  localparam int WR_RESET_LAST = WIDE_WRITES ? 15 : 13;
  localparam longint COMPOUND_LIMIT = 18 * WR_PERIOD + 18 * RD_PERIOD;
  localparam longint RD_RESET_LIMIT = WIDE_WRITES ? 64'd38_500_000 : 64'd40_400_000;
  localparam int RD_FLUSH_LAST = WIDE_WRITES ? 10 : 12;

  typedef struct {
    logic [WIDTH-1:0] data;
    longint accepted;
    int serial;
    int epoch;
    int doom;
  } entry_t;

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;
  logic wr_valid = 1'b0;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_valid;
  logic rd_ready = 1'b0;
  logic [WIDTH-1:0] rd_data;

  fz_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (wr_data),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(rd_ready),
      .o_rd_data (rd_data)
  );

  int unsigned wr_state;
  int unsigned rd_state;
  int unsigned reset_state;
  longint wr_phase;
  longint rd_phase;
  bit running = 1'b0;
  bit done_r = 1'b0;
  assign o_done = done_r;
  bit draining = 1'b0;
  int checks = 0;
  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("tb_cdc_fifo: case %0d at %0t fs: %s", CASE_INDEX, $time, what);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_cdc_fifo: too many mismatches");
  endtask

  // free-running clocks from seed-chosen phases
  initial begin
    wr_state = seed_state(i_seed, 4 * CASE_INDEX);
    rd_state = seed_state(i_seed, 4 * CASE_INDEX + 1);
    reset_state = seed_state(i_seed, 4 * CASE_INDEX + 2);
    wr_phase = ALIGNED ? WR_PERIOD : WR_PERIOD + longint'(draw(wr_state)) % WR_PERIOD;
    rd_phase = ALIGNED ? WR_PERIOD : RD_PERIOD + longint'(draw(rd_state)) % RD_PERIOD;
    running = 1'b1;
  end

  initial begin
    wait (running);
    #(wr_phase);
    forever begin
      wr_clk = 1'b1;
      #(WR_PERIOD / 2);
      wr_clk = 1'b0;
      #(WR_PERIOD - WR_PERIOD / 2);
    end
  end

  initial begin
    wait (running);
    #(rd_phase);
    forever begin
      rd_clk = 1'b1;
      #(RD_PERIOD / 2);
      rd_clk = 1'b0;
      #(RD_PERIOD - RD_PERIOD / 2);
    end
  end

  // reset requests, each taken by its own domain at its next falling edge
  bit wr_reset_request = 1'b0;
  bit rd_reset_request = 1'b0;
  int wr_reset_length = 0;
  int rd_reset_length = 0;
  int resets_wr = 0;
  int resets_rd = 0;
  int resets_both = 0;
  int one_edge_wr = 0;
  int one_edge_rd = 0;

  initial begin
    longint slot_start;
    longint offset;
    int kind;
    wait (running);
    #(20 * CORE_PERIOD);
    slot_start = $time;
    while ($time + SLOT_TIME < RUN_TIME) begin
      #(SLOT_TIME / 2 + longint'(draw(reset_state)) % (SLOT_TIME / 4));
      kind = draw_range(reset_state, 0, 2);
      wr_reset_length = draw_percent(reset_state, 40) ? draw_range(reset_state, 5, 8) : draw_range(reset_state, 1, 4);
      rd_reset_length = draw_range(reset_state, 1, 8);
      // a reset of one edge of each side alone with entries in flight, in every case
      if (kind == 0 && one_edge_wr == 0 && in_flight()) wr_reset_length = 1;
      if (kind == 1 && one_edge_rd == 0 && in_flight()) rd_reset_length = 1;
      if (kind == 0 && wr_reset_length == 1 && in_flight()) one_edge_wr++;
      if (kind == 1 && rd_reset_length == 1 && in_flight()) one_edge_rd++;
      offset = longint'(draw(reset_state)) % (3 * CORE_PERIOD);
      if (kind == 0 || (kind == 2 && !BOTH_READ_FIRST)) wr_reset_request = 1'b1;
      if (kind == 1 || (kind == 2 && BOTH_READ_FIRST)) rd_reset_request = 1'b1;
      if (kind == 2) begin
        #(offset);
        if (BOTH_READ_FIRST) wr_reset_request = 1'b1;
        else rd_reset_request = 1'b1;
      end
      if (kind == 0) resets_wr++;
      else if (kind == 1) resets_rd++;
      else resets_both++;
      slot_start += SLOT_TIME;
      if (slot_start > $time) #(slot_start - $time);
    end
    draining = 1'b1;
    #(400 * CORE_PERIOD);
    done_r = 1'b1;
  end

  // model: entries not yet read, oldest first; doom 0 is live, a positive doom names the write reset
  // whose earlier entries may still leave, and -1 is an entry that must never be read
  entry_t queue[$];
  longint read_log[$];
  int read_epoch_log[$];
  int restart_epoch = 0;
  int accepted_in_epoch = 0;
  int serial = 0;
  int accepted = 0;
  int taken = 0;
  int discarded = 0;
  int wr_events = 0;
  int flush_checks = 0;

  function automatic bit in_flight();
    return queue.size() != 0;
  endfunction

  // resets as the other side counts its edges after their first low edge
  longint wr_event_time[$];
  int wr_event_id[$];
  int wr_event_edges[$];
  longint rd_event_time[$];
  int rd_event_edges[$];
  longint rd_reset_end = 0;
  longint wr_reset_end = 0;

  // write side
  bit wr_offer_held = 1'b0;
  int wr_push_percent = 50;
  int wr_low_edges = 20;
  int wr_drive_cycles = 0;
  bit wr_low_prev = 1'b0;
  int wr_cycle_started = 0;
  int wr_reset_edges = 0;
  bit wr_flushing = 1'b1;
  bit wr_flush_wr = 1'b1;
  bit wr_flush_rd = 1'b0;
  bit wr_flush_timed = 1'b0;
  bit wr_late_accept = 1'b0;
  int wr_flush_resets = 0;
  longint wr_edge_prev = 0;
  longint wr_edge_prev2 = 0;

  always @(negedge wr_clk) begin
    wr_drive_cycles++;
    if (wr_reset_request) begin
      wr_rst_n <= 1'b0;
      wr_reset_request = 1'b0;
      wr_low_edges = wr_reset_length;
    end else if (wr_low_edges == 0 && running) begin
      wr_rst_n <= 1'b1;
    end
    if (wr_drive_cycles % 500 == 0) begin
      case (draw_range(wr_state, 0, 3))
        0: wr_push_percent = 100;
        1: wr_push_percent = 15;
        default: wr_push_percent = draw_range(wr_state, 30, 90);
      endcase
    end
    if (draining) wr_push_percent = 0;
    // an offer made in the first cycle after a reset stays up until it is taken
    if (!wr_rst_n && wr_low_edges == 0 && running && !draining) wr_offer_held = 1'b1;
    wr_valid <= wr_offer_held || draw_percent(wr_state, wr_push_percent);
    wr_data  <= {8'(serial), 8'(draw(wr_state))};
  end

  function automatic int known_reads(input longint limit);
    int count = 0;
    foreach (read_log[index]) begin
      if (read_epoch_log[index] == restart_epoch && read_log[index] < limit) count++;
    end
    return count;
  endfunction

  function automatic int accepted_since_restart();
    return accepted_in_epoch;
  endfunction

  always @(posedge wr_clk) begin
    longint now;
    int rd_seen;
    bit expect_ready;
    int sampled_cycle;
    now = $time;
    sampled_cycle = wr_cycle_started;

    // how far each read reset has travelled, counted at the edge that started the sampled cycle
    rd_seen = 0;
    foreach (rd_event_edges[index]) begin
      if (rd_event_edges[index] > rd_seen) rd_seen = rd_event_edges[index];
    end

    if (!done_r) begin
      checks++;
      if (!wr_rst_n) begin
        if (wr_low_prev && wr_ready !== 1'b0) fail("write ready high in reset");
      end else if (wr_flushing || rd_seen >= 3) begin
        if (rd_seen >= 3 && !wr_flush_rd) begin
          wr_flush_rd = 1'b1;
          wr_flush_resets++;
        end
        if (rd_seen == 3 && wr_ready === 1'b1) begin
          // the flush goes on: what is taken now is discarded with the read reset
          fail("write ready high in the cycle from the third write edge after a read reset");
          wr_flushing = 1'b1;
          wr_flush_timed = 1'b0;
          wr_late_accept = 1'b1;
        end else if (wr_ready === 1'b1) begin
          check_flush_end(sampled_cycle);
          wr_flush_wr = 1'b0;
          wr_flush_rd = 1'b0;
          wr_flush_resets = 0;
          wr_flush_timed = 1'b1;
          restart_epoch++;
          accepted_in_epoch = 0;
          read_log.delete();
          read_epoch_log.delete();
          while (rd_event_edges.size() != 0 && rd_event_edges[0] >= 3) begin
            void'(rd_event_time.pop_front());
            void'(rd_event_edges.pop_front());
          end
          wr_flushing = 1'b0;
        end else begin
          check_flush_overdue(sampled_cycle);
        end
      end else if (rd_seen != 2) begin
        expect_ready = (accepted_since_restart() - known_reads(wr_edge_prev2)) < DEPTH;
        if (wr_ready !== expect_ready) begin
          fail($sformatf("write ready %b, expected %b (%0d accepted, %0d reads known)", wr_ready,
                         expect_ready, accepted_since_restart(), known_reads(wr_edge_prev2)));
        end
      end
    end

    foreach (rd_event_edges[index]) begin
      if (now > rd_event_time[index]) rd_event_edges[index]++;
    end

    if (!wr_rst_n) begin
      // a write reset: earlier entries may leave only up to the third read edge after it
      if (!wr_low_prev) begin
        wr_events++;
        foreach (queue[index]) begin
          if (queue[index].doom == 0) queue[index].doom = wr_events;
        end
        wr_event_time.push_back(now);
        wr_event_id.push_back(wr_events);
        wr_flush_resets++;
        wr_event_edges.push_back(0);
        wr_reset_edges = 0;
      end
      wr_reset_edges++;
      if (wr_low_edges > 0) wr_low_edges--;
      wr_flushing = 1'b1;
      wr_flush_wr = 1'b1;
      wr_offer_held = 1'b0;
      wr_cycle_started = 0;
      wr_reset_end = now;
    end else begin
      wr_cycle_started++;
      if (wr_valid && wr_ready === 1'b1 && !wr_low_prev) begin
        entry_t entry;
        wr_offer_held = 1'b0;
        entry.data = wr_data;
        entry.accepted = now;
        entry.serial = serial++;
        entry.epoch = restart_epoch;
        entry.doom = 0;
        accepted++;
        accepted_in_epoch++;
        // taken before the write side has seen a read reset: discarded
        foreach (rd_event_edges[index]) begin
          if (rd_event_edges[index] <= 3) entry.doom = -1;
        end
        if (wr_late_accept) entry.doom = -1;
        else if (wr_flushing) fail("entry taken while the write side flushes");
        queue.push_back(entry);
      end
    end
    wr_late_accept = 1'b0;
    wr_low_prev = !wr_rst_n;
    wr_edge_prev2 = wr_edge_prev;
    wr_edge_prev = now;
  end

  // first ready cycle after a flush: with both resets in one flush, or a reset while a flush runs,
  // it ends by 18 T_wr + 18 T_rd after the later reset
  function automatic longint flush_deadline();
    longint deadline;
    deadline = 0;
    if (wr_flush_wr) deadline = wr_reset_end + longint'(WR_RESET_LAST) * WR_PERIOD;
    if (wr_flush_rd && rd_reset_end + RD_RESET_LIMIT > deadline) deadline = rd_reset_end + RD_RESET_LIMIT;
    if ((wr_flush_wr && wr_flush_rd) || wr_flush_resets > 1) begin
      deadline = (wr_reset_end > rd_reset_end ? wr_reset_end : rd_reset_end) + COMPOUND_LIMIT;
    end
    return deadline;
  endfunction

  task automatic check_flush_end(input int sampled_cycle);
    if (!wr_flush_timed) return;
    flush_checks++;
    if (wr_flush_wr && !wr_flush_rd && wr_flush_resets == 1 && sampled_cycle < WR_RESET_FIRST) begin
      fail($sformatf("write ready back in write cycle %0d after a reset of %0d cycles", sampled_cycle,
                     wr_reset_edges));
    end
    if (wr_edge_prev > flush_deadline()) begin
      fail($sformatf("write ready back %0d fs late, in write cycle %0d after a write reset of %0d cycles%s",
                     wr_edge_prev - flush_deadline(), sampled_cycle, wr_reset_edges,
                     wr_flush_rd ? " and a read reset" : ""));
    end
  endtask

  task automatic check_flush_overdue(input int sampled_cycle);
    if (!wr_flush_timed || rd_low_prev || !wr_rst_n) return;
    if (wr_edge_prev > flush_deadline()) begin
      fail($sformatf("write ready still low %0d fs after the flush should have ended", wr_edge_prev - flush_deadline()));
      wr_flush_timed = 1'b0;
    end
  endtask

  // read side
  int rd_pop_percent = 50;
  int rd_low_edges = 20;
  int rd_drive_cycles = 0;
  bit rd_low_prev = 1'b0;
  int rd_cycle_started = 1000;
  longint rd_edge_prev = 0;
  longint rd_edge_prev2 = 0;

  always @(negedge rd_clk) begin
    rd_drive_cycles++;
    if (rd_reset_request) begin
      rd_rst_n <= 1'b0;
      rd_reset_request = 1'b0;
      rd_low_edges = rd_reset_length;
    end else if (rd_low_edges == 0 && running) begin
      rd_rst_n <= 1'b1;
    end
    if (rd_drive_cycles % 450 == 0) begin
      case (draw_range(rd_state, 0, 3))
        0: rd_pop_percent = 100;
        1: rd_pop_percent = 0;
        default: rd_pop_percent = draw_range(rd_state, 20, 90);
      endcase
    end
    if (draining) rd_pop_percent = 100;
    // ready in the first cycle after a reset
    rd_ready <= (!rd_rst_n && rd_low_edges == 0 && running) || draw_percent(rd_state, rd_pop_percent);
  end

  // an entry from before a write reset stays visible up to the third read edge after it
  function automatic bit visible(input int doom);
    if (doom == 0) return 1'b1;
    if (doom < 0) return 1'b0;
    foreach (wr_event_id[index]) begin
      if (wr_event_id[index] == doom) return wr_event_edges[index] < 3;
    end
    return 1'b0;
  endfunction

  function automatic int head_index();
    foreach (queue[index]) begin
      if (visible(queue[index].doom)) return index;
    end
    return -1;
  endfunction

  function automatic bit anything_waiting();
    foreach (queue[index]) begin
      if (visible(queue[index].doom) && queue[index].accepted < rd_edge_prev2) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge rd_clk) begin
    longint now;
    int head;
    bit loose;
    bit expect_valid;
    now = $time;

    loose = 1'b0;
    foreach (wr_event_edges[index]) begin
      if (wr_event_edges[index] == 2) loose = 1'b1;
    end
    // the read side's own flush after a read reset may hold valid low up to its last cycle
    if (rd_cycle_started <= RD_FLUSH_LAST) loose = 1'b1;

    // gone for good: entries that no window lets out any more
    while (queue.size() != 0 && !visible(queue[0].doom)) begin
      void'(queue.pop_front());
      discarded++;
    end

    if (!done_r) begin
      checks++;
      head = head_index();
      expect_valid = anything_waiting();
      if (!rd_rst_n) begin
        if (rd_low_prev && rd_valid !== 1'b0) fail("read valid high in reset");
      end else if (rd_valid === 1'b1) begin
        if (head < 0) begin
          fail($sformatf("read valid with nothing waiting, data %h", rd_data));
        end else begin
          if (rd_data !== queue[head].data) begin
            fail($sformatf("head %h, expected entry %0d (%h)", rd_data, queue[head].serial, queue[head].data));
          end
          if (queue[head].accepted >= rd_edge_prev2) begin
            fail($sformatf("entry %0d shown before the second read edge after it", queue[head].serial));
          end
          if (rd_ready) begin
            read_log.push_back(now);
            read_epoch_log.push_back(queue[head].epoch);
            for (int index = 0; index < head; index++) discarded++;
            for (int index = 0; index <= head; index++) void'(queue.pop_front());
            taken++;
          end
        end
      end else if (expect_valid && !loose) begin
        fail("read valid low with an entry waiting");
      end
    end

    foreach (wr_event_edges[index]) begin
      if (now > wr_event_time[index]) wr_event_edges[index]++;
    end
    while (wr_event_edges.size() != 0 && wr_event_edges[0] > 4) begin
      void'(wr_event_time.pop_front());
      void'(wr_event_id.pop_front());
      void'(wr_event_edges.pop_front());
    end

    if (!rd_rst_n) begin
      // a read reset: everything held or still to be taken before the write side sees it is lost
      if (!rd_low_prev) begin
        foreach (queue[index]) queue[index].doom = -1;
        rd_event_time.push_back(now);
        rd_event_edges.push_back(0);
      end
      if (rd_low_edges > 0) rd_low_edges--;
      rd_reset_end = now;
      rd_cycle_started = 0;
    end else begin
      rd_cycle_started++;
    end
    rd_low_prev = !rd_rst_n;
    rd_edge_prev2 = rd_edge_prev;
    rd_edge_prev = now;
  end

  // drained at the end: nothing accepted and live may be left
  initial begin
    o_checks = 0;
    o_errors = 0;
    wait (done_r);
    foreach (queue[index]) begin
      if (visible(queue[index].doom)) begin
        fail($sformatf("entry %0d never left", queue[index].serial));
        break;
      end
    end
    if (resets_wr == 0 || resets_rd == 0 || resets_both == 0 || taken < 2000 || flush_checks < 10 ||
        one_edge_wr == 0 || one_edge_rd == 0) begin
      fail($sformatf("stimulus too thin: %0d/%0d/%0d resets, %0d entries out, %0d flushes, %0d/%0d of one edge",
                     resets_wr, resets_rd, resets_both, taken, flush_checks, one_edge_wr, one_edge_rd));
    end
    $display("tb_cdc_fifo: case %0d (%s writes, depth %0d, periods %0d/%0d fs): %0d accepted, %0d out, %0d discarded, resets %0d/%0d/%0d, %0d flushes timed",
             CASE_INDEX, WIDE_WRITES ? "wide" : "core", DEPTH, WR_PERIOD, RD_PERIOD, accepted, taken, discarded,
             resets_wr, resets_rd, resets_both, flush_checks);
    $display("tb_cdc_fifo: case %0d: %0d write and %0d read resets alone of one edge with entries in flight",
             CASE_INDEX, one_edge_wr, one_edge_rd);
    o_checks = checks;
    o_errors = errors;
  end

endmodule

module tb_cdc_fifo;
  import fz_cdc_tb_pkg::*;

  timeunit 1fs; timeprecision 1fs;

  localparam int NUM_CASES = 10;
  localparam int CYCLES = 24_000;
`ifdef FZ_CDC_BOTH_READ_FIRST
  localparam bit BOTH_READ_FIRST = 1'b1;
`else
  localparam bit BOTH_READ_FIRST = 1'b0;
`endif

  // write and read periods, the depth, and whether the first edges coincide
  localparam longint CASE_WR_PERIOD[NUM_CASES] = '{
      CORE_PERIOD, CORE_PERIOD, CORE_PERIOD, CORE_PERIOD, CORE_PERIOD,
      CORE_PERIOD, WIDE_PERIOD, WIDE_PERIOD, WIDE_PERIOD_FAST, WIDE_PERIOD_SLOW
  };
  localparam longint CASE_RD_PERIOD[NUM_CASES] = '{
      WIDE_PERIOD, WIDE_PERIOD, WIDE_PERIOD, WIDE_PERIOD_FAST, WIDE_PERIOD_SLOW,
      WIDE_PERIOD, CORE_PERIOD, CORE_PERIOD, CORE_PERIOD, CORE_PERIOD
  };
  localparam int CASE_DEPTH[NUM_CASES] = '{8, 8, 8, 8, 8, 4, 8, 8, 8, 16};
  localparam bit CASE_ALIGNED[NUM_CASES] = '{1, 0, 0, 0, 0, 0, 1, 0, 0, 0};

  int seed;
  int checks[NUM_CASES];
  int errors[NUM_CASES];
  bit done[NUM_CASES];

  int total;
  bit all_done;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  // cycle watchdog on a clock of its own
  logic watch_clk = 1'b0;
  int watch_cycles = 0;
  always #(CORE_PERIOD / 2) watch_clk = ~watch_clk;
  always @(posedge watch_clk) begin
    watch_cycles <= watch_cycles + 1;
    if (watch_cycles > CYCLES + 2_000) $fatal(1, "tb_cdc_fifo: watchdog expired");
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
    for (int index = 0; index < NUM_CASES; index++) total += checks[index];
    for (int index = 0; index < NUM_CASES; index++) begin
      if (errors[index] != 0) $fatal(1, "tb_cdc_fifo: case %0d failed %0d checks", index, errors[index]);
    end
    $display("tb_cdc_fifo: %0d checks passed", total);
    $finish;
  end

  for (genvar index = 0; index < NUM_CASES; index++) begin : g_case
    tb_cdc_fifo_case #(
        .CASE_INDEX(index),
        .DEPTH     (CASE_DEPTH[index]),
        .WR_PERIOD (CASE_WR_PERIOD[index]),
        .RD_PERIOD (CASE_RD_PERIOD[index]),
        .ALIGNED   (CASE_ALIGNED[index]),
        .CYCLES    (CYCLES),
        .BOTH_READ_FIRST(BOTH_READ_FIRST)
    ) u_case (
        .i_seed  (seed),
        .o_checks(checks[index]),
        .o_errors(errors[index]),
        .o_done  (done[index])
    );
  end

endmodule
