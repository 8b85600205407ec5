  // The including test declares cfg, writer and the requester models (requesters) ahead of this
  // file, and includes fz_tb_tasks.svh before it.

  // requesters off on every port, then every counter read
  task automatic stop_requesters_and_read_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].peer_enable = 0;
      writer.port(p, cfg.port[p]);
      requesters[p].disable_port();
    end
    run_until_idle(20_000);
    read_all_counters(100_000);
  endtask

  // peer-delay discard counters of a port against its requester model, the model's counts returned
  function automatic void check_peer_discards(int port, output int model_counts[8]);
    model_counts = '{
        requesters[port].resp_lost,
        requesters[port].resp_late,
        requesters[port].resp_duplicate,
        requesters[port].fu_lost,
        requesters[port].fu_late,
        requesters[port].fu_duplicate,
        requesters[port].foreign,
        requesters[port].body_discards
    };
    for (int k = 0; k < 8; k++) begin
      env.checks.check(counter_value(port, CNT_PDELAY_RESP_LOST + k) == 32'(model_counts[k]),
                       $sformatf(
                       "port %0d counter %0d reads %0d, model %0d",
                       port,
                       CNT_PDELAY_RESP_LOST + k,
                       counter_value(
                           port, CNT_PDELAY_RESP_LOST + k
                       ),
                       model_counts[k]
                       ));
    end
  endfunction
