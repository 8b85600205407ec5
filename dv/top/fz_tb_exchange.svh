  // The including test declares cfg, rx_model, tx_model, the partner master and the queue
  // expected_meas ahead of this file.

  // master answers to the Delay_Req that left the slave port since the last look
  function automatic void answer_requests(int port, ref int tx_seen,
                                          ref fz_xgmii_frame answered[$]);
    while (tx_seen < env.pcs_tx_mon[port].frames.size()) begin
      fz_xgmii_frame request = env.pcs_tx_mon[port].frames[tx_seen];
      tx_seen++;
      if (master.answer(env.rx_gen[port], request.data, request.start_cycle))
        answered.push_back(request);
    end
  endfunction

  // exchange k pairs the k-th Sync with the k-th Delay_Req and its response, for every k where all
  // three were seen; the model's measurements are appended to expected_meas and their number returned
  function automatic int expect_exchanges(int port, int tb, const ref fz_xgmii_frame syncs_rx[$],
                                          const ref fz_xgmii_frame requests_tx[$],
                                          const ref fz_xgmii_frame responses_rx[$],
                                          input string what);
    int k = 0;
    for (; k < requests_tx.size() && k < responses_rx.size() && k < syncs_rx.size(); k++) begin
      fz_exchange exchange = new();
      fz_bytes_t sync_data = syncs_rx[k].data;
      fz_bytes_t request_data = requests_tx[k].data;
      fz_drain_t drain = '0;
      fz_rx_result sync_rx = rx_model.predict(port, sync_data, 0, cfg, syncs_rx[k].capture, 0);
      fz_tx_result request_tx = tx_model.predict(
          port, request_data, 0, cfg, requests_tx[k].capture, drain
      );
      fz_ptp_msg precise =
          master.two_step ? master.sent_follow_ups[k].ptp : master.sent_syncs[k].ptp;
      fz_ptp_msg response = master.sent_delay_resps[k].ptp;
      env.checks.check(sync_rx.insert && request_tx.insert, $sformatf(
                       "%s, exchange %0d: t2 and t3 inserted", what, k));
      exchange.t1 = body_time(precise);
      exchange.t2 = sync_rx.entry.ts;
      exchange.t3 = request_tx.entry.ts;
      exchange.t4 = body_time(response);
      exchange.c_sync = master.sent_syncs[k].ptp.correction;
      exchange.c_follow_up = master.two_step ? master.sent_follow_ups[k].ptp.correction : 0;
      exchange.c_delay_resp = response.correction;
      exchange.asymmetry = cfg.port[port].asymmetry;
      exchange.epoch = sync_rx.entry.epoch;
      exchange.tb = fz_tb_t'(tb);
      expected_meas.push_back(exchange.e2e());
    end
    return k;
  endfunction
