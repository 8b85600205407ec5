  // one interrupt source through IRQ_STATUS, IRQ_ENABLE, IRQ_PENDING and o_irq: it must be set,
  // leave o_irq low while masked, drive it once enabled, and clear on a write of one unless its
  // level still holds
  task automatic irq_cycle(int bit_index, bit level_holds, string what);
    int first = env.host.done.size();
    logic [31:0] status;
    logic [31:0] pending;
    logic [31:0] after;
    env.host.write(16'h0014, 32'd0);
    env.host.read(16'h0010, 0);
    run_until_idle(5_000);
    run_edges(3);
    status = env.host.done[first+1].rdata;
    env.checks.check(status[bit_index] === 1'b1, $sformatf("%s: IRQ_STATUS bit %0d set (0x%08h)", what, bit_index,
                                                           status));
    env.checks.check(irq === 1'b0, $sformatf("%s: o_irq low while masked", what));
    first = env.host.done.size();
    env.host.write(16'h0014, 32'(1) << bit_index);
    run_until_idle(5_000);
    run_edges(3);
    env.checks.check(irq === 1'b1, $sformatf("%s: o_irq high once bit %0d is enabled", what, bit_index));
    env.host.read(16'h0018, 0);
    run_until_idle(5_000);
    pending = env.host.done[first+1].rdata;
    env.checks.check(pending === 32'(1) << bit_index, $sformatf("%s: IRQ_PENDING reads 0x%08h", what, pending));
    first = env.host.done.size();
    env.host.write(16'h0014, 32'd0);
    env.host.write(16'h0010, 32'(1) << bit_index);
    env.host.read(16'h0010, 0);
    run_until_idle(5_000);
    run_edges(3);
    after = env.host.done[first+2].rdata;
    env.checks.check(irq === 1'b0, $sformatf("%s: o_irq low once masked again", what));
    env.checks.check(after[bit_index] === level_holds, $sformatf(
                     "%s: bit %0d after a write of one reads %0d, %0d expected", what, bit_index, after[bit_index],
                     level_holds));
  endtask
