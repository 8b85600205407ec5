module tb_cov_store;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int TB_MASTER = 0;
  localparam int TB_SLAVE = 1;
  localparam logic [7:0] DOMAINS[2] = '{8'd10, 8'd11};
  localparam int FULL_PORT = 2;
  localparam int PAIR_PORT = 5;
  localparam int BANK_DEPTH = 64;
  localparam int EXTRA = 6;
  localparam int PAIRS = 5;
  localparam int INTERVAL = 3000;

  fz_cfg_t cfg;
  fz_config_writer writer;
  int sequence_next;

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    for (int t = 0; t < 2; t++) begin
      cfg.tb[t].map_valid = 1;
      cfg.tb[t].domain = DOMAINS[t];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(0, 1 << 20));
      // masters that never launch a Sync keep every Delay_Req timestamp until it ages
      cfg.ctx[p][TB_MASTER].role = ROLE_MASTER;
      cfg.ctx[p][TB_MASTER].sync_phase = 32'h7FFF_FFFF;
    end
    cfg.ctx[PAIR_PORT][TB_SLAVE].role = ROLE_SLAVE;
    cfg.ctx[PAIR_PORT][TB_SLAVE].sync_interval = INTERVAL;
    cfg.ctx[PAIR_PORT][TB_SLAVE].delay_req_interval = INTERVAL;
    cfg.ctx[PAIR_PORT][TB_SLAVE].sync_phase = 1_000;
    cfg.ctx[PAIR_PORT][TB_SLAVE].parent = {64'h0011_22FF_FE33_4400, 16'd1};
  endfunction

  // a Delay_Req from a link partner, untagged over Ethernet as the port template makes the block's own
  function automatic fz_xgmii_frame delay_req(int port);
    fz_frame frame = new();
    fz_xgmii_frame word_frame = new();
    frame.enc = ENC_L2;
    frame.src_mac = {16'h0200, 16'(port), 16'h0099};
    frame.ptp = new(4'h1);
    frame.ptp.domain = DOMAINS[TB_MASTER];
    frame.ptp.clock_id = 64'h0011_22FF_FE77_8800 | port;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(sequence_next++);
    word_frame.data = frame.build_with_fcs();
    return word_frame;
  endfunction

  task automatic read_registers(input logic [15:0] addresses[$], output logic [31:0] values[$]);
    int first = env.host.done.size();
    foreach (addresses[i]) env.host.read(addresses[i]);
    run_until_idle(10_000);
    values.delete();
    for (int i = first; i < env.host.done.size(); i++) begin
      env.checks.check(env.host.done[i].resp === 2'b00, $sformatf("read of %04h answered OKAY",
                                                                   env.host.done[i].op.addr));
      values.push_back(env.host.done[i].rdata);
    end
  endtask

  task automatic run_test();
    logic [15:0] addresses[$];
    logic [31:0] values[$];
    int generated_done = 0;
    int pairs_sent = 0;
    int pairs_aligned = 0;
    longint unsigned rx_terms[$];
    longint unsigned tx_terms[$];

    harness_setup("tb_cov_store");
    writer = new(env.host);
    setup_config();
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);

    // one bank past full: every insert beyond its depth is refused and counted
    for (int i = 0; i < BANK_DEPTH + EXTRA; i++) env.rx_gen[FULL_PORT].push(delay_req(FULL_PORT));
    run_until_idle(100_000);
    run_edges(200);
    addresses = {store_occupancy(FULL_PORT), port_counter(FULL_PORT, CNT_TS_OVERFLOW),
                     port_counter(FULL_PORT, CNT_TS_DUPLICATE), REG_IRQ_STATUS};
    read_registers(addresses, values);
    env.checks.check(values[0] == BANK_DEPTH, $sformatf("full bank reads %0d entries", values[0]));
    env.checks.check(values[1] == EXTRA, $sformatf("TS_OVERFLOW reads %0d, %0d refused", values[1], EXTRA));
    env.checks.check(values[2] == 0, $sformatf("TS_DUPLICATE reads %0d", values[2]));
    env.checks.check(values[3][4] === 1'b1, "TS_OVERFLOW interrupt raised");
    env.host.write(REG_IRQ_STATUS, 32'h0000_0010);
    run_until_idle(1_000);
    addresses = {REG_IRQ_STATUS};
    read_registers(addresses, values);
    env.checks.check(values[0][4] === 1'b0, "TS_OVERFLOW interrupt cleared by a write of one");

    // a port disable frees every stored entry without a count
    cfg.port[FULL_PORT].enable = 0;
    writer.port(FULL_PORT, cfg.port[FULL_PORT]);
    run_until_idle(5_000);
    addresses = {store_occupancy(FULL_PORT), port_counter(FULL_PORT, CNT_TS_AGED)};
    read_registers(addresses, values);
    env.checks.check(values[0] == 0, $sformatf("bank of the disabled port reads %0d entries", values[0]));
    env.checks.check(values[1] == 0, $sformatf("TS_AGED reads %0d after the disable", values[1]));

    // the slave's own Delay_Req leaves one cycle after a partner's Delay_Req arrives, so that the
    // RX insert and the TX insert of one bank meet in a cycle; the offset is swept around that
    while (pairs_sent < PAIRS) begin
      run_edges(1);
      while (generated_done < env.cpu_out.frames.size()) begin
        fz_stream_frame generated = env.cpu_out.frames[generated_done];
        fz_xgmii_frame own = new();
        fz_xgmii_frame partner;
        generated_done++;
        if (generated.port != PAIR_PORT) continue;
        own.data = generated.data;
        append_fcs(own.data);
        own.not_before = env.edge_count + 40;
        partner = delay_req(PAIR_PORT);
        partner.not_before = own.not_before - 1 + (pairs_sent - PAIRS / 2);
        env.tx_gen[PAIR_PORT].push(own);
        env.rx_gen[PAIR_PORT].push(partner);
        pairs_sent++;
      end
      if (env.edge_count > 400_000) break;
    end
    run_until_idle(50_000);
    run_edges(200);
    foreach (env.rx_in_mon[PAIR_PORT].frames[i]) rx_terms.push_back(env.rx_in_mon[PAIR_PORT].frames[i].term_cycle);
    foreach (env.tx_in_mon[PAIR_PORT].frames[i]) tx_terms.push_back(env.tx_in_mon[PAIR_PORT].frames[i].term_cycle);
    foreach (rx_terms[i]) foreach (tx_terms[j]) if (rx_terms[i] + 4 == tx_terms[j] + 3) pairs_aligned++;
    env.checks.check(pairs_sent == PAIRS && pairs_aligned > 0, $sformatf(
                     "%0d pairs sent, %0d with the RX and TX inserts in one cycle", pairs_sent, pairs_aligned));
    addresses = {store_occupancy(PAIR_PORT), port_counter(PAIR_PORT, CNT_TS_OVERFLOW),
                     port_counter(PAIR_PORT, CNT_TS_DUPLICATE)};
    read_registers(addresses, values);
    env.checks.check(values[0] == PAIRS, $sformatf("bank %0d keeps the %0d partner Delay_Req entries (%0d read)",
                                                   PAIR_PORT, PAIRS, values[0]));
    env.checks.check(values[1] == 0 && values[2] == 0, $sformatf(
                     "no insert of bank %0d refused (overflow %0d, duplicate %0d)", PAIR_PORT, values[1], values[2]));

    for (int p = 0; p < NUM_PORTS; p++)
    foreach (env.pcs_tx_mon[p].frames[i])
    if (!fcs_ok(env.pcs_tx_mon[p].frames[i].data))
      env.mark_bad_xgmii(env.pcs_tx_mon[p].frames[i].tag, "FCS spoiled in the post-reset drain window");
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
