module tb_cov_irq;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int PORT = 1;
  localparam logic [7:0] DOMAIN = 8'd30;
  localparam int FILTER = 2;
  localparam int IRQ_SW_TS = 1;
  localparam int IRQ_INPUT_TS = 2;

  fz_cfg_t cfg;
  fz_config_writer writer;

  task automatic read_one(logic [15:0] addr, output logic [31:0] value);
    int first = env.host.done.size();
    env.host.read(addr);
    run_until_idle(2_000);
    value = env.host.done[first].rdata;
    env.checks.check(env.host.done[first].resp === 2'b00, $sformatf("read of %04h answered OKAY", addr));
  endtask

  // a level bit stays set while its record is held, every word below the last read, and clears on a
  // write of one once the last word is read
  task automatic clear_level_bit(int bit_index, logic [15:0] first_word, logic [15:0] last_word, string what);
    logic [31:0] status;
    logic [31:0] word;
    read_one(REG_IRQ_STATUS, status);
    env.checks.check(status[bit_index] === 1'b1, $sformatf("%s interrupt raised (%08h)", what, status));
    for (logic [15:0] address = first_word; address < last_word; address += 4) read_one(address, word);
    env.host.write(REG_IRQ_STATUS, 32'(1) << bit_index);
    run_until_idle(1_000);
    read_one(REG_IRQ_STATUS, status);
    env.checks.check(status[bit_index] === 1'b1, $sformatf("%s interrupt holds while its record is held", what));
    read_one(last_word, word);
    env.host.write(REG_IRQ_STATUS, 32'(1) << bit_index);
    run_until_idle(1_000);
    read_one(REG_IRQ_STATUS, status);
    env.checks.check(status[bit_index] === 1'b0, $sformatf("%s interrupt cleared once the record is read (%08h)", what,
                                                         status));
  endtask

  task automatic pulse(int source, int width);
    longint unsigned at = env.edge_count + 10;
    env.input_levels[at] = 3'(1 << source);
    env.input_levels[at+width] = 3'b000;
    run_edges(width + 40);
  endtask

  task automatic run_test();
    fz_frame frame = new();
    fz_xgmii_frame word_frame = new();
    logic [31:0] word;

    harness_setup("tb_cov_irq");
    writer = new(env.host);
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.tb[0].map_valid = 1;
    cfg.tb[0].domain = DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].enable = 1;
    cfg.port[PORT].sw_timestamps = 1;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    env.host.write(REG_PPS_IN_CTRL, {16'd0, 8'(FILTER), 5'd0, 2'b11, 1'b0});
    run_until_idle(40_000);

    // a transit Sync leaving a port with software timestamps gives a software timestamp record
    frame.ptp = new(4'h0);
    frame.ptp.domain = DOMAIN;
    frame.ptp.clock_id = 64'h0011_22FF_FE33_4400;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'd77;
    word_frame.data = frame.build_with_fcs();
    env.tx_gen[PORT].push(word_frame);
    run_until_idle(2_000);
    run_edges(100);
    read_one(REG_SW_TS, word);
    env.checks.check(word[31] === 1'b1 && word[15:0] == 16'd77 && word[30:28] == 3'(PORT), $sformatf(
                     "software timestamp record of Sync 77 on port %0d held (%08h)", PORT, word));
    clear_level_bit(IRQ_SW_TS, REG_SW_TS, sw_ts_reg(SW_TS_LAST), "SW_TS");

    // one edge on each event input
    env.input_levels_on = 1;
    for (int source = 1; source <= 2; source++) begin
      pulse(source, FILTER + 4);
      read_one(REG_INPUT_TS, word);
      env.checks.check(word[31] === 1'b1 && word[1:0] == 2'(source), $sformatf(
                       "input record of source %0d held (%08h)", source, word));
      clear_level_bit(IRQ_INPUT_TS, REG_INPUT_TS, input_ts_reg(INPUT_TS_LAST), $sformatf("INPUT_TS of source %0d", source));
    end

    // a reset while a register access is outstanding, and an access after it
    for (int i = 0; i < 8; i++) env.host.read(REG_ID);
    while (!env.host.busy_op) run_edges(1);
    env.host.queue.delete();
    env.assert_reset(8);
    run_edges(40);
    read_one(REG_ID, word);
    env.checks.check(word === 32'h465A_0100, $sformatf("ID reads %08h after a reset that cut an access", word));

    for (int p = 0; p < NUM_PORTS; p++)
    foreach (env.pcs_tx_mon[p].frames[i])
    if (!fcs_ok(env.pcs_tx_mon[p].frames[i].data))
      env.mark_bad_xgmii(env.pcs_tx_mon[p].frames[i].tag, "FCS spoiled in the post-reset drain window");
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
