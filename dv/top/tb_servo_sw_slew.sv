module tb_servo_sw_slew;

  `include "fz_tb_harness.svh"
  `include "tb_servo_bench.svh"

  localparam int CONVERGE = 64;
  localparam int SETTLE = 48;
  localparam int SLEWS = 2;
  localparam int SLEW_NS[SLEWS] = '{2_500, -3_000};
  localparam longint ONE_NS = 64'sd1 << 17;

  // software slews in the cycle the time unit answers them, for the model's log. The phase change
  // shows one edge after the command, and the probe of the servo bench logs that edge as
  // probe_cycle + 1 when it is sampled here on the falling edge.
  logic signed [63:0] written_slew;
  bit slew_presented;
  longint unsigned slew_done_cycles[$];
  logic signed [63:0] slew_amounts[$];

  always @(negedge clk) begin
    if (env_running && servo_log != 0 && rst_n && env.first_release() != 0) begin
      if (slew_presented && dut.u_phc.o_phase_change[TB] === 1'b1) begin
        $fwrite(servo_log, "swslew %0d %0d %0d\n", probe_cycle + 1, TB, written_slew);
        slew_done_cycles.push_back(probe_cycle + 1);
        slew_amounts.push_back(written_slew);
      end
      slew_presented = dut.u_phc.i_sw_cmd.slew[TB] === 1'b1;
    end
  end

  // software slew through the shadow registers, between a Delay_Req and the Sync that follows
  task automatic software_slew(int slew_ns);
    logic signed [63:0] amount = longint'(slew_ns) <<< 32;
    run_exchanges(meas_seen.size() + 1, watchdog_edges - 1_000, next_sync_edge - SYNC_AFTER_REQUEST + 1_000);
    env.checks.note($sformatf("time error %0.1f ns, software slew of %0d ns", time_error_ns(env.edge_count), slew_ns));
    written_slew = amount;
    env.host.write(tb_reg(TB, 16'h64), amount[63:32]);
    env.host.write(tb_reg(TB, 16'h68), amount[31:0]);
    env.host.write(REG_TB_COMMAND, 32'(1 << (12 + TB)));
    run_until_idle(5_000);
  endtask

  // the guard that the Servo chapter's Slew guard section loads for each software slew, the
  // measurements that the model drops and the servo's next decision
  task automatic check_guards(string decisions_path, string guarded_path);
    int file;
    string line;
    int unparsed = 0;
    longint unsigned decision_cycle[$];
    string decision_kind[$];
    longint decision_theta[$];
    longint unsigned guarded_cycle[$];
    longint step_at = longint'(cfg.tb[TB].servo.step_threshold) * ONE_NS;
    longint slew_at = longint'(cfg.tb[TB].servo.slew_threshold) * ONE_NS;
    longint unsigned bound = longint'(cfg.tb[TB].slew_bound);
    int level = cfg.tb[TB].servo.interval_log2 < 8 ? 8 : int'(cfg.tb[TB].servo.interval_log2);

    file = $fopen(decisions_path, "r");
    env.checks.check(file != 0, {"model decisions in ", decisions_path});
    if (file == 0) return;
    while ($fgets(line, file) != 0) begin
      longint unsigned cycle;
      int tb;
      string kind;
      longint theta;
      int fresh;
      if ($sscanf(line, "decision %d %d %s %d %d", cycle, tb, kind, theta, fresh) != 5) unparsed++;
      else if (tb == TB) begin
        decision_cycle.push_back(cycle);
        decision_kind.push_back(kind);
        decision_theta.push_back(theta);
      end
    end
    $fclose(file);
    file = $fopen(guarded_path, "r");
    env.checks.check(file != 0, {"model guard drops in ", guarded_path});
    if (file == 0) return;
    while ($fgets(line, file) != 0) begin
      longint unsigned cycle;
      int tb;
      if ($sscanf(line, "guarded %d %d", cycle, tb) != 2) unparsed++;
      else if (tb == TB) guarded_cycle.push_back(cycle);
    end
    $fclose(file);
    env.checks.check(unparsed == 0, $sformatf("%0d model lines unparsed", unparsed));
    env.checks.check(slew_done_cycles.size() == SLEWS, $sformatf(
                     "%0d software slews answered, %0d written", slew_done_cycles.size(), SLEWS));

    foreach (slew_done_cycles[k]) begin
      longint unsigned done = slew_done_cycles[k];
      longint unsigned next = k + 1 < slew_done_cycles.size() ? slew_done_cycles[k+1] : '1;
      logic [63:0] magnitude = slew_amounts[k] < 0 ? -slew_amounts[k] : slew_amounts[k];
      longint unsigned guard = magnitude + (bound << (level + 1));
      // the guard is zero from cycle done + 1 + ceil(G / B), and a measurement handed over in cycle t
      // is checked in t + 1
      longint unsigned guard_end = done + 1 + (guard + bound - 1) / bound;
      int expected_drops = 0;
      int model_drops = 0;
      int outside = 0;
      int first = -1;
      int command = -1;
      int early_commands = 0;
      longint theta_magnitude;

      // the first decision after the guard, with a full sub-window again, and no command before it
      for (int i = 0; i < decision_cycle.size() && first < 0; i++)
      if (decision_cycle[i] + 1 >= guard_end && decision_cycle[i] < next && decision_kind[i] != "none" &&
          decision_kind[i] != "reject")
        first = i;
      foreach (commands_seen[i])
      if (commands_seen[i].tb == TB && command_edges[i] > done && command_edges[i] < next) begin
        if (first >= 0 && command_edges[i] > decision_cycle[first]) begin
          if (command < 0) command = i;
        end else early_commands++;
      end
      // drops up to that decision, after which the servo's own slew loads the guard again
      foreach (meas_edges[i]) if (meas_edges[i] >= done && meas_edges[i] + 1 < guard_end) expected_drops++;
      foreach (guarded_cycle[i])
      if (guarded_cycle[i] >= done && (first < 0 || guarded_cycle[i] <= decision_cycle[first])) begin
        if (guarded_cycle[i] + 1 < guard_end) model_drops++;
        else outside++;
      end
      env.checks.check(expected_drops > 0 && model_drops == expected_drops && outside == 0, $sformatf(
                       "software slew %0d answered in cycle %0d: guard of %0d ends in cycle %0d, %0d measurements checked in it, model drops %0d of them and %0d others",
                       k,
                       done,
                       guard,
                       guard_end,
                       expected_drops,
                       model_drops,
                       outside
                       ));
      env.checks.check(early_commands == 0, $sformatf(
                       "software slew %0d: %0d servo commands before the first decision after its guard", k,
                       early_commands));
      if (first < 0 || command < 0) begin
        env.checks.check(0, $sformatf("software slew %0d: no decision or no command after the guard", k));
        continue;
      end
      theta_magnitude = decision_theta[first] < 0 ? -decision_theta[first] : decision_theta[first];
      env.checks.check(
          decision_kind[first] == "slew" && theta_magnitude >= slew_at && theta_magnitude < step_at &&
              (decision_theta[first] > 0) == (SLEW_NS[k] > 0), $sformatf(
          "software slew %0d of %0d ns: model decides %s on %0d (2^-17 ns) at cycle %0d, a slew expected",
          k,
          SLEW_NS[k],
          decision_kind[first],
          decision_theta[first],
          decision_cycle[first]
          ));
      env.checks.check(
          commands_seen[command].slew && !commands_seen[command].step && !commands_seen[command].rate &&
              commands_seen[command].slew_value == -(decision_theta[first] <<< 15), $sformatf(
          "software slew %0d: servo command step %0d slew %0d rate %0d value %0d at cycle %0d, slew of %0d expected",
          k,
          commands_seen[command].step,
          commands_seen[command].slew,
          commands_seen[command].rate,
          commands_seen[command].slew_value,
          command_edges[command],
          -(decision_theta[first] <<< 15)
          ));
    end
  endtask

  task automatic run_test();
    string decisions_path;
    string guarded_path;
    servo_start("tb_servo_sw_slew");
    watchdog_edges = RESET_DRAIN_CYCLES + 64'(CONVERGE + SLEWS * (SETTLE + 20) + 40) * INTERVAL;
    run_exchanges(CONVERGE, watchdog_edges - 1_000);
    foreach (SLEW_NS[k]) begin
      software_slew(SLEW_NS[k]);
      run_exchanges(meas_seen.size() + SETTLE, watchdog_edges - 1_000);
    end
    run_edges(1_000);
    run_until_idle(20_000);
    check_sync_edges();
    decisions_path = {outdir, "/tb_servo_sw_slew_decisions.txt"};
    guarded_path = {outdir, "/tb_servo_sw_slew_guarded.txt"};
    servo_compare({" --decisions ", decisions_path, " --guarded ", guarded_path});
    check_guards(decisions_path, guarded_path);
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
