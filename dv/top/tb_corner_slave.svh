  // slave context of one port and time base fed in wire order from the monitors: RX frames by
  // their start on pcs_rx, own Delay_Req by their start on pcs_tx. Frames outside [first, last)
  // are ignored. Where epoch_marks is not empty, a timestamp's epoch is the number of marks before
  // its capture, so halves on either side of a burst of steps differ whatever the 2-bit epoch does.
  typedef struct {
    longint unsigned edge_number;
    bit tx;
    fz_xgmii_frame frame;
  } corner_event_t;

  function automatic fz_slave_model corner_predict(int port, int tb, fz_cfg_t settings, fz_port_id_t parent,
                                                   longint unsigned first, longint unsigned last,
                                                   const ref longint unsigned epoch_marks[$]);
    fz_slave_model slave = new();
    fz_rx_model rx = new();
    fz_tx_model tx = new();
    corner_event_t events[$];
    // the context was a slave while the frames passed, whatever the configuration says now
    settings.ctx[port][tb].role = ROLE_SLAVE;
    slave.parent = parent;
    slave.own = {settings.global_cfg.clock_id, 16'(port + 1)};
    slave.asymmetry = settings.port[port].asymmetry;
    slave.tb = fz_tb_t'(tb);
    foreach (env.rx_in_mon[port].frames[i]) begin
      corner_event_t item;
      item.edge_number = env.rx_in_mon[port].frames[i].start_cycle;
      item.tx = 0;
      item.frame = env.rx_in_mon[port].frames[i];
      if (item.edge_number >= first && item.edge_number < last) events.push_back(item);
    end
    foreach (env.pcs_tx_mon[port].frames[i]) begin
      corner_event_t item;
      item.edge_number = env.pcs_tx_mon[port].frames[i].start_cycle;
      item.tx = 1;
      item.frame = env.pcs_tx_mon[port].frames[i];
      if (item.edge_number >= first && item.edge_number < last) events.push_back(item);
    end
    events.sort(item) with (item.edge_number);

    foreach (events[i]) begin
      fz_bytes_t data = events[i].frame.data;
      fz_bytes_t body = data;
      fz_parsed parsed;
      fz_epoch_t epoch;
      int marks = 0;
      repeat (4) void'(body.pop_back());
      parsed = parse_frame(body);
      if (!parsed.is_ptp || !fcs_ok(data) || parsed.ptp.domain != settings.tb[tb].domain) continue;
      foreach (epoch_marks[m]) if (epoch_marks[m] < events[i].edge_number) marks++;
      if (events[i].tx) begin
        fz_drain_t drain = '0;
        fz_tx_result request;
        if (parsed.ptp.msg_type != 4'h1) continue;
        request = tx.predict(port, data, 0, settings, events[i].frame.capture, drain);
        epoch = epoch_marks.size() != 0 ? fz_epoch_t'(marks) : request.entry.epoch;
        slave.on_launch(parsed.ptp.sequence_id);
        slave.on_t3(parsed.ptp.sequence_id, request.insert, request.entry.ts, epoch);
      end else begin
        case (parsed.ptp.msg_type)
          4'h0: begin
            fz_rx_result sync = rx.predict(port, data, 0, settings, events[i].frame.capture, 0);
            fz_ts_entry_t entry = sync.entry;
            if (epoch_marks.size() != 0) entry.epoch = fz_epoch_t'(marks);
            slave.on_sync(parsed.ptp, sync.insert, entry);
          end
          4'h8: slave.on_follow_up(parsed.ptp);
          4'h9: slave.on_delay_resp(parsed.ptp);
          default: ;
        endcase
      end
    end
    return slave;
  endfunction
