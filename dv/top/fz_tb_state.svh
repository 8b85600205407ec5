  // state that the registers show, read after fz_tb_harness.svh by tests that send malformed frames

  localparam int STATE_PORT_COUNTERS = fz_regmap_pkg::PORT_COUNTERS;
  localparam int STATE_GLOBAL_COUNTERS = 11;

  int malformed_checked;

  // measurements handed to the servo, the only part of a context's state that a testbench sees
  bit malformed_window;
  int malformed_measurements;

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk)
    if (malformed_window && dut.u_servo.i_meas_valid === 1'b1 && dut.u_servo.o_meas_ready === 1'b1)
      malformed_measurements++;
`endif

  // every counter of every port, the global counters, and the status registers
  function automatic void state_addresses(ref logic [15:0] addresses[$]);
    addresses.delete();
    for (int p = 0; p < NUM_PORTS; p++)
    for (int k = 0; k < STATE_PORT_COUNTERS; k++) addresses.push_back(fz_regmap_pkg::port_counter(p, k));
    for (int k = 0; k < STATE_GLOBAL_COUNTERS; k++) addresses.push_back(fz_regmap_pkg::global_counter(k));
    addresses.push_back(fz_regmap_pkg::REG_DRAIN_STATUS);
    addresses.push_back(fz_regmap_pkg::REG_IRQ_STATUS);
    addresses.push_back(fz_regmap_pkg::REG_TB_STATUS);
    addresses.push_back(fz_regmap_pkg::REG_SWQ_STATUS);
    for (int p = 0; p < NUM_PORTS; p++) addresses.push_back(fz_regmap_pkg::store_occupancy(p));
  endfunction

  // every register of the list must answer OKAY, so an unmapped one cannot pass as unchanged
  task automatic read_state(ref logic [15:0] addresses[$], ref logic [31:0] values[$]);
    int first = env.host.done.size();
    int refused = 0;
    foreach (addresses[i]) env.host.read(addresses[i]);
    run_until_idle(20 * addresses.size() + 1000);
    values.delete();
    for (int i = first; i < env.host.done.size(); i++) begin
      values.push_back(env.host.done[i].rdata);
      if (env.host.done[i].resp !== 2'b00) begin
        if (refused < 4)
          env.checks.check(0, $sformatf(
                           "state read of register %04h answered %0d", env.host.done[i].op.addr, env.host.done[i].resp));
        refused++;
      end
    end
    env.checks.check(refused == 0, $sformatf("state read: %0d of %0d registers answered OKAY", values.size() - refused,
                                             values.size()));
  endtask

  // sends one malformed frame on the receive side of a port, alone, and checks that it changes
  // nothing the registers show but its own drop counter, which gains exactly one, leaves every
  // bank's occupancy as it was and hands no measurement to the servo; the drop reason is the
  // model's, from the frame as the input monitor saw it
  task automatic check_malformed(int port, fz_xgmii_frame frame);
    logic [15:0] addresses[$];
    logic [31:0] state_before[$];
    logic [31:0] state_after[$];
    logic [15:0] counter;
    int drop_counter;
    int changed = 0;
    fz_model_pkg::fz_rx_model parser = new();
    fz_model_pkg::fz_rx_result result;
    fz_xgmii_frame sent;
    fz_bytes_t data;
    fz_cfg_t cfg;
    state_addresses(addresses);
    run_until_idle(100_000);
    read_state(addresses, state_before);
    malformed_measurements = 0;
    malformed_window = 1;
    env.rx_gen[port].push(frame);
    run_until_idle(10_000);
    run_edges(SHIM_LATENCY + 64);
    read_state(addresses, state_after);
    malformed_window = 0;

    sent = env.rx_in_mon[port].frames[env.rx_in_mon[port].frames.size()-1];
    data = sent.data;
    if (sent.error_index >= 0) while (data.size() > sent.error_index) void'(data.pop_back());
    cfg = env.config_at(sent.start_cycle);
    result = parser.parse(data, sent.error_char, cfg);
    drop_counter = int'(result.drop);
    counter = fz_regmap_pkg::port_counter(port, drop_counter);
    if (env.mac_rx_mon[port].frames.size() != 0) begin
      fz_xgmii_frame seen = env.mac_rx_mon[port].frames[env.mac_rx_mon[port].frames.size()-1];
      if (seen.start_cycle == sent.start_cycle + SHIM_LATENCY && !seen.error_char)
        env.mark_bad_xgmii(seen.tag, "malformed frame sent alone");
    end
    env.checks.check(result.is_ptp && result.drop != DROP_NONE, $sformatf(
                     "frame sent as malformed on port %0d is malformed (%s)", port, result.describe()));
    env.checks.check(state_before.size() == addresses.size() && state_after.size() == addresses.size(), $sformatf(
                     "state read: %0d and %0d of %0d registers", state_before.size(), state_after.size(), addresses.size()));
    foreach (addresses[i]) begin
      logic [31:0] expected;
      if (i >= state_before.size() || i >= state_after.size()) break;
      expected = state_before[i] + (addresses[i] == counter ? 32'd1 : 32'd0);
      if (state_after[i] !== expected) begin
        changed++;
        env.checks.check(0, $sformatf(
                         "malformed frame on port %0d (drop counter %0d): register %04h went from %08h to %08h, expected %08h",
                         port,
                         drop_counter,
                         addresses[i],
                         state_before[i],
                         state_after[i],
                         expected
                         ));
      end
    end
    env.checks.check(malformed_measurements == 0, $sformatf(
                     "malformed frame on port %0d: %0d measurements reached the servo", port, malformed_measurements));
    env.checks.check(changed == 0, $sformatf(
                     "malformed frame on port %0d changed only its drop counter %0d", port, drop_counter));
    malformed_checked++;
  endtask

  // STORE_OCCUPANCY of every bank against the number of entries the test expects stored
  task automatic check_occupancy(int expected[], string where);
    int first = env.host.done.size();
    int matched = 0;
    for (int p = 0; p < NUM_PORTS; p++) env.host.read(fz_regmap_pkg::store_occupancy(p));
    run_until_idle(20 * NUM_PORTS + 1000);
    for (int p = 0; p < NUM_PORTS; p++) begin
      fz_axil_done_t done;
      if (first + p >= env.host.done.size()) break;
      done = env.host.done[first+p];
      if (done.resp === 2'b00 && done.rdata === 32'(expected[p])) matched++;
      else
        env.checks.check(0, $sformatf(
                         "%s: STORE_OCCUPANCY of port %0d reads %0d (response %0d), %0d entries expected",
                         where,
                         p,
                         done.rdata,
                         done.resp,
                         expected[p]
                         ));
    end
    env.checks.check(matched == NUM_PORTS, $sformatf(
                     "%s: STORE_OCCUPANCY of %0d of %0d ports as expected", where, matched, NUM_PORTS));
  endtask
