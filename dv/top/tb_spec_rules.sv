module tb_spec_rules;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_IRQ_PENDING = 16'h0018;
  localparam int IRQ_DRAIN_DONE = 11;

  // time bases of the command, 1PPS output and servo cases
  localparam int RULE_TB = 1;
  localparam int PPS_TB = 2;
  localparam int SERVO_ON_TB = 0;
  localparam int SERVO_OFF_TB = 3;
  localparam int FIRST_MODELLED = 1;

  localparam logic [31:0] SLEW_BOUND_RESET = 32'h1000_0000;
  localparam logic [31:0] SLEW_BOUND_RULE = 32'h1000_0123;
  localparam logic [31:0] PPS_WIDTH = 32'd3_000;
  localparam s128_t MODULUS = s128_t'(TIME_MOD);

  typedef struct {
    logic [15:0] address;
    logic [31:0] value;
  } reset_entry_t;

  typedef struct {
    logic [15:0] address;
    logic [31:0] mask;
    logic [31:0] value;
  } width_entry_t;

  typedef struct {
    bit set_time;
    bit step;
    bit rate;
    bit slew;
    fz_time_t set_value;
    fz_stime_t step_value;
    s128_t rate_word;
    s128_t slew_value;
  } command_t;

  function automatic fz_time_t make_time(logic [47:0] sec, logic [29:0] ns, logic [31:0] frac);
    fz_time_t value;
    value.sec = sec;
    value.ns = ns;
    value.frac = frac;
    return value;
  endfunction

  function automatic fz_stime_t make_step(bit neg, logic [47:0] sec, logic [29:0] ns, logic [31:0] frac);
    fz_stime_t value;
    value.neg = neg;
    value.sec = sec;
    value.ns = ns;
    value.frac = frac;
    return value;
  endfunction

  function automatic s128_t signed_total(fz_stime_t value);
    s128_t magnitude = s128_t'(time_total(make_time(value.sec, value.ns, value.frac)));
    return value.neg ? -magnitude : magnitude;
  endfunction

  // one time base by the Time bases chapter, with commands keyed by their step cycle
  class time_base_model;
    s128_t offset = 0;
    s128_t rate = 0;
    s128_t pending = 0;
    s128_t bound = s128_t'(SLEW_BOUND_RESET);
    fz_epoch_t epoch = 0;
    command_t commands[longint];
    s128_t bounds[longint];

    function fz_time_t value(longint cycle);
      s128_t total = (s128_t'(free_total(cycle)) + offset) % MODULUS;
      if (total < 0) total += MODULUS;
      return time_norm(u128_t'(total));
    endfunction

    function s128_t slew_increment();
      s128_t amount;
      if (pending >= bound) amount = bound;
      else if (pending <= -bound) amount = -bound;
      else amount = pending;
      pending -= amount;
      return amount;
    endfunction

    // from cycle n to n + 1
    function void advance(longint cycle);
      command_t command;
      bit phase = 0;
      if (bounds.exists(cycle)) bound = bounds[cycle];
      if (!commands.exists(cycle)) begin
        offset += rate + slew_increment();
        return;
      end
      command = commands[cycle];
      if (command.set_time && command.set_value.ns < 30'd1_000_000_000) begin
        offset = s128_t'(time_total(command.set_value)) - s128_t'(free_total(cycle + 1));
        pending = 0;
        phase = 1;
      end else if (command.step && command.step_value.ns < 30'd1_000_000_000) begin
        offset += signed_total(command.step_value);
        phase = 1;
      end
      if (command.rate) rate = command.rate_word;
      if (command.slew) pending = command.slew_value;
      if (phase || command.slew) epoch++;
      if (!phase) offset += rate + slew_increment();
    endfunction
  endclass

  time_base_model models[NUM_DOMAINS];
  longint followed = 0;
  int time_mismatches = 0;
  int pps_mismatches = 0;
  longint pps_mismatch_cycles[$];
  int pps_high_cycles = 0;
  longint compared = 0;

  // o_pps of the 1PPS time base
  bit pps_enable = 0;
  bit pps_enable_from[longint];
  longint pps_high_until = -1;
  fz_time_t pps_previous;

  function automatic fz_time_bus_t bus_at(longint cycle);
    return env.time_bus.at(cycle + env.last_reset_edge + 1);
  endfunction

  // The comparison stays 20 cycles behind the newest cycle, so that a command found from its write
  // response reaches the model before its step cycle.
  function automatic void follow();
    longint newest = env.cycle_of(env.time_bus.newest) - 20;
    while (followed <= newest) begin
      longint edge_number = followed + env.last_reset_edge + 1;
      fz_time_bus_t bus;
      bit expected;
      if (!env.time_bus.has(edge_number) || !env.pps_words.exists(edge_number)) begin
        time_mismatches++;
        if (time_mismatches <= 5) $display("tb_spec_rules: cycle %0d not recorded", followed);
      end else begin
        bus = env.time_bus.at(edge_number);
        for (int t = FIRST_MODELLED; t < NUM_DOMAINS; t++) begin
          fz_time_t value = models[t].value(followed);
          if (bus.dom[t] !== value || bus.epoch[t] !== models[t].epoch) begin
            time_mismatches++;
            if (time_mismatches <= 5)
              $display("tb_spec_rules: time base %0d in cycle %0d is %0d.%09d+%08h epoch %0d, expected %0d.%09d+%08h %s %0d",
                     t, followed, bus.dom[t].sec, bus.dom[t].ns, bus.dom[t].frac, bus.epoch[t], value.sec, value.ns,
                     value.frac, "epoch", models[t].epoch);
          end
        end
        compared++;

        if (pps_enable_from.exists(followed)) pps_enable = pps_enable_from[followed];
        if (!pps_enable) pps_high_until = -1;
        expected = pps_enable && followed <= pps_high_until;
        if (env.pps_words[edge_number][PPS_TB] !== expected) begin
          pps_mismatches++;
          pps_mismatch_cycles.push_back(followed);
          if (pps_mismatches <= 5)
            $display("tb_spec_rules: o_pps[%0d] in cycle %0d is %b, expected %b", PPS_TB, followed,
                   env.pps_words[edge_number][PPS_TB], expected);
        end
        if (expected) pps_high_cycles++;
        if (pps_enable && followed > 0 && pps_crossing(pps_previous, models[PPS_TB].value(followed), 30'd0) != 0)
          pps_high_until = followed + PPS_WIDTH;
        env.pps_words.delete(edge_number);
      end
      pps_previous = models[PPS_TB].value(followed);
      for (int t = FIRST_MODELLED; t < NUM_DOMAINS; t++) models[t].advance(followed);
      followed++;
    end
  endfunction

  task automatic wait_cycles(longint count);
    while (count > 0) begin
      longint chunk = count > 1_000 ? 1_000 : count;
      run_edges(chunk);
      count -= chunk;
      follow();
    end
  endtask

  // one access through the host, with the cycle in which it executed
  task automatic access(bit write, logic [15:0] address, logic [31:0] data, logic [3:0] strobe,
                        output logic [31:0] rdata, output logic [1:0] resp, output longint executed);
    fz_axil_op_t op;
    int first = env.host.done.size();
    op.write = write;
    op.addr = address;
    op.data = data;
    op.strb = strobe;
    op.tag = 0;
    env.host.queue.push_back(op);
    run_until_idle(2_000);
    rdata = env.host.done[first].rdata;
    resp = env.host.done[first].resp;
    executed = env.cycle_of(env.host.done[first].cycle) - 1;
    follow();
  endtask

  task automatic read_reg(logic [15:0] address, output logic [31:0] value, output logic [1:0] resp);
    longint executed;
    access(0, address, 0, 4'h0, value, resp, executed);
  endtask

  task automatic write_reg(logic [15:0] address, logic [31:0] data, output longint executed,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    logic [1:0] resp;
    access(1, address, data, strobe, unused, resp, executed);
    env.checks.check(resp === OKAY, $sformatf("write of %08h to %04h answered OKAY (%b)", data, address, resp));
  endtask

  task automatic write_quiet(logic [15:0] address, logic [31:0] data);
    longint executed;
    write_reg(address, data, executed);
  endtask

  task automatic expect_reg(logic [15:0] address, logic [31:0] expected, string what);
    logic [31:0] value;
    logic [1:0] resp;
    read_reg(address, value, resp);
    env.checks.check(value === expected && resp === OKAY, $sformatf("%s: %04h reads %08h (%b), expected %08h OKAY",
                                                                    what, address, value, resp, expected));
  endtask

  function automatic void add(ref reset_entry_t entries[$], input logic [15:0] address, input logic [31:0] value);
    reset_entry_t entry;
    entry.address = address;
    entry.value = value;
    entries.push_back(entry);
  endfunction

  // every register of the one-port block with its reset value, DRAIN_STATUS and IRQ_STATUS as they
  // read after the post-reset window when asked
  function automatic void reset_table(bit after_window, ref reset_entry_t entries[$]);
    logic [31:0] build = {12'd0, 4'(NUM_DOMAINS), 5'd0, USE_IPV6, USE_P2P, USE_TC, 8'(NUM_PORTS)};
    entries.delete();
    add(entries, 16'h000C, after_window ? 32'h0 : 32'h1);
    add(entries, 16'h0010, after_window ? 32'(1) << IRQ_DRAIN_DONE : 32'h0);
    add(entries, 16'h0000, 32'h465A_0100);
    add(entries, 16'h0004, build);
    add(entries, 16'h0008, 32'h0);
    add(entries, 16'h0014, 32'h0);
    add(entries, 16'h0018, 32'h0);
    add(entries, 16'h0020, 32'h0);
    add(entries, 16'h0024, 32'h0);
    add(entries, 16'h0028, 32'h000A_7A12);
    add(entries, 16'h002C, 32'h0008_0000);
    add(entries, 16'h0030, 32'h0008_0000);
    add(entries, 16'h0034, 32'h0000_0400);
    add(entries, 16'h0038, 32'h0001_86A0);
    add(entries, 16'h003C, 32'h0);
    add(entries, 16'h0040, 32'h0);
    add(entries, 16'h0044, 32'h0);
    for (int i = 0; i < 7; i++) add(entries, 16'(16'h0050 + 4 * i), 32'h0);
    add(entries, 16'h0080, 32'h0);
    add(entries, 16'h0084, 32'h0);
    for (int i = 0; i < 11; i++) add(entries, 16'(16'h0090 + 4 * i), 32'h0);
    add(entries, 16'h0100, 32'h0);
    add(entries, 16'h0104, 32'h0);
    for (int i = 0; i < 21; i++) add(entries, 16'(16'h0140 + 4 * i), 32'h0);

    for (int t = 0; t < NUM_DOMAINS; t++) begin
      add(entries, tb_reg(t, 16'h00), 32'(t));
      add(entries, tb_reg(t, 16'h04), 32'h0);
      add(entries, tb_reg(t, 16'h08), 32'h000C_2000);
      add(entries, tb_reg(t, 16'h0C), 32'h2824_08F6);
      add(entries, tb_reg(t, 16'h10), 32'd1_000);
      add(entries, tb_reg(t, 16'h14), 32'd5_000);
      add(entries, tb_reg(t, 16'h18), 32'd1_000);
      add(entries, tb_reg(t, 16'h1C), 32'd50);
      add(entries, tb_reg(t, 16'h20), 32'd65_536);
      add(entries, tb_reg(t, 16'h24), SLEW_BOUND_RESET);
      add(entries, tb_reg(t, 16'h28), 32'h0);
      add(entries, tb_reg(t, 16'h2C), 32'h0);
      add(entries, tb_reg(t, 16'h30), 32'd31_250_000);
      // the high word first, since a read of the low word loads it
      add(entries, tb_reg(t, TB_EPOCH_HI), 32'h0);
      add(entries, tb_reg(t, TB_EPOCH_LO), 32'h0);
      for (int i = 0; i < 11; i++) add(entries, tb_reg(t, 16'h40 + 4 * i), 32'h0);
      for (int i = 0; i < 4; i++) add(entries, tb_reg(t, 16'h70 + 4 * i), 32'h0);
    end

    add(entries, port_reg(0, 16'h00), 32'h0);
    add(entries, port_reg(0, 16'h04), 32'd312_500_000);
    add(entries, port_reg(0, 16'h08), 32'h0);
    add(entries, port_reg(0, 16'h0C), 32'h0);
    add(entries, port_reg(0, 16'h10), 32'h0);
    add(entries, port_reg(0, 16'h14), 32'h1000_0C35);
    add(entries, port_reg(0, 16'h18), 32'h0001_0001);
    add(entries, port_reg(0, 16'h1C), 32'h8100_0000);
    add(entries, port_reg(0, 16'h20), 32'h0);
    add(entries, port_reg(0, 16'h24), 32'h0);
    add(entries, port_reg(0, 16'h28), 32'h0);
    add(entries, port_reg(0, 16'h2C), 32'h0000_011B);
    add(entries, port_reg(0, 16'h30), 32'h1900_0000);
    add(entries, port_reg(0, 16'h34), 32'h0000_0180);
    add(entries, port_reg(0, 16'h38), 32'hC200_000E);
    add(entries, port_reg(0, 16'h3C), 32'h0);
    add(entries, port_reg(0, 16'h40), 32'hE000_0181);
    add(entries, port_reg(0, 16'h44), 32'hE000_006B);
    for (int i = 0; i < 4; i++) add(entries, port_reg(0, 16'h48 + 4 * i), 32'h0);
    for (int i = 0; i < 4; i++)
      add(entries, port_reg(0, 16'h58 + 4 * i), i == 0 ? 32'hFF0E_0000 : (i == 3 ? 32'h0000_0181 : 32'h0));
    for (int i = 0; i < 4; i++)
      add(entries, port_reg(0, 16'h68 + 4 * i), i == 0 ? 32'hFF02_0000 : (i == 3 ? 32'h0000_006B : 32'h0));
    add(entries, port_reg(0, 16'h78), 32'h0);
    add(entries, port_reg(0, 16'h7C), 32'h0);

    for (int t = 0; t < NUM_DOMAINS; t++) begin
      add(entries, ctx_reg(0, t, 16'h00), 32'h0);
      add(entries, ctx_reg(0, t, 16'h04), 32'h0400_FD00);
      add(entries, ctx_reg(0, t, 16'h08), 32'd39_062_500);
      add(entries, ctx_reg(0, t, 16'h0C), 32'h0);
      add(entries, ctx_reg(0, t, 16'h10), 32'd312_500_000);
      for (int i = 0; i < 3; i++) add(entries, ctx_reg(0, t, 16'h14 + 4 * i), 32'h0);
    end

    for (int k = 0; k < PORT_COUNTERS; k++) add(entries, port_counter(0, k), 32'h0);
    for (int k = 0; k < GLOBAL_COUNTERS; k++) add(entries, global_counter(k), 32'h0);
    add(entries, store_occupancy(0), 32'h0);
  endfunction

  task automatic check_table(bit after_window, string what);
    reset_entry_t entries[$];
    int wrong = 0;
    int read_count = 0;
    reset_table(after_window, entries);
    foreach (entries[i]) begin
      logic [31:0] value;
      logic [1:0] resp;
      longint executed;
      access(0, entries[i].address, 0, 4'h0, value, resp, executed);
      read_count++;
      if (value !== entries[i].value || resp !== OKAY) begin
        wrong++;
        if (wrong <= 10)
          $display("tb_spec_rules: %s: %04h reads %08h (%b), expected %08h OKAY", what, entries[i].address, value, resp,
                 entries[i].value);
      end
      if (i < 2 && !after_window)
        env.checks.check(executed < RESET_DRAIN_CYCLES, $sformatf(
                         "%04h read inside the post-reset window (cycle %0d)", entries[i].address, executed));
    end
    env.checks.check(wrong == 0, $sformatf("%s: %0d of %0d registers read their value", what, read_count - wrong,
                                           read_count));
  endtask

  // reset values of every register of the one-port block, the snapshot and epoch registers included
  task automatic phase_reset_values();
    check_table(0, "reset values");
  endtask

  // unmapped addresses of the one-port block, access kinds and ignored address bits
  task automatic phase_access_kinds();
    logic [15:0] unmapped[$] = '{
        16'h001C, 16'h0048, 16'h004C, 16'h006C, 16'h0070, 16'h007C, 16'h0088, 16'h008C, 16'h00BC, 16'h00F4,
        16'h00FC, 16'h0108, 16'h013C, 16'h0194, 16'h01FC, 16'h03FC, 16'h043C, 16'h046C, 16'h04BC, 16'h0600,
        16'h0880, 16'h08FC, 16'h0C80, 16'h0FFC, 16'h1074, 16'h1080, 16'h142C, 16'h1484, 16'h1500, 16'h4000,
        16'h8400, 16'hFFFC};
    logic [15:0] read_only[$] = '{
        16'h0000, 16'h0004, 16'h0044, 16'h0054, 16'h0064, 16'h0080, 16'h0084, 16'h0090, 16'h00B8, 16'h0104,
        16'h0140, 16'h0174, 16'h0190, tb_reg(RULE_TB, TB_EPOCH_LO), tb_reg(RULE_TB, TB_EPOCH_HI),
        tb_reg(RULE_TB, 16'h78), port_reg(0, 16'h78), port_reg(0, 16'h7C), port_counter(0, 0), port_counter(0, 12),
        global_counter(1), store_occupancy(0)};
    int unmapped_wrong = 0;
    int read_only_wrong = 0;
    logic [31:0] value;
    logic [1:0] resp;
    longint executed;

    // the 1PPS and event record of release 1.0
    for (int i = 0; i < 13; i++) unmapped.push_back(16'(16'h00C0 + 4 * i));

    foreach (unmapped[i]) begin
      access(0, unmapped[i], 0, 4'h0, value, resp, executed);
      if (value !== 0 || resp !== SLVERR) begin
        unmapped_wrong++;
        $display("tb_spec_rules: read of unmapped %04h gave %08h (%b)", unmapped[i], value, resp);
      end
      access(1, unmapped[i], 32'hFFFF_FFFF, 4'hF, value, resp, executed);
      if (resp !== SLVERR) begin
        unmapped_wrong++;
        $display("tb_spec_rules: write of unmapped %04h answered %b", unmapped[i], resp);
      end
    end
    env.checks.check(unmapped_wrong == 0, $sformatf(
                     "%0d unmapped addresses of the one-port block answer SLVERR, reads zero (%0d wrong)",
                     unmapped.size(), unmapped_wrong));

    foreach (read_only[i]) begin
      access(1, read_only[i], 32'hFFFF_FFFF, 4'hF, value, resp, executed);
      if (resp !== OKAY) begin
        read_only_wrong++;
        $display("tb_spec_rules: write of read-only %04h answered %b", read_only[i], resp);
      end
    end
    env.checks.check(read_only_wrong == 0, $sformatf("%0d writes of read-only registers answered OKAY (%0d wrong)",
                                                     read_only.size(), read_only_wrong));

    // neither the unmapped nor the read-only writes may have changed a register
    check_table(1, "after writes of unmapped and read-only addresses");

    // address bits 1:0
    expect_reg(16'h0003, 32'h465A_0100, "ID at address 0x0003");
    write_reg(tb_reg(0, 16'h10) + 16'h2, 32'd777, executed);
    expect_reg(tb_reg(0, 16'h10), 32'd777, "TB_GATE written at its address plus 2");
    write_reg(tb_reg(0, 16'h10), 32'd1_000, executed);

    // the transmit buffer window is written and reads zero
    write_reg(16'h8000, 32'hDEAD_BEEF, executed);
    expect_reg(16'h8000, 32'h0, "transmit buffer word 0 after a write");
  endtask

  // widths of the fields of the read-write registers, and byte strobes
  task automatic phase_widths();
    width_entry_t entries[$] = '{
        '{16'h0014, 32'h0FFF_FFFF, 32'h0}, '{16'h0020, 32'hFFFF_FFFF, 32'h0},
        '{16'h0024, 32'hFFFF_FFFF, 32'h0}, '{16'h0028, 32'h000F_FFFF, 32'h000A_7A12},
        '{16'h002C, 32'hFFFF_FFFF, 32'h0008_0000}, '{16'h0030, 32'hFFFF_FFFF, 32'h0008_0000},
        '{16'h0034, 32'h0000_FF07, 32'h0000_0400}, '{16'h0038, 32'h3FFF_FFFF, 32'h0001_86A0},
        '{16'h003C, 32'hFFFF_FFFF, 32'h0},
        '{tb_reg(3, 16'h00), 32'h0000_01FF, 32'd3}, '{tb_reg(3, 16'h08), 32'h001F_7F73, 32'h000C_2000},
        '{tb_reg(3, 16'h0C), 32'hFFFF_FFFF, 32'h2824_08F6}, '{tb_reg(3, 16'h10), 32'hFFFF_FFFF, 32'd1_000},
        '{tb_reg(3, 16'h14), 32'hFFFF_FFFF, 32'd5_000}, '{tb_reg(3, 16'h18), 32'hFFFF_FFFF, 32'd1_000},
        '{tb_reg(3, 16'h1C), 32'h0000_FFFF, 32'd50}, '{tb_reg(3, 16'h20), 32'hFFFF_FFFF, 32'd65_536},
        '{tb_reg(3, 16'h24), 32'h7FFF_FFFF, SLEW_BOUND_RESET}, '{tb_reg(3, 16'h28), 32'h0000_0001, 32'h0},
        '{tb_reg(3, 16'h2C), 32'h3FFF_FFFF, 32'h0}, '{tb_reg(3, 16'h30), 32'hFFFF_FFFF, 32'd31_250_000},
        '{tb_reg(3, 16'h40), 32'h0000_FFFF, 32'h0}, '{tb_reg(3, 16'h44), 32'hFFFF_FFFF, 32'h0},
        '{tb_reg(3, 16'h48), 32'h3FFF_FFFF, 32'h0}, '{tb_reg(3, 16'h4C), 32'hFFFF_FFFF, 32'h0},
        '{tb_reg(3, 16'h50), 32'h8000_FFFF, 32'h0}, '{tb_reg(3, 16'h54), 32'hFFFF_FFFF, 32'h0},
        '{tb_reg(3, 16'h58), 32'h3FFF_FFFF, 32'h0}, '{tb_reg(3, 16'h5C), 32'hFFFF_FFFF, 32'h0},
        '{tb_reg(3, 16'h60), 32'hFFFF_FFFF, 32'h0}, '{tb_reg(3, 16'h64), 32'hFFFF_FFFF, 32'h0},
        '{tb_reg(3, 16'h68), 32'hFFFF_FFFF, 32'h0},
        '{port_reg(0, 16'h04), 32'hFFFF_FFFF, 32'd312_500_000}, '{port_reg(0, 16'h14), 32'hFFFF_FFFF, 32'h1000_0C35},
        '{port_reg(0, 16'h18), 32'h00FF_03FF, 32'h0001_0001}, '{port_reg(0, 16'h1C), 32'hFFFF_FFFF, 32'h8100_0000},
        '{port_reg(0, 16'h20), 32'h0000_FFFF, 32'h0}, '{port_reg(0, 16'h24), 32'h0000_FFFF, 32'h0},
        '{port_reg(0, 16'h2C), 32'h0000_FFFF, 32'h0000_011B}, '{port_reg(0, 16'h34), 32'h0000_FFFF, 32'h0000_0180},
        '{ctx_reg(0, 3, 16'h04), 32'h0FFF_FF01, 32'h0400_FD00}, '{ctx_reg(0, 3, 16'h1C), 32'h0000_FFFF, 32'h0}};
    int wrong = 0;
    longint executed;
    logic [31:0] value;
    logic [1:0] resp;

    foreach (entries[i]) begin
      write_reg(entries[i].address, 32'hFFFF_FFFF, executed);
      read_reg(entries[i].address, value, resp);
      if (value !== entries[i].mask) begin
        wrong++;
        $display("tb_spec_rules: %04h after a write of ones reads %08h, expected %08h", entries[i].address, value,
               entries[i].mask);
      end
      write_reg(entries[i].address, entries[i].value, executed);
    end
    env.checks.check(wrong == 0, $sformatf("%0d read-write registers keep exactly their listed bits (%0d wrong)",
                                           entries.size(), wrong));

    // byte lanes of a read-write register, and a write with no lane
    write_reg(tb_reg(3, 16'h10), 32'hA5A5_A5A5, executed, 4'b0101);
    expect_reg(tb_reg(3, 16'h10), 32'h00A5_03A5, "TB_GATE after a write of lanes 0 and 2");
    write_reg(tb_reg(3, 16'h10), 32'hFFFF_FFFF, executed, 4'b0000);
    expect_reg(tb_reg(3, 16'h10), 32'h00A5_03A5, "TB_GATE after a write with no lane");
    write_reg(tb_reg(3, 16'h10), 32'd1_000, executed);

    check_table(1, "after the width writes and their restore");

    // a write of one to IRQ_STATUS acts only in its enabled lanes
    write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, executed, 4'b1101);
    expect_reg(REG_IRQ_STATUS, 32'(1) << IRQ_DRAIN_DONE, "DRAIN_DONE after a write of one with lane 1 off");
    write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, executed, 4'b0010);
    expect_reg(REG_IRQ_STATUS, 32'h0, "DRAIN_DONE after a write of one in lane 1");
  endtask

  // shadow registers of a time base
  task automatic shadow_set(int t, fz_time_t value);
    write_quiet(tb_reg(t, 16'h40), {16'd0, value.sec[47:32]});
    write_quiet(tb_reg(t, 16'h44), value.sec[31:0]);
    write_quiet(tb_reg(t, 16'h48), {2'd0, value.ns});
    write_quiet(tb_reg(t, 16'h4C), value.frac);
  endtask

  task automatic shadow_step(int t, fz_stime_t value);
    write_quiet(tb_reg(t, 16'h50), {value.neg, 15'd0, value.sec[47:32]});
    write_quiet(tb_reg(t, 16'h54), value.sec[31:0]);
    write_quiet(tb_reg(t, 16'h58), {2'd0, value.ns});
    write_quiet(tb_reg(t, 16'h5C), value.frac);
  endtask

  task automatic shadow_slew(int t, logic signed [63:0] value);
    write_quiet(tb_reg(t, 16'h64), value[63:32]);
    write_quiet(tb_reg(t, 16'h68), value[31:0]);
  endtask

  // a TB_COMMAND write and its entry in the model at its step cycle
  task automatic command(int t, command_t value, output longint executed, input logic [3:0] strobe = 4'hF,
                         input bit snapshot = 0);
    logic [31:0] word = 0;
    word[t] = value.set_time;
    word[4+t] = value.step;
    word[8+t] = value.rate;
    word[12+t] = value.slew;
    word[16] = snapshot;
    write_reg(REG_TB_COMMAND, word, executed, strobe);
    value.set_time &= strobe[0];
    value.step &= strobe[0];
    value.rate &= strobe[1];
    value.slew &= strobe[1];
    models[t].commands[executed+10] = value;
  endtask

  function automatic bit phase_clean(int earlier_count, string what);
    env.checks.check(time_mismatches == earlier_count, $sformatf(
                     "%s: time bases %0d to %0d equal the model in every cycle (%0d mismatches)", what, FIRST_MODELLED,
                     NUM_DOMAINS - 1, time_mismatches - earlier_count));
    return time_mismatches == earlier_count;
  endfunction

  // time-base commands written by software, checked on the time bus against the model
  task automatic phase_commands();
    command_t none = '{default: '0};
    command_t value;
    longint executed;
    longint snapshot_cycle;
    int earlier_count;
    fz_epoch_t epoch_before;
    logic [31:0] words[4];
    logic [1:0] resp;
    fz_time_t at;
    u128_t free_at;

    env.time_checker.domains_follow_free = 0;

    // a write of zero presents nothing
    earlier_count = time_mismatches;
    command(RULE_TB, none, executed);
    wait_cycles(60);
    void'(phase_clean(earlier_count, "TB_COMMAND written with zero"));

    // step and set-time bits in a disabled lane do nothing, the snapshot in an enabled lane acts
    earlier_count = time_mismatches;
    value = none;
    value.step = 1;
    value.set_time = 1;
    value.step_value = make_step(0, 48'd2, 30'd0, 32'd0);
    value.set_value = make_time(48'd9, 30'd9, 32'd9);
    shadow_step(RULE_TB, value.step_value);
    shadow_set(RULE_TB, value.set_value);
    command(RULE_TB, value, snapshot_cycle, 4'b1110, 1);
    wait_cycles(60);
    void'(phase_clean(earlier_count, "TB_COMMAND with step and set-time in lane 0 written with lane 0 off"));
    at = models[RULE_TB].value(snapshot_cycle);
    for (int i = 0; i < 4; i++) read_reg(tb_reg(RULE_TB, 16'h70 + 4 * i), words[i], resp);
    env.checks.check({words[0][15:0], words[1]} == at.sec && words[2][29:0] == at.ns && words[3] == at.frac, $sformatf(
                     "TB_SNAP of time base %0d holds the model's time of the command cycle %0d", RULE_TB,
                     snapshot_cycle));
    free_at = free_total(snapshot_cycle);
    for (int i = 0; i < 3; i++) read_reg(16'h0060 + 16'(4 * i), words[i], resp);
    env.checks.check({words[0][15:0], words[1], words[2]} == free_at[79:0], "SNAP_COUNT holds C of the command cycle");

    // a set-time whose nanoseconds are 10^9 is ignored
    earlier_count = time_mismatches;
    value = none;
    value.set_time = 1;
    value.set_value = make_time(48'd3, 30'd1_000_000_000, 32'h1234);
    shadow_set(RULE_TB, value.set_value);
    command(RULE_TB, value, executed);
    wait_cycles(60);
    void'(phase_clean(earlier_count, "set-time with nanoseconds of 10^9"));
    env.checks.check(models[RULE_TB].epoch == 0, "no phase change so far on the rule time base");

    // a rate word from the step cycle on
    earlier_count = time_mismatches;
    write_quiet(tb_reg(RULE_TB, 16'h60), 32'd549_756);
    value = none;
    value.rate = 1;
    value.rate_word = 549_756;
    command(RULE_TB, value, executed);
    wait_cycles(100);
    void'(phase_clean(earlier_count, "rate command +549,756"));

    // A slew with a bound of zero is held. The time unit applies a new bound from the increment of
    // the seventh cycle after its field changes, which is the cycle after the write executes.
    earlier_count = time_mismatches;
    write_reg(tb_reg(RULE_TB, 16'h24), 32'h0, executed);
    models[RULE_TB].bounds[executed+8] = 0;
    shadow_slew(RULE_TB, -64'sh0000_0096_1234_5678);
    value = none;
    value.slew = 1;
    value.slew_value = -128'sh0000_0096_1234_5678;
    command(RULE_TB, value, executed);
    wait_cycles(400);
    env.checks.check(models[RULE_TB].pending == value.slew_value, "model holds the slew while the bound is zero");
    write_reg(tb_reg(RULE_TB, 16'h24), SLEW_BOUND_RULE, executed);
    models[RULE_TB].bounds[executed+8] = s128_t'(SLEW_BOUND_RULE);
    wait_cycles(2_700);
    env.checks.check(models[RULE_TB].pending == 0, "model ends the slew of -150 ns");
    void'(phase_clean(earlier_count, "slew held at a bound of zero, then run at a new bound to its exact end"));

    // a step inside a slew, then a set-time that ends the slew
    earlier_count = time_mismatches;
    shadow_slew(RULE_TB, 64'sh0000_01F4_0000_0007);
    value = none;
    value.slew = 1;
    value.slew_value = 128'sh0000_01F4_0000_0007;
    command(RULE_TB, value, executed);
    wait_cycles(400);
    value = none;
    value.step = 1;
    value.step_value = make_step(1, 48'd0, 30'd1_000, 32'h8000_0000);
    shadow_step(RULE_TB, value.step_value);
    command(RULE_TB, value, executed);
    wait_cycles(400);
    env.checks.check(models[RULE_TB].pending != 0, "model still slews when the set-time is written");
    value = none;
    value.set_time = 1;
    value.set_value = make_time(48'h1_0000_0005, 30'd123_456_789, 32'h8000_0001);
    shadow_set(RULE_TB, value.set_value);
    command(RULE_TB, value, executed);
    wait_cycles(400);
    void'(phase_clean(earlier_count, "step during a slew, then set-time clearing the pending slew"));

    // set-time, rate and slew in one command
    earlier_count = time_mismatches;
    epoch_before = models[RULE_TB].epoch;
    shadow_set(RULE_TB, make_time(48'd20, 30'd999_999_000, 32'h0));
    shadow_slew(RULE_TB, 64'sh0000_0028_0000_0055);
    write_quiet(tb_reg(RULE_TB, 16'h60), -32'sd300_000);
    value = none;
    value.set_time = 1;
    value.rate = 1;
    value.slew = 1;
    value.set_value = make_time(48'd20, 30'd999_999_000, 32'h0);
    value.rate_word = -300_000;
    value.slew_value = 128'sh0000_0028_0000_0055;
    command(RULE_TB, value, executed);
    wait_cycles(900);
    env.checks.check(models[RULE_TB].epoch == epoch_before + 1 && models[RULE_TB].pending == 0,
                     "model advances the epoch once and ends the slew of the combined command");
    void'(phase_clean(earlier_count, "set-time with rate and slew in one command"));
  endtask

  // o_pps of one time base disabled while its pulse is high, and enabled again
  task automatic phase_pps_disable();
    command_t value = '{default: '0};
    longint executed;
    longint set_cycle;
    longint disabled;
    longint rise = -1;
    int earlier_count = pps_mismatches;
    int high_before;
    bit first_clear_wrong;

    write_quiet(tb_reg(PPS_TB, 16'h30), PPS_WIDTH);
    write_reg(tb_reg(PPS_TB, 16'h28), 32'h1, executed);
    pps_enable_from[executed+1] = 1;
    value.set_time = 1;
    value.set_value = make_time(48'd0, 30'd999_980_000, 32'h0);
    shadow_set(PPS_TB, value.set_value);
    command(PPS_TB, value, set_cycle);

    // the set-time stays inside second 0, and the boundary comes about 6,250 cycles later
    wait_cycles(6_250 + 500);
    for (longint c = set_cycle + 3_100; c < followed; c++)
      if (rise < 0 && models[PPS_TB].value(c).sec == 48'd1) rise = c;
    high_before = pps_high_cycles;
    write_reg(tb_reg(PPS_TB, 16'h28), 32'h0, disabled);
    pps_enable_from[disabled+1] = 0;
    wait_cycles(200);
    write_reg(tb_reg(PPS_TB, 16'h28), 32'h1, executed);
    pps_enable_from[executed+1] = 1;
    wait_cycles(800);

    env.checks.check(rise > 0 && disabled < set_cycle + 11 + 6_250 + PPS_WIDTH, $sformatf(
                     "disable in cycle %0d falls inside the pulse of the second boundary", disabled));
    env.checks.check(pps_high_cycles > 400, $sformatf("%0d cycles of o_pps expected high", pps_high_cycles));
    first_clear_wrong = 0;
    foreach (pps_mismatch_cycles[i]) if (pps_mismatch_cycles[i] == disabled + 1) first_clear_wrong = 1;
    env.checks.check(pps_mismatches - first_clear_wrong == earlier_count, $sformatf(
                     "o_pps[%0d] follows the crossing rule and stays low from the disable to 800 cycles %s (%0d other cycles differ)",
                     PPS_TB, "after the enable", pps_mismatches - first_clear_wrong - earlier_count));
    env.checks.check(!first_clear_wrong, $sformatf(
                     "o_pps[%0d] low in cycle %0d, the first with pps_enable clear, ending the pulse of cycle %0d",
                     PPS_TB, disabled + 1, rise + 1));
  endtask

  // inputs ignored while disabled, and a glitch filter of zero taken as one
  task automatic phase_inputs();
    longint at;
    logic [31:0] word;
    logic [1:0] resp;

    // the servo settings come first, so that a 1PPS edge taken while disabled would step time base 0
    write_quiet(tb_reg(SERVO_ON_TB, 16'h08), 32'h000C_0403);
    write_quiet(tb_reg(SERVO_OFF_TB, 16'h08), 32'h000C_0402);
    write_quiet(REG_PPS_WINDOW, 32'h0);
    write_quiet(REG_PPS_IN_CTRL, 32'h0000_0400);
    env.input_levels_on = 1;
    at = env.edge_count + 20;
    env.input_levels[at] = 3'b111;
    env.input_levels[at+100] = 3'b000;
    wait_cycles(300);
    read_reg(REG_INPUT_TS, word, resp);
    env.checks.check(word === 32'h0, $sformatf("no record for pulses of the three inputs while disabled (%08h)", word));
    env.checks.check(bus_at(followed).epoch[SERVO_ON_TB] == 0, "no 1PPS measurement from the disabled input");
    expect_reg(global_counter(GCNT_PPS_REJECTED), 32'h0, "PPS_REJECTED after pulses of the disabled input");
    expect_reg(global_counter(GCNT_EVENT_REJECTED), 32'h0, "EVENT_REJECTED after pulses of the disabled inputs");

    // a pulse of one cycle is taken with a filter of zero and ignored with a filter of two
    write_quiet(REG_PPS_IN_CTRL, 32'h0000_0202);
    wait_cycles(50);
    at = env.edge_count + 20;
    env.input_levels[at] = 3'b010;
    env.input_levels[at+1] = 3'b000;
    wait_cycles(100);
    read_reg(REG_INPUT_TS, word, resp);
    env.checks.check(word === 32'h0, $sformatf("one-cycle pulse of event 0 ignored with a filter of two (%08h)", word));
    write_quiet(REG_PPS_IN_CTRL, 32'h0000_0002);
    wait_cycles(50);
    at = env.edge_count + 20;
    env.input_levels[at] = 3'b010;
    env.input_levels[at+1] = 3'b000;
    wait_cycles(100);
    read_reg(REG_INPUT_TS, word, resp);
    env.checks.check(word[31] === 1'b1 && word[1:0] === 2'd1, $sformatf(
                     "one-cycle pulse of event 0 reported with a filter of zero (%08h)", word));
    read_reg(16'h00F0, word, resp);
    env.checks.check(word === 32'h0 && resp === SLVERR, $sformatf(
                     "0x00F0, the last word of the release 1.0 record, unmapped with a record held (%08h, %b)",
                     word, resp));
    expect_reg(REG_INPUT_TS, 32'h8000_0001, "INPUT_TS_0 after a read of 0x00F0");
    read_reg(input_ts_reg(INPUT_TS_LAST), word, resp);
    expect_reg(REG_INPUT_TS, 32'h0, "INPUT_TS_0 after the record's last word");
  endtask

  // a 1PPS measurement for a time base whose servo is disabled has no effect
  task automatic phase_servo_disabled();
    longint at;
    int earlier_count = time_mismatches;
    logic [31:0] word;
    logic [1:0] resp;
    fz_epoch_t epoch_on;

    write_quiet(tb_reg(SERVO_ON_TB, 16'h08), 32'h000C_0403);
    write_quiet(tb_reg(SERVO_OFF_TB, 16'h08), 32'h000C_0402);
    write_quiet(REG_PPS_WINDOW, 32'h0);
    write_quiet(REG_PPS_IN_CTRL, 32'h0000_0401);
    wait_cycles(50);
    env.input_levels_on = 1;
    at = env.edge_count + 20;
    env.input_levels[at] = 3'b001;
    env.input_levels[at+200] = 3'b000;
    wait_cycles(600);

    read_reg(REG_INPUT_TS, word, resp);
    env.checks.check(word[31] === 1'b1 && word[1:0] === 2'd0, $sformatf("1PPS edge reported (%08h)", word));
    epoch_on = bus_at(followed).epoch[SERVO_ON_TB];
    env.checks.check(epoch_on == 1, $sformatf(
                     "time base %0d, servo enabled with a window of 4, changed phase once for the edge (epoch %0d)",
                     SERVO_ON_TB, epoch_on));
    void'(phase_clean(earlier_count, "1PPS edge for a time base with its servo disabled"));
    read_reg(REG_TB_STATUS, word, resp);
    env.checks.check(word[SERVO_OFF_TB] === 1'b0 && word[4+SERVO_OFF_TB] === 1'b0, $sformatf(
                     "TB_STATUS shows neither lock nor holdover for time base %0d (%08h)", SERVO_OFF_TB, word));
    expect_reg(global_counter(GCNT_EPOCH_DISCARD), 32'h0, "EPOCH_DISCARD");
  endtask

  task automatic run_test();
    harness_setup("tb_spec_rules");
    env.trace_words = 1;
    for (int t = 0; t < NUM_DOMAINS; t++) models[t] = new();
    run_edges(12);
    follow();

    phase_reset_values();
    phase_access_kinds();
    phase_widths();
    phase_commands();
    phase_inputs();
    phase_servo_disabled();
    // last, since Verilator stops at the first failed check and this phase holds the known issue
    phase_pps_disable();
    wait_cycles(100);

    env.checks.check(compared > 10_000 && time_mismatches == 0, $sformatf(
                     "time bus and o_pps compared with the models in %0d cycles (%0d time and %0d o_pps mismatches)",
                     compared, time_mismatches, pps_mismatches));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
