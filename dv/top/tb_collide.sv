`ifndef COLLIDE_TOP
`define COLLIDE_TOP tb_collide
`endif

module `COLLIDE_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  fz_cfg_t cfg;
  fz_config_writer writer;
  fz_rx_model rx_model;
  fz_tx_model tx_model;

  `include "fz_tb_tasks.svh"

  localparam logic [7:0] DOMAIN = 8'd24;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_SWTX_SEND = 16'h0100;
  localparam int IRQ_DRAIN_DONE = 11;
  localparam int DRAIN_LENGTH = 40;
  localparam int DRAIN_TB = 1;
  localparam int EPOCH_TB = 2;
  localparam int SWEEP = 2;

  // Accesses driven straight onto the AXI4-Lite pins, so that a read and a write can be offered in
  // the same cycle and each lands in a chosen cycle. Cycles are the specification's, counted by the
  // driver itself from the last edge that samples reset low.
  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    bit after_terminate;
    longint offer;
    longint shown;
    longint taken;
    longint answered;
    logic [31:0] rdata;
    logic [1:0] resp;
  } access_t;

  access_t read_queue[$];
  access_t write_queue[$];
  access_t finished[$];
  fz_axil_req_t raw_req;
  bit raw_on;
  bit read_shown;
  bit write_shown;
  bit aw_open;
  bit w_open;
  longint raw_edges;
  longint raw_reset_edge = -1;
  longint raw_cycle;
  longint irq_first = -1;
  longint terminate_cycle = -1;

  function automatic bit terminate_in(fz_xgmii_t word);
    for (int lane = 0; lane < 4; lane++) if (word.ctrl[lane] && word.data[8*lane+:8] == XGMII_TERM) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    fz_axil_req_t next;
    next = raw_req;
    raw_edges++;
    if (!rst_n) begin
      raw_reset_edge = raw_edges;
      irq_first = -1;
    end
    raw_cycle = raw_edges - raw_reset_edge - 1;
    if (rst_n && irq === 1'b1 && irq_first < 0) irq_first = raw_cycle;

    // accesses that wait for the next frame's terminate on port 0
    if (rst_n && terminate_in(pcs_rx[0])) begin
      terminate_cycle = raw_cycle;
      foreach (read_queue[i])
      if (read_queue[i].after_terminate) begin
        read_queue[i].offer += raw_cycle;
        read_queue[i].after_terminate = 0;
      end
      foreach (write_queue[i])
      if (write_queue[i].after_terminate) begin
        write_queue[i].offer += raw_cycle;
        write_queue[i].after_terminate = 0;
      end
    end

    if (raw_on) begin
      // read channel
      if (read_shown && next.arvalid && axil_arready) begin
        next.arvalid = 0;
        read_queue[0].taken = raw_cycle;
      end
      if (read_shown && !next.arvalid && axil_rvalid) begin
        read_queue[0].answered = raw_cycle;
        read_queue[0].rdata = axil_rdata;
        read_queue[0].resp = axil_rresp;
        finished.push_back(read_queue.pop_front());
        read_shown = 0;
      end
      if (!read_shown && read_queue.size() != 0 && !read_queue[0].after_terminate &&
          read_queue[0].offer <= raw_cycle + 1) begin
        next.arvalid = 1;
        next.araddr = read_queue[0].addr;
        next.rready = 1;
        read_queue[0].shown = raw_cycle + 1;
        read_shown = 1;
      end

      // write channel, address and data shown together
      if (write_shown && aw_open && axil_awready) begin
        next.awvalid = 0;
        aw_open = 0;
      end
      if (write_shown && w_open && axil_wready) begin
        next.wvalid = 0;
        w_open = 0;
      end
      if (write_shown && !aw_open && !w_open && write_queue[0].taken < 0) write_queue[0].taken = raw_cycle;
      if (write_shown && write_queue[0].taken >= 0 && write_queue[0].taken < raw_cycle && axil_bvalid) begin
        write_queue[0].answered = raw_cycle;
        write_queue[0].resp = axil_bresp;
        finished.push_back(write_queue.pop_front());
        write_shown = 0;
      end
      if (!write_shown && write_queue.size() != 0 && !write_queue[0].after_terminate &&
          write_queue[0].offer <= raw_cycle + 1) begin
        next.awvalid = 1;
        next.awaddr = write_queue[0].addr;
        next.wvalid = 1;
        next.wdata = write_queue[0].data;
        next.wstrb = 4'hF;
        next.bready = 1;
        write_queue[0].shown = raw_cycle + 1;
        write_shown = 1;
        aw_open = 1;
        w_open = 1;
      end
      raw_req <= next;
    end else begin
      raw_req <= '0;
    end
  end

  function automatic access_t access(bit write, logic [15:0] addr, logic [31:0] data, longint offer,
                                     bit after_terminate = 0);
    access_t value;
    value.write = write;
    value.addr = addr;
    value.data = data;
    value.offer = offer;
    value.after_terminate = after_terminate;
    value.shown = -1;
    value.taken = -1;
    value.answered = -1;
    return value;
  endfunction

  function automatic void raw_read(logic [15:0] addr, longint offer, bit after_terminate = 0);
    read_queue.push_back(access(0, addr, 0, offer, after_terminate));
  endfunction

  function automatic void raw_write(logic [15:0] addr, logic [31:0] data, longint offer, bit after_terminate = 0);
    write_queue.push_back(access(1, addr, data, offer, after_terminate));
  endfunction

  // the pins go over to the driver only while the host is idle
  task automatic raw_start();
    run_until_idle(5_000);
    finished.delete();
    read_shown = 0;
    write_shown = 0;
    force axil_req = raw_req;
    raw_on = 1;
  endtask

  task automatic raw_finish(int limit = 5_000);
    int waited = 0;
    while (read_queue.size() != 0 || write_queue.size() != 0) begin
      run_edges(1);
      waited++;
      if (waited > limit) $fatal(1, "tb_collide: watchdog, accesses on the pins unanswered");
    end
    raw_on = 0;
    run_edges(2);
    release axil_req;
    run_edges(2);
  endtask

  // each access shown in its cycle and answered OKAY
  function automatic void check_shown(const ref access_t value, input string what);
    env.checks.check(value.shown == value.offer, $sformatf("%s shown in cycle %0d as planned (%0d)", what,
                                                          value.offer, value.shown));
    env.checks.check(value.resp === 2'b00, $sformatf("%s answered OKAY", what));
  endfunction

  function automatic access_t finished_at(logic [15:0] addr, bit write);
    foreach (finished[i]) if (finished[i].addr == addr && finished[i].write == write) return finished[i];
    $fatal(1, "tb_collide: no finished %s of %04h", write ? "write" : "read", addr);
  endfunction

  function automatic fz_time_bus_t bus_at(longint cycle);
    return env.time_bus.at(cycle + env.last_reset_edge + 1);
  endfunction

  // a link partner's message in the time base's domain, without its FCS
  function automatic fz_bytes_t partner_frame(logic [3:0] message_type, int sequence_id);
    fz_frame frame = new();
    frame.ptp = new(message_type);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = 64'h0011_22FF_FE33_4400;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(sequence_id);
    return frame.build();
  endfunction

  // Follow_Ups on port 0 whose terminates set the cycles of the counter cases
  task automatic send_and_wait(int sequence_id);
    longint seen_before = terminate_cycle;
    env.queue_rx(0, with_fcs(partner_frame(MSG_FOLLOW_UP, sequence_id)));
    run_until_idle(2_000);
    raw_finish();
    run_edges(20);
    env.checks.check(terminate_cycle > seen_before, "frame terminate seen on port 0");
  endtask

  // DRAIN_DONE holds its condition in cycle RESET_DRAIN_CYCLES, the first after the post-reset
  // window, so the bit reads one from the cycle after and o_irq rises one cycle later still. One
  // reset checks o_irq, four more read DRAIN_STATUS and IRQ_STATUS on either side of the edge, and
  // six execute the write of one in the cycles around the condition.
  task automatic reset_with_drain_done();
    env.assert_reset(8);
    run_edges(12);
    env.host.write(REG_IRQ_ENABLE, 32'(1) << IRQ_DRAIN_DONE);
  endtask

  task automatic case_irq_clear();
    localparam longint CONDITION = RESET_DRAIN_CYCLES;
    logic [31:0] status;

    reset_with_drain_done();
    run_until_idle(1_000);
    run_edges(RESET_DRAIN_CYCLES + 20 - raw_cycle);
    env.checks.note($sformatf("o_irq first high in cycle %0d after a post-reset window of %0d cycles", irq_first,
                              RESET_DRAIN_CYCLES));
    env.checks.check(irq_first == CONDITION + 2, $sformatf(
                     "o_irq first high in cycle %0d, two after the DRAIN_DONE condition in %0d (%0d)", CONDITION + 2,
                     CONDITION, irq_first));

    for (int probe = 0; probe <= 1; probe++)
    for (int which = 0; which <= 1; which++) begin
      access_t read;
      longint read_cycle = which ? CONDITION + probe : CONDITION - 1 + probe;
      logic [15:0] addr = which ? REG_IRQ_STATUS : REG_DRAIN_STATUS;
      reset_with_drain_done();
      raw_start();
      raw_read(addr, read_cycle - 1);
      while (raw_cycle < CONDITION + 4) run_edges(1);
      raw_finish();
      read = finished_at(addr, 0);
      check_shown(read, which ? "IRQ_STATUS read" : "DRAIN_STATUS read");
      env.checks.check(read.taken + 1 == read_cycle, $sformatf("read executes in cycle %0d (%0d)", read_cycle,
                                                              read.taken + 1));
      if (which)
        env.checks.check(read.rdata[IRQ_DRAIN_DONE] === (read_cycle > CONDITION), $sformatf(
                         "DRAIN_DONE read in cycle %0d gives %b", read_cycle, read.rdata[IRQ_DRAIN_DONE]));
      else
        env.checks.check(read.rdata[0] === (read_cycle < RESET_DRAIN_CYCLES), $sformatf(
                         "post-reset window read in cycle %0d gives %b", read_cycle, read.rdata[0]));
      env.checks.check(irq_first == CONDITION + 2, $sformatf("o_irq first high in cycle %0d beside a read (%0d)",
                                                            CONDITION + 2, irq_first));
    end

    for (int offset = -SWEEP - 1; offset <= SWEEP; offset++) begin
      access_t clear;
      longint executed;
      reset_with_drain_done();
      raw_start();
      raw_write(REG_IRQ_STATUS, 32'(1) << IRQ_DRAIN_DONE, CONDITION + offset - 1);
      while (raw_cycle < CONDITION + offset + 4) run_edges(1);
      raw_finish();
      clear = finished_at(REG_IRQ_STATUS, 1);
      check_shown(clear, $sformatf("IRQ_STATUS clear %0d", offset));
      executed = clear.answered - 1;
      env.checks.check(executed == clear.offer + 1, $sformatf(
                       "IRQ_STATUS clear executes in cycle %0d, the cycle after it is offered (%0d)", clear.offer + 1,
                       executed));
      read_register(REG_IRQ_STATUS, status);
      env.checks.check(status[IRQ_DRAIN_DONE] === (executed <= CONDITION), $sformatf(
                       "DRAIN_DONE after a clear executed %0d cycles from its condition: %b, expected %b",
                       executed - CONDITION, status[IRQ_DRAIN_DONE], executed <= CONDITION));
    end
  endtask

  // counter read and counter clear against the increment of port 0's DROP_NONE, whose pulse comes
  // four cycles after the terminate is on i_pcs_rx
  task automatic case_counters();
    logic [31:0] value;
    logic [31:0] count;
    int sequence_id = 100;

    read_register(port_counter(0, 0), count);
    for (int offset = -SWEEP; offset <= SWEEP; offset++) begin
      access_t read;
      longint pulse;
      longint executed;
      raw_start();
      raw_read(port_counter(0, 0), 3 + offset, 1);
      send_and_wait(sequence_id++);
      pulse = terminate_cycle + 4;
      read = finished_at(port_counter(0, 0), 0);
      check_shown(read, $sformatf("counter read %0d", offset));
      executed = read.taken + 1;
      env.checks.check(read.taken == read.shown && read.answered == executed + 1, $sformatf(
                       "counter read taken when shown and answered in the cycle after it executes (%0d %0d %0d)",
                       read.shown, read.taken, read.answered));
      env.checks.check(read.rdata === count + (executed > pulse), $sformatf(
                       "DROP_NONE read %0d cycles from its pulse returns %0d, expected %0d", executed - pulse,
                       read.rdata, count + (executed > pulse)));
      read_register(port_counter(0, 0), value);
      env.checks.check(value === count + 1, $sformatf("DROP_NONE keeps the increment met by a read (%0d, expected %0d)",
                                                     value, count + 1));
      count = value;
    end

    for (int offset = -SWEEP; offset <= SWEEP; offset++) begin
      access_t clear;
      longint pulse;
      longint executed;
      raw_start();
      raw_write(REG_CONTROL, 32'h1, 3 + offset, 1);
      send_and_wait(sequence_id++);
      pulse = terminate_cycle + 4;
      clear = finished_at(REG_CONTROL, 1);
      check_shown(clear, $sformatf("counter clear %0d", offset));
      executed = clear.answered - 1;
      env.checks.check(executed == clear.offer + 1, $sformatf("CONTROL write executes in cycle %0d (%0d)",
                                                             clear.offer + 1, executed));
      read_register(port_counter(0, 0), value);
      env.checks.check(value === 32'(executed < pulse), $sformatf(
                       "DROP_NONE after a clear %0d cycles from its pulse reads %0d, expected %0d", executed - pulse,
                       value, executed < pulse));
    end
  endtask

  // a read and a write of one register, offered up to two cycles apart
  task automatic case_read_write();
    logic [31:0] value;
    logic [31:0] held = 32'h5A5A_0000;

    env.host.write(REG_CLOCK_ID_LO, held);
    for (int offset = -SWEEP; offset <= SWEEP; offset++) begin
      access_t read;
      access_t write;
      longint base;
      longint read_executed;
      longint write_executed;
      longint write_expected;
      logic [31:0] written = 32'hC0DE_0010 + 32'(offset);
      raw_start();
      base = raw_cycle + 20;
      raw_read(REG_CLOCK_ID_LO, base);
      raw_write(REG_CLOCK_ID_LO, written, base + offset);
      raw_finish();
      read = finished_at(REG_CLOCK_ID_LO, 0);
      write = finished_at(REG_CLOCK_ID_LO, 1);
      check_shown(read, $sformatf("read beside a write %0d", offset));
      check_shown(write, $sformatf("write %0d beside a read", offset));
      read_executed = read.answered - 1;
      write_executed = write.answered - 1;
      write_expected = offset == 0 ? base + 2 : base + offset + 1;
      env.checks.check(read_executed == base + 1, $sformatf("read executes in cycle %0d (%0d)", base + 1,
                                                           read_executed));
      env.checks.check(write_executed == write_expected, $sformatf(
                       "write offered %0d cycles from the read executes in cycle %0d (%0d)", offset, write_expected,
                       write_executed));
      env.checks.check(read.rdata === (read_executed < write_executed ? held : written), $sformatf(
                       "read %0d cycles before the write returns %08h", write_executed - read_executed, read.rdata));
      read_register(REG_CLOCK_ID_LO, value);
      env.checks.check(value === written, $sformatf("CLOCK_ID_LO holds the write (%08h)", value));
      held = written;
    end
  endtask

  // a drain window restarted by a role write in the cycles around the end of the count
  task automatic case_drain_restart();
    env.host.write(REG_DRAIN_CYCLES, 32'(DRAIN_LENGTH));
    for (int offset = -SWEEP; offset <= SWEEP; offset++) begin
      for (int probe = 0; probe <= 1; probe++) begin
        access_t first;
        access_t second;
        access_t status;
        longint base;
        longint first_cycle;
        longint second_cycle;
        longint read_cycle;
        bit expected;
        raw_start();
        base = raw_cycle + 20;
        first_cycle = base + 1;
        second_cycle = first_cycle + DRAIN_LENGTH + offset;
        read_cycle = second_cycle + DRAIN_LENGTH + probe;
        raw_write(ctx_reg(0, DRAIN_TB, 16'h00), 32'd0, base);
        raw_write(ctx_reg(0, DRAIN_TB, 16'h00), 32'd0, second_cycle - 1);
        raw_read(REG_DRAIN_STATUS, read_cycle - 1);
        raw_finish();
        begin
          access_t writes[$];
          foreach (finished[i]) if (finished[i].write) writes.push_back(finished[i]);
          first  = writes[0];
          second = writes[1];
        end
        status = finished_at(REG_DRAIN_STATUS, 0);
        check_shown(first, "first role write");
        check_shown(second, $sformatf("role write %0d from the end of the window", offset));
        check_shown(status, "DRAIN_STATUS read");
        env.checks.check(first.answered - 1 == first_cycle && second.answered - 1 == second_cycle &&
                         status.taken + 1 == read_cycle, $sformatf(
                         "role writes in cycles %0d and %0d and DRAIN_STATUS read in %0d (%0d %0d %0d)", first_cycle,
                         second_cycle, read_cycle, first.answered - 1, second.answered - 1, status.taken + 1));
        expected = read_cycle >= first_cycle + 1 && read_cycle <= first_cycle + DRAIN_LENGTH ||
            read_cycle >= second_cycle + 1 && read_cycle <= second_cycle + DRAIN_LENGTH;
        env.checks.check(status.rdata === 32'(expected) << (4 + DRAIN_TB), $sformatf(
                         "DRAIN_STATUS %0d cycles after a restart %0d from the window's end reads %08h, expected %08h",
                         read_cycle - second_cycle, offset, status.rdata, 32'(expected) << (4 + DRAIN_TB)));
        run_edges(2 * DRAIN_LENGTH);
      end
    end
  endtask

  // one command write: snapshot, set-time and step of time base 0, step of time base 1
  task automatic case_command_together();
    fz_time_t set_value = '{sec: 48'd1_000, ns: 30'd123_456_789, frac: 32'h8000_0000};
    u128_t step_amount = (u128_t'(2) * NS_SEC + 500) << 32;
    access_t command;
    longint executed;
    fz_time_bus_t bus_step;
    fz_time_bus_t at;
    fz_time_bus_t bus_next;
    fz_time_t expected_step;
    u128_t increment;
    u128_t free_now;
    logic [31:0] words[4];

    env.time_checker.domains_follow_free = 0;
    env.host.write(tb_reg(0, 16'h40), {16'd0, set_value.sec[47:32]});
    env.host.write(tb_reg(0, 16'h44), set_value.sec[31:0]);
    env.host.write(tb_reg(0, 16'h48), {2'd0, set_value.ns});
    env.host.write(tb_reg(0, 16'h4C), set_value.frac);
    step_shadow(0, 0, 48'd5, 0);
    step_shadow(1, 0, 48'd2, 500);
    raw_start();
    raw_write(REG_TB_COMMAND, 32'h0001_0031, raw_cycle + 20);
    raw_finish();
    run_edges(20);
    command = finished_at(REG_TB_COMMAND, 1);
    check_shown(command, "TB_COMMAND with snapshot, set-time and steps");
    executed = command.answered - 1;

    bus_step = bus_at(executed + 10);
    bus_next = bus_at(executed + 11);
    at = bus_at(executed);
    env.checks.check(bus_next.dom[0] === set_value, $sformatf(
                     "time base 0 shows the set time, not the step, 11 cycles after the command (%0d.%09d)",
                     bus_next.dom[0].sec, bus_next.dom[0].ns));
    increment = free_total(executed + 11) - free_total(executed + 10);
    expected_step = time_norm(time_total(bus_step.dom[1]) + increment + step_amount);
    env.checks.check(bus_next.dom[1] === expected_step, $sformatf("time base 1 stepped in the same cycle (%0d.%09d)",
                                                              bus_next.dom[1].sec, bus_next.dom[1].ns));
    for (int tb = 0; tb < 2; tb++)
    env.checks.check(bus_next.epoch[tb] == bus_step.epoch[tb] + 1, $sformatf(
                     "epoch of time base %0d advances once for the command", tb));
    env.checks.check(bus_next.epoch[2] == bus_step.epoch[2], "epoch of time base 2 left alone");

    free_now = free_total(executed);
    env.checks.check(at.free_time === time_norm(free_now), "time bus F in the command cycle");
    for (int i = 0; i < 4; i++) read_register(16'h0050 + 16'(4 * i), words[i]);
    env.checks.check({words[0][15:0], words[1]} == free_now / FRAC_SEC && words[2][29:0] == (free_now >> 32) % NS_SEC &&
                     words[3] == free_now[31:0], "SNAP_FREE holds F of the command cycle");
    for (int i = 0; i < 3; i++) read_register(16'h0060 + 16'(4 * i), words[i]);
    env.checks.check({words[0][15:0], words[1], words[2]} == free_now[79:0], "SNAP_COUNT holds C of the command cycle");
    for (int tb = 0; tb < 2; tb++) begin
      for (int i = 0; i < 4; i++) read_register(tb_reg(tb, 16'h70 + 4 * i), words[i]);
      env.checks.check({words[0][15:0], words[1]} == at.dom[tb].sec && words[2][29:0] == at.dom[tb].ns &&
                       words[3] == at.dom[tb].frac, $sformatf(
                       "TB_SNAP of time base %0d holds the value from before the command", tb));
    end
  endtask

  // TB_EPOCH_LO read in the cycles around the one in which a step reaches the bus
  task automatic case_epoch_read();
    logic [31:0] high;
    step_shadow(EPOCH_TB, 0, 48'd0, 0);
    for (int offset = -SWEEP; offset <= SWEEP; offset++) begin
      access_t command;
      access_t read;
      longint base;
      longint executed;
      longint read_cycle;
      fz_epoch_t epoch_before;
      fz_epoch_t expected;
      raw_start();
      base = raw_cycle + 20;
      raw_write(REG_TB_COMMAND, 32'(1) << (4 + EPOCH_TB), base);
      raw_read(tb_reg(EPOCH_TB, TB_EPOCH_LO), base + 11 + offset);
      raw_finish();
      command = finished_at(REG_TB_COMMAND, 1);
      read = finished_at(tb_reg(EPOCH_TB, TB_EPOCH_LO), 0);
      check_shown(command, "zero step");
      check_shown(read, $sformatf("TB_EPOCH_LO %0d", offset));
      executed = command.answered - 1;
      read_cycle = read.taken + 1;
      env.checks.check(executed == base + 1 && read_cycle == base + 12 + offset, $sformatf(
                       "step in cycle %0d and TB_EPOCH_LO read in %0d (%0d %0d)", base + 1, base + 12 + offset,
                       executed, read_cycle));
      epoch_before = bus_at(executed).epoch[EPOCH_TB];
      expected = epoch_before + (read_cycle >= executed + 11);
      env.checks.check(read.rdata === expected[31:0], $sformatf(
                       "TB_EPOCH_LO read %0d cycles after the step returns %0d, expected %0d", read_cycle - executed,
                       read.rdata, expected[31:0]));
      env.checks.check(bus_at(read_cycle).epoch[EPOCH_TB] == expected, "bus epoch agrees in the read cycle");
      read_register(tb_reg(EPOCH_TB, TB_EPOCH_HI), high);
      env.checks.check(high === expected[63:32], "TB_EPOCH_HI holds the high word of the same value");
    end
  endtask

  function automatic int request_length(int k);
    return 60 + 4 * k;
  endfunction

  function automatic logic [31:0] send_word(int k);
    return 32'(request_length(k)) | 32'(k % 2) << 12;
  endfunction

  // A send request written around the cycle in which the generator takes a held one. With the
  // stream held the generator keeps one software frame taken and unsent and two requests pending,
  // so the fourth request waits in SWTX_SEND and a fifth is refused. After the release the generator
  // takes request 1 for sending once frame 0 has begun to leave and the held request later, in a
  // cycle that no pin shows. A SWTX_SEND write is made in each cycle of a window, and SWTX_SEND is
  // read in the cycle after the write. Bit 31 reads zero there only when the write met the take
  // cycle, the last cycle in which the held request is held, so exactly one trial must read zero,
  // with its write refused and the write of the next trial accepted.
  task automatic case_send_held();
    localparam int WINDOW = 64;
    localparam int MOST_REQUESTS = 6;
    int refused = 0;
    int taken = 0;
    int held_at = -1;
    int take_trials = 0;
    longint take_offset = -1;
    bit taken_before = 0;
    longint last_refused = -1;
    longint first_taken = -1;
    logic [31:0] value;

    for (int buffer = 0; buffer < 2; buffer++)
    for (int k = 0; k < 2 * MOST_REQUESTS + 15; k++)
    env.host.write(16'h8000 + 16'(16'h200 * buffer + 4 * k), {8'(4 * k + 3), 8'(4 * k + 2), 8'(4 * k + 1),
                                                              buffer ? 8'hB1 : 8'hB0});
    run_until_idle(5_000);

    for (int offset = 0; offset < WINDOW; offset++) begin
      access_t refused_write;
      access_t request;
      access_t pending;
      access_t writes[$];
      bit met_take = 0;
      longint release_cycle;
      longint executed;
      int first_frame = env.cpu_out.frames.size();
      int expected[$];
      int held = -1;
      env.cpu_out.ready_percent = 0;
      for (int k = 0; k < MOST_REQUESTS - 1 && held < 0; k++) begin
        env.host.write(REG_SWTX_SEND, send_word(k));
        run_until_idle(1_000);
        run_edges(20);
        expected.push_back(k);
        read_register(REG_SWTX_SEND, value);
        if (value[31]) held = k;
      end
      env.checks.check(held == 3 && value[9:0] == 10'(request_length(held)), $sformatf(
                       "request 3 held in SWTX_SEND behind one frame taken and two pending (%0d, %08h)", held, value));
      env.checks.check(held_at < 0 || held == held_at, "the same request waits in every trial");
      held_at = held;

      raw_start();
      release_cycle = raw_cycle + 10;
      raw_write(REG_SWTX_SEND, send_word(held + 2), release_cycle - 6);
      raw_write(REG_SWTX_SEND, send_word(held + 1), release_cycle + offset);
      raw_read(REG_SWTX_SEND, release_cycle + offset + 1);
      while (raw_cycle < release_cycle) run_edges(1);
      env.cpu_out.ready_percent = 100;
      raw_finish();
      foreach (finished[i]) if (finished[i].write) writes.push_back(finished[i]);
      refused_write = writes[0];
      request = writes[1];
      env.checks.check(refused_write.shown == refused_write.offer && refused_write.answered <= release_cycle,
                       "request written with the stream held shown in its cycle");
      env.checks.check(refused_write.resp === 2'b10, $sformatf(
                       "request written while request %0d is held and the stream held refused with SLVERR (%b)", held,
                       refused_write.resp));
      env.checks.check(request.shown == request.offer, "next request shown in its cycle");
      executed = request.answered - 1;
      if (request.resp === 2'b00) taken++;
      else refused++;

      // the held bit in the cycle after the write
      pending = finished_at(REG_SWTX_SEND, 0);
      check_shown(pending, "SWTX_SEND read after the request");
      env.checks.check(pending.taken + 1 == executed + 1, $sformatf(
                       "SWTX_SEND read executes in cycle %0d, the one after the write (%0d)", executed + 1,
                       pending.taken + 1));
      if (request.resp === 2'b00)
        env.checks.check(pending.rdata[31] === 1'b1, $sformatf(
                         "request accepted %0d cycles after the release held in the next cycle (%08h)", offset,
                         pending.rdata));
      else if (pending.rdata[31] === 1'b0) begin
        take_trials++;
        met_take = 1;
      end
      env.checks.check(!(taken_before && request.resp !== 2'b00), $sformatf(
                       "request %0d cycles after the release refused after an earlier one was taken", offset));
      taken_before = request.resp === 2'b00;
      run_edges(500);
      read_register(REG_SWTX_SEND, value);
      env.checks.check(value[31] === 1'b0, "no request held once the stream has moved");

      if (request.resp === 2'b00) expected.push_back(held + 1);
      env.checks.check(env.cpu_out.frames.size() - first_frame == expected.size(), $sformatf(
                       "%0d software frames sent for requests up to one answered %b, %0d expected",
                       env.cpu_out.frames.size() - first_frame, request.resp, expected.size()));
      for (int i = first_frame; i < env.cpu_out.frames.size() && i - first_frame < expected.size(); i++) begin
        int k = expected[i-first_frame];
        fz_bytes_t data = env.cpu_out.frames[i].data;
        bit same = data.size() == request_length(k);
        for (int b = 0; b < data.size() && same; b++) same = data[b] == (b % 4 == 0 ? (k % 2 ? 8'hB1 : 8'hB0) : 8'(b));
        env.checks.check(same, $sformatf("software frame of request %0d leaves as written, %0d octets", k,
                                         request_length(k)));
      end

      // bounds on the take of the held request, one cycle after the take of request 1
      if (env.cpu_out.frames.size() - first_frame >= 2) begin
        longint frame_0_first = env.cycle_of(env.cpu_out.frames[first_frame].first_cycle);
        longint frame_1_first = env.cycle_of(env.cpu_out.frames[first_frame+1].first_cycle);
        if (offset == 0)
          env.checks.note($sformatf("frame 0 in cycles %0d to %0d after the release, frame 1 from %0d",
                                    frame_0_first - release_cycle,
                                    env.cycle_of(env.cpu_out.frames[first_frame].last_cycle) - release_cycle,
                                    frame_1_first - release_cycle));
        if (executed <= frame_0_first + 1)
          env.checks.check(request.resp === 2'b10, $sformatf(
                           "SWTX_SEND write executed %0d cycles after frame 0's first beat refused (%b)",
                           executed - frame_0_first, request.resp));
        if (executed > frame_1_first)
          env.checks.check(request.resp === 2'b00, $sformatf(
                           "SWTX_SEND write executed %0d cycles after frame 1's first beat accepted (%b)",
                           executed - frame_1_first, request.resp));
        if (request.resp === 2'b10) last_refused = executed - frame_0_first;
        else if (first_taken < 0) first_taken = executed - frame_0_first;
        if (met_take) take_offset = executed - frame_0_first;
      end
    end
    env.checks.note($sformatf("request %0d waited in SWTX_SEND, the next was refused %0d times and taken %0d times",
                              held_at, refused, taken));
    env.checks.note($sformatf("last refused write %0d cycles after frame 0's first beat, first accepted %0d", last_refused,
                              first_taken));
    env.checks.check(refused > 0 && taken > 0 && first_taken == last_refused + 1,
                     "the window met the take of the held request, one cycle between the outcomes");
    env.checks.note($sformatf("held request taken %0d cycles after frame 0's first beat", take_offset));
    env.checks.check(take_trials == 1, $sformatf(
                     "exactly one write met the take cycle, with the held bit clear after it (%0d)", take_trials));
    env.checks.check(take_trials == 1 && take_offset == last_refused,
                     "the write in the take cycle refused and the write one cycle later accepted");
  endtask

  // SWQ_DATA pops against the arrival of records. Four Announce records wait in the queue, four more
  // are trapped while SWQ_DATA is read back to back, one read every three cycles, and three trials
  // start the reads one cycle apart, so that every arrival meets a pop in one of them. The reads
  // stop at the last word of the eight records, and the queue must then be empty.

  task automatic trap(fz_bytes_t data);
    fz_stream_frame frame = new();
    frame.data = data;
    frame.port = 0;
    env.cpu_in.push(frame);
  endtask

  task automatic empty_queue();
    logic [31:0] value;
    int words = 0;
    read_register(REG_SWQ_STATUS, value);
    while (value[0] && words < 10_000) begin
      read_register(REG_SWQ_DATA, value);
      read_register(REG_SWQ_STATUS, value);
      words++;
    end
    env.checks.check(!value[0], "software queue emptied");
  endtask

  task automatic case_queue_pop();
    localparam int FRAMES = 8;
    int sequence_id = 500;
    logic [31:0] value;

    env.host.write(port_reg(0, 16'h14), 32'd0);
    run_until_idle(1_000);
    empty_queue();

    for (int phase = 0; phase < 3; phase++) begin
      fz_bytes_t frames[$];
      logic [31:0] words[$];
      int total = 0;
      int records = 0;
      for (int k = 0; k < FRAMES; k++) begin
        frames.push_back(partner_frame(MSG_ANNOUNCE, sequence_id++));
        total += SWQ_META_WORDS + (frames[k].size() + 3) / 4;
      end
      for (int k = 0; k < FRAMES / 2; k++) trap(frames[k]);
      run_until_idle(2_000);
      run_edges(200);

      raw_start();
      for (int k = 0; k < total; k++) raw_read(REG_SWQ_DATA, raw_cycle + 10 + phase);
      for (int k = FRAMES / 2; k < FRAMES; k++) trap(frames[k]);
      raw_finish(20 * total);
      foreach (finished[i]) begin
        env.checks.check(finished[i].resp === 2'b00, "SWQ_DATA read answered OKAY");
        words.push_back(finished[i].rdata);
        if (i > 0)
          env.checks.check(finished[i].answered - finished[i-1].answered == 3, $sformatf(
                           "SWQ_DATA reads three cycles apart (%0d)", finished[i].answered - finished[i-1].answered));
      end
      read_register(REG_SWQ_STATUS, value);
      env.checks.check(value === 32'd0, $sformatf("queue empty after the words of %0d records (%08h)", FRAMES,
                                                   value));

      // the word stream cut into records, in frame order
      while (words.size() >= SWQ_META_WORDS && records < FRAMES) begin
        int length = words[0][11:0];
        fz_bytes_t data;
        env.checks.check(length == frames[records].size() && words[0][18:16] == 3'd0, $sformatf(
                         "record %0d of trial %0d: length %0d, %0d expected", records, phase, length,
                         frames[records].size()));
        if (length != frames[records].size()) break;
        repeat (SWQ_META_WORDS) void'(words.pop_front());
        for (int k = 0; k < (length + 3) / 4 && words.size() != 0; k++) begin
          logic [31:0] word = words.pop_front();
          for (int b = 0; b < 4; b++) if (4 * k + b < length) data.push_back(word[8*b+:8]);
        end
        env.checks.check(data == frames[records], $sformatf("record %0d of trial %0d holds its frame", records,
                                                            phase));
        records++;
      end
      env.checks.check(records == FRAMES && words.size() == 0, $sformatf(
                       "trial %0d read %0d whole records, %0d words left over", phase, records, words.size()));
    end
  endtask

  // A word of transmit buffer 0 written in each cycle of a window around the generator's read of
  // it. Every trial sends the same frame, and the word is written after the send request. The frame
  // must carry the old or the new word whole and every other octet as written, the new word while
  // the write comes early enough and the old one after that.
  task automatic case_buffer_write();
    localparam int LENGTH = 64;
    localparam int WORD = 12;
    localparam int WINDOW = 40;
    int new_trials = 0;
    int old_trials = 0;
    longint last_new = -1;
    longint first_old = -1;

    for (int k = 0; k < LENGTH / 4; k++)
    env.host.write(16'h8000 + 16'(4 * k), {8'(4 * k + 3), 8'(4 * k + 2), 8'(4 * k + 1), 8'hB0});
    run_until_idle(5_000);

    for (int offset = 0; offset < WINDOW; offset++) begin
      logic [31:0] old_word = {8'hD0, 8'(offset), 8'h5A, 8'hC3};
      logic [31:0] new_word = ~old_word;
      access_t write;
      access_t request;
      longint base;
      longint executed;
      longint first_beat;
      int first_frame = env.cpu_out.frames.size();
      fz_bytes_t data;
      logic [31:0] carried;
      bit rest_same = 1;

      env.host.write(16'h8000 + 16'(4 * WORD), old_word);
      run_until_idle(1_000);
      raw_start();
      base = raw_cycle + 10;
      raw_write(REG_SWTX_SEND, 32'(LENGTH), base);
      raw_write(16'h8000 + 16'(4 * WORD), new_word, base + 3 + offset);
      raw_finish();
      run_edges(200);

      request = finished_at(REG_SWTX_SEND, 1);
      write = finished_at(16'h8000 + 16'(4 * WORD), 1);
      check_shown(request, "send request");
      check_shown(write, $sformatf("buffer write %0d", offset));
      executed = write.answered - 1;
      env.checks.check(env.cpu_out.frames.size() == first_frame + 1, $sformatf(
                       "one software frame for the request with the buffer write %0d (%0d)", offset,
                       env.cpu_out.frames.size() - first_frame));
      if (env.cpu_out.frames.size() != first_frame + 1) continue;

      data = env.cpu_out.frames[first_frame].data;
      first_beat = env.cycle_of(env.cpu_out.frames[first_frame].first_cycle);
      env.checks.check(data.size() == LENGTH, $sformatf("software frame of %0d octets (%0d)", LENGTH, data.size()));
      if (data.size() != LENGTH) continue;
      for (int b = 0; b < LENGTH; b++)
      if (b / 4 != WORD) rest_same &= data[b] == (b % 4 == 0 ? 8'hB0 : 8'(b));
      carried = {data[4*WORD+3], data[4*WORD+2], data[4*WORD+1], data[4*WORD]};
      env.checks.check(rest_same, $sformatf("octets outside word %0d leave as written", WORD));
      env.checks.check(carried === old_word || carried === new_word, $sformatf(
                       "word written %0d cycles after the first beat leaves whole, old %08h or new %08h (%08h)",
                       executed - first_beat, old_word, new_word, carried));
      if (carried === new_word) begin
        new_trials++;
        last_new = executed - first_beat;
        env.checks.check(old_trials == 0, $sformatf(
                         "word written %0d cycles after the first beat is new after an earlier write left old",
                         executed - first_beat));
      end else if (carried === old_word) begin
        old_trials++;
        if (first_old < 0) first_old = executed - first_beat;
      end
    end
    env.checks.note($sformatf("buffer word %0d: last new value written %0d cycles after the first beat, first old %0d",
                              WORD, last_new, first_old));
    env.checks.check(new_trials > 0 && old_trials > 0 && first_old == last_new + 1,
                     "the window met the read of the word, one cycle between the outcomes");
  endtask

  // Own one-step Syncs over UDP in a time base that is also end-to-end transparent. The shim sends
  // the fraction again when it finds the frame own, which is past the checksum deadline of the
  // addend, in the cycle in which it requests the overwrite. Each frame must leave as the transmit
  // model edits an own one-step Sync.
  task automatic case_own_transparent();
    fz_enc_e encapsulations[2] = '{ENC_IPV4, ENC_IPV6};
    int first_out = env.pcs_tx_mon[0].frames.size();
    int checked = 0;

    env.host.write(REG_CLOCK_ID_LO, cfg.global_cfg.clock_id[31:0]);
    env.host.write(tb_reg(0, 16'h04), 32'(TC_E2E));
    env.host.write(ctx_reg(0, 0, 16'h00), 32'(ROLE_MASTER));
    run_until_idle(1_000);
    run_edges(200);

    foreach (encapsulations[i]) begin
      fz_frame frame = new();
      frame.enc = encapsulations[i];
      frame.src_mac = 48'h0200_00AA_BB00;
      frame.ipv6_trailer = 1;
      frame.udp_csum_zero = 0;
      frame.ptp = new(MSG_SYNC);
      frame.ptp.domain = DOMAIN;
      frame.ptp.clock_id = cfg.global_cfg.clock_id;
      frame.ptp.port_num = 16'd1;
      frame.ptp.sequence_id = 16'(700 + i);
      frame.ptp.correction = 64'h0000_0000_1234_0000;
      env.queue_tx(0, frame.build_with_fcs());
    end
    run_until_idle(2_000);
    run_edges(100);

    for (int i = first_out; i < env.pcs_tx_mon[0].frames.size(); i++) begin
      fz_xgmii_frame seen = env.pcs_tx_mon[0].frames[i];
      fz_xgmii_frame sent;
      fz_tx_result predicted;
      fz_cfg_t written;
      fz_bytes_t data;
      foreach (env.tx_in_mon[0].frames[j])
      if (env.tx_in_mon[0].frames[j].start_cycle + SHIM_LATENCY == seen.start_cycle) sent = env.tx_in_mon[0].frames[j];
      if (sent == null || !seen.has_capture) continue;
      data = sent.data;
      written = env.config_at(sent.start_cycle);
      predicted = tx_model.predict(0, data, 0, written, seen.capture, '0);
      env.checks.check(predicted.own && predicted.one_step_sync &&
                       predicted.parsed.encap == (encapsulations[checked] == ENC_IPV4 ? ENCAP_IPV4 : ENCAP_IPV6),
                       $sformatf("frame %0d is an own one-step Sync in the model", checked));
      env.checks.check(seen.data == predicted.out, $sformatf(
                       "own one-step Sync over %s in a transparent time base leaves as the model edits it",
                       encapsulations[checked].name()));
      checked++;
    end
    env.checks.check(checked == 2, $sformatf("both own Syncs seen leaving port 0 (%0d)", checked));

    env.host.write(ctx_reg(0, 0, 16'h00), 32'(ROLE_DISABLED));
    env.host.write(tb_reg(0, 16'h04), 32'(TC_OFF));
    run_until_idle(1_000);
  endtask

  // Store collisions with the age tick, whose cycles are known from reset: with AGE_TICK cycles
  // between ticks they fall in cycles k x AGE_TICK. A Sync of port 0 with software timestamps
  // inserts an entry that no lookup takes, because the switch model is off here. Its insert is
  // presented four cycles after the terminate, compared in the next cycle and written in the one
  // after.
  localparam int AGE_TICK = 512;
  localparam int AGE_LIMIT = 2;

  function automatic longint expiry_tick(longint written);
    return (written / AGE_TICK + AGE_LIMIT) * AGE_TICK;
  endfunction

  task automatic wait_cycle(longint cycle);
    while (raw_cycle < cycle) run_edges(1);
  endtask

  // a Sync queued to start no earlier than the given cycle; returns the cycle of its terminate
  task automatic send_sync(int sequence_id, longint start, output longint seen);
    longint seen_before = terminate_cycle;
    env.queue_rx(0, with_fcs(partner_frame(MSG_SYNC, sequence_id)), 0, 0,
                 longint'(start + env.last_reset_edge + 1));
    while (terminate_cycle == seen_before && raw_cycle < start + 1_000) run_edges(1);
    env.checks.check(terminate_cycle != seen_before, "Sync terminate seen on port 0");
    seen = terminate_cycle;
  endtask

  // reads on the pins, which the caller has taken before its frames
  task automatic occupancy_reads(longint first, longint second, output logic [31:0] values[2]);
    raw_read(store_occupancy(0), first - 1);
    raw_read(store_occupancy(0), second - 1);
    raw_finish();
    foreach (values[i]) begin
      access_t read = finished[i];
      check_shown(read, "STORE_OCCUPANCY read");
      env.checks.check(read.taken + 1 == (i ? second : first), $sformatf(
                       "STORE_OCCUPANCY read executes in cycle %0d (%0d)", i ? second : first, read.taken + 1));
      values[i] = read.rdata;
    end
  endtask

  task automatic case_store_tick();
    logic [31:0] values[2];
    logic [31:0] aged;
    logic [31:0] aged_before;
    logic [31:0] duplicate;
    logic [31:0] duplicate_before;
    longint lead;
    longint terminate;
    longint start;
    int sequence_id = 900;
    int met_write = 0;
    int met_compare = 0;
    int met_disable = 0;
    logic [31:0] value;

    reset_with_drain_done();
    env.use_switch = 0;
    env.host.write(REG_AGE, {12'd0, 4'(AGE_LIMIT), 16'(AGE_TICK)});
    env.host.write(port_reg(0, 16'h00), 32'h3);
    env.host.write(tb_reg(0, 16'h00), {23'd0, 1'b1, DOMAIN});
    run_until_idle(1_000);
    env.checks.check(raw_cycle < AGE_TICK - 2, $sformatf("tick length set before the first tick (cycle %0d)",
                                                         raw_cycle));

    // the generator's lead from the first cycle a frame may start to its terminate
    start = raw_cycle + 20;
    send_sync(sequence_id++, start, terminate);
    lead = terminate - start;
    env.checks.note($sformatf("Sync terminate %0d cycles after its first allowed start", lead));
    wait_cycle(expiry_tick(terminate + 6) + 10);

    // an entry written in the cycles around a tick, which must not age it
    for (int offset = -2; offset <= 2; offset++) begin
      longint tick = (raw_cycle / AGE_TICK + 2) * AGE_TICK;
      longint written;
      longint expiry;
      read_register(port_counter(0, CNT_TS_AGED), aged_before);
      raw_start();
      send_sync(sequence_id++, tick + offset - 6 - lead, terminate);
      written = terminate + 6;
      expiry = expiry_tick(written);
      if (written == tick) met_write++;
      occupancy_reads(expiry + 1, expiry + 4, values);
      env.checks.check(values[0] === 32'd1 && values[1] === 32'd0, $sformatf(
                       "entry written %0d cycles from a tick expires at tick %0d after it (%0d %0d)", written - tick,
                       (expiry - tick) / AGE_TICK, values[0], values[1]));
      run_edges(10);
      read_register(port_counter(0, CNT_TS_AGED), aged);
      env.checks.check(aged === aged_before + 1, $sformatf("TS_AGED gains one (%0d to %0d)", aged_before, aged));
    end

    // a second insert of one key compared in the cycles around the tick that expires the first
    for (int offset = -2; offset <= 2; offset++) begin
      longint expiry;
      longint compared;
      bit refused;
      read_register(port_counter(0, CNT_TS_AGED), aged_before);
      read_register(port_counter(0, CNT_TS_DUPLICATE), duplicate_before);
      raw_start();
      send_sync(sequence_id, raw_cycle + 20, terminate);
      expiry = expiry_tick(terminate + 6);
      send_sync(sequence_id, expiry + offset - 5 - lead, terminate);
      compared = terminate + 5;
      refused = compared <= expiry;
      if (compared == expiry) met_compare++;
      occupancy_reads(expiry + 1, expiry + 6, values);
      env.checks.check(values[0] === 32'd1 && values[1] === 32'(!refused), $sformatf(
                       "second insert compared %0d cycles from the first's expiry leaves %0d entries (%0d)",
                       compared - expiry, !refused, values[1]));
      run_edges(10);
      read_register(port_counter(0, CNT_TS_DUPLICATE), duplicate);
      read_register(port_counter(0, CNT_TS_AGED), aged);
      env.checks.check(duplicate === duplicate_before + refused, $sformatf(
                       "second insert compared %0d cycles from the tick refused as a duplicate: %0d, expected %0d",
                       compared - expiry, duplicate - duplicate_before, refused));
      env.checks.check(aged === aged_before + 1, $sformatf("first entry aged at the tick (TS_AGED %0d to %0d)",
                                                          aged_before, aged));
      wait_cycle(expiry_tick(compared + 1) + 10);
      sequence_id++;
    end
    env.checks.check(met_write == 1 && met_compare == 1, $sformatf(
                     "one insert written in a tick cycle (%0d) and one compared in the cycle of its key's expiry (%0d)",
                     met_write, met_compare));

    // A port disable executed around the insert's decision, and STORE_OCCUPANCY read in the first
    // cycle that can show the entry. The entry shows only when the port is still enabled in the
    // decision cycle, two after the insert is presented. A write executed in the read's cycle
    // would wait behind it, so the window ends one cycle earlier.
    for (int offset = -4; offset <= 1; offset++) begin
      access_t port_off;
      access_t occupancy;
      longint start;
      longint presented;
      longint executed;
      bit shown;
      raw_start();
      start = raw_cycle + 40;
      presented = start + lead + 4;
      raw_write(port_reg(0, 16'h00), 32'h2, presented + 1 + offset);
      raw_read(store_occupancy(0), presented + 3);
      send_sync(sequence_id++, start, terminate);
      raw_finish();
      env.host.write(port_reg(0, 16'h00), 32'h3);
      run_until_idle(1_000);

      port_off = finished_at(port_reg(0, 16'h00), 1);
      occupancy = finished_at(store_occupancy(0), 0);
      check_shown(port_off, $sformatf("port disable %0d", offset));
      check_shown(occupancy, "STORE_OCCUPANCY read");
      executed = port_off.answered - 1;
      env.checks.check(terminate + 4 == presented && executed == presented + 2 + offset &&
                       occupancy.taken + 1 == presented + 4, $sformatf(
                       "insert presented in cycle %0d, disable executed in %0d, read in %0d (%0d %0d %0d)", presented,
                       presented + 2 + offset, presented + 4, terminate + 4, executed, occupancy.taken + 1));
      shown = executed + 1 > presented + 2;
      if (executed + 1 == presented + 2) met_disable++;
      env.checks.check(occupancy.rdata === 32'(shown), $sformatf(
                       "port disabled from %0d cycles after the insert's decision: STORE_OCCUPANCY %0d, expected %0d",
                       executed + 1 - (presented + 2), occupancy.rdata, shown));
      read_register(store_occupancy(0), value);
      env.checks.check(value === 32'd0, "bank empty after the disable");
    end
    env.checks.check(met_disable == 1, $sformatf("one disable met the insert's decision (%0d)", met_disable));
  endtask

  task automatic run_test();
`ifdef COLLIDE_BUFFER
    start_block("tb_collide_buffer");
    common_config();
    map_time_base(0, DOMAIN);
    configure_and_wait_drain();
    case_buffer_write();
`else
    start_block("tb_collide");
    watchdog_edges = 12 * RESET_DRAIN_CYCLES + 100_000;

    case_irq_clear();

    common_config();
    map_time_base(0, DOMAIN);
    configure_and_wait_drain();
    case_counters();
    case_read_write();
    case_drain_restart();
    case_command_together();
    case_epoch_read();
    case_send_held();
    case_queue_pop();
    case_own_transparent();
    case_store_tick();
`endif

    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule

`undef COLLIDE_TOP
