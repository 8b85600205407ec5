`ifndef SWTX_TOP
`define SWTX_TOP tb_swtx
`endif

module `SWTX_TOP;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;

  localparam int TB = 0;
  localparam logic [7:0] DOMAIN = 8'd70;
  // Syncs close enough that the second and third classes keep the generator busy
  localparam int SYNC_INTERVAL = 300;
  localparam int SOFTWARE_FRAMES = 14;
  localparam int OTHER_CLASS_LIMIT = 64;
  localparam int TAKEN_AHEAD = 3;
  localparam logic [15:0] REG_SWTX_SEND = 16'h0100;
  localparam logic [15:0] REG_SWTX_STATUS = 16'h0104;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_config_writer writer;

  typedef struct {
    fz_bytes_t data;
    int port;
    longint unsigned taken_edge;
  } software_t;

  software_t requests[$];

  `include "fz_tb_tasks.svh"

  function automatic fz_bytes_t software_frame(int index, int length);
    fz_bytes_t data;
    push_be(data, 48'h0200_0000_00EE, 6);
    push_be(data, 48'(48'h0200_0000_3300 + index), 6);
    push_be(data, 16'h88B5, 2);
    while (data.size() < length) data.push_back(8'($urandom));
    return data;
  endfunction

  // one software frame through a free buffer; a new request is written only once the last one is taken
  task automatic send_software(int index, bit wait_taken = 1);
    int buffer = index % 2;
    int length = $urandom_range(60, 512);
    int port = $urandom_range(NUM_PORTS - 1);
    fz_bytes_t data = software_frame(index, length);
    logic [31:0] value;
    software_t request;
    do begin
      read_register(REG_SWTX_STATUS, value);
      if (value[buffer]) run_edges(50);
    end while (value[buffer] && env.edge_count < watchdog_edges - 10_000);
    for (int k = 0; k < (length + 3) / 4; k++) begin
      logic [31:0] word = 0;
      for (int b = 0; b < 4; b++) if (4 * k + b < length) word[8*b+:8] = data[4*k+b];
      env.host.write(16'(16'h8000 + 16'h200 * buffer + 4 * k), word);
    end
    begin
      int first = env.host.done.size();
      env.host.write(REG_SWTX_SEND, {13'd0, 3'(port), 3'd0, 1'(buffer), 2'd0, 10'(length)});
      run_until_idle(5_000);
      env.checks.check(env.host.done[first].resp == 2'b00, $sformatf(
                       "software request %0d accepted", index));
      request.data = data;
      request.port = port;
      request.taken_edge = env.host.done[first].cycle;
      requests.push_back(request);
    end
    if (wait_taken)
      do begin
        read_register(REG_SWTX_SEND, value);
        if (value[31]) run_edges(20);
      end while (value[31] && env.edge_count < watchdog_edges - 10_000);
  endtask

  task automatic run_test();
    int software_seen = 0;
    int syncs = 0;
    int follow_ups = 0;
    int unknown = 0;
    int follow_ups_matched = 0;
    int longest_wait = 0;
    int late_syncs = 0;
    longint unsigned disable_edge;
    longint unsigned release_edge = 0;
    int total_software = SOFTWARE_FRAMES;
    bit used[int];
`ifdef SWTX_ORDER
    harness_setup("tb_swtx_order");
`else
    harness_setup("tb_swtx");
`endif
    watchdog_edges = RESET_DRAIN_CYCLES + 400_000;
    tx_model = new();
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB].map_valid = 1;
    cfg.tb[TB].domain = DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].tx_latency = 32'($urandom_range(0, 1 << 20));
      cfg.port[p].template_hdr.encap = fz_encap_e'(1 + p % 3);
      cfg.port[p].template_hdr.vlans = 2'(p % 3);
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 + 48'(p);
      cfg.ctx[p][TB].two_step = 1;
      cfg.ctx[p][TB].sync_interval = SYNC_INTERVAL;
      cfg.ctx[p][TB].sync_phase = 100 * p;
    end
    writer = new(env.host);
    env.use_switch = 1;
    env.cpu_out.ready_percent = 60;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    wait_reset_drain();
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.ctx[p][TB].role = ROLE_MASTER;
      env.host.write(ctx_reg(p, TB, 16'h00), ROLE_MASTER);
    end
    run_until_idle(5_000);

    // software frames among the masters' Syncs and Follow_Ups
    for (int k = 0; k < SOFTWARE_FRAMES; k++) begin
      send_software(k);
      run_edges($urandom_range(0, 1_500));
    end
    run_edges(4_000);

`ifdef SWTX_ORDER
    // strict priority: the stream is held until the generator has taken three frames and Syncs
    // wait, then a software request is written. It can be taken only once no frame is taken and
    // unsent, and while a Sync is offered the Sync goes first.
    env.cpu_out.ready_percent = 0;
    run_edges(3 * SYNC_INTERVAL);
    send_software(SOFTWARE_FRAMES, 0);
    total_software++;
    run_edges(3 * SYNC_INTERVAL);
    release_edge = env.edge_count;
    env.cpu_out.ready_percent = 100;
    run_edges(4_000);
`endif
    disable_edge = env.edge_count;
    for (int p = 0; p < NUM_PORTS; p++) env.host.write(ctx_reg(p, TB, 16'h00), ROLE_DISABLED);
    run_until_idle(5_000);
    run_edges(3_000);
    env.checks.check(env.cpu_out.errors == 0, $sformatf(
                     "%0d sparse beats on the generated stream", env.cpu_out.errors));

    // every generated frame: a Sync equal to the model's, a Follow_Up with its Sync's egress time,
    // or the next software frame exactly as written, to its port
    foreach (env.cpu_out.frames[j]) begin
      fz_stream_frame frame = env.cpu_out.frames[j];
      fz_bytes_t body = frame.data;
      fz_parsed parsed = parse_frame(body);
      if (!parsed.is_ptp) begin
        if (software_seen < requests.size()) begin
          software_t request = requests[software_seen];
          int others = 0;
          env.checks.check(
              frame.data == request.data && frame.port == request.port, $sformatf(
              "software frame %0d leaves as written, to port %0d", software_seen, request.port));
          // other classes may pass a waiting request at most 64 times, Follow_Ups aside
          foreach (env.cpu_out.frames[i]) begin
            fz_bytes_t other_body = env.cpu_out.frames[i].data;
            fz_parsed  other = parse_frame(other_body);
            if (other.is_ptp && other.ptp.msg_type != 4'h8 && env.cpu_out.frames[i].first_cycle > request.taken_edge &&
                env.cpu_out.frames[i].first_cycle < frame.first_cycle)
              others++;
          end
          if (others > longest_wait) longest_wait = others;
          env.checks.check(
              others <= OTHER_CLASS_LIMIT + TAKEN_AHEAD, $sformatf(
              "software frame %0d waited behind %0d frames of other classes", software_seen, others
              ));
        end else begin
          unknown++;
        end
        software_seen++;
      end else if (parsed.ptp.msg_type == 4'h0) begin
        fz_gen_desc_t desc = '0;
        desc.kind = GEN_SYNC;
        desc.port = fz_port_t'(frame.port);
        desc.tb = fz_tb_t'(TB);
        desc.sequence_id = parsed.ptp.sequence_id;
        desc.two_step = 1;
        desc.log_interval = cfg.ctx[frame.port][TB].log_sync_interval;
        syncs++;
        env.checks.check(frame.data == gen_frame(cfg, desc), $sformatf(
                         "port %0d Sync %0d equals the model", frame.port, desc.sequence_id));
      end else if (parsed.ptp.msg_type == 4'h8) begin
        follow_ups++;
      end else begin
        unknown++;
      end
    end

    // Follow_Ups against the Syncs on the wire
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.pcs_tx_mon[p].frames[i]) begin
        fz_xgmii_frame sync = env.pcs_tx_mon[p].frames[i];
        fz_drain_t drain = '0;
        fz_tx_result predicted = tx_model.predict(p, sync.data, 0, cfg, sync.capture, drain);
        fz_gen_desc_t desc = '0;
        fz_bytes_t expected;
        bit found = 0;
        if (!predicted.parsed.is_ptp || predicted.parsed.ptp.msg_type != 4'h0) continue;
        desc = follow_up_desc(p, TB, predicted);
        expected = gen_frame(cfg, desc);
        foreach (env.cpu_out.frames[j])
        if (!used.exists(
                j
            ) && env.cpu_out.frames[j].port == p && env.cpu_out.frames[j].data == expected) begin
          used[j] = 1;
          found   = 1;
          break;
        end
        // a Sync that leaves once its context is disabled is no longer the port's own, so it may have none
        if (sync.start_cycle + 100 > disable_edge) late_syncs++;
        else
          env.checks.check(found, $sformatf(
                           "port %0d Sync %0d has its Follow_Up", p, desc.sequence_id));
        if (found) follow_ups_matched++;
      end

    env.checks.check(software_seen == total_software && requests.size() == total_software,
                     $sformatf(
                     "%0d software frames left, %0d requested", software_seen, requests.size()));
`ifdef SWTX_ORDER
    // after the release three frames leave that were taken while the stream was held, and at least
    // one waiting Sync leaves ahead of the software frame
    begin
      int after_release = 0;
      int syncs_ahead = 0;
      int position = -1;
      foreach (env.cpu_out.frames[j]) begin
        fz_bytes_t body = env.cpu_out.frames[j].data;
        fz_parsed  parsed = parse_frame(body);
        if (env.cpu_out.frames[j].first_cycle <= release_edge) continue;
        if (env.cpu_out.frames[j].data == requests[SOFTWARE_FRAMES].data) begin
          position = after_release;
          break;
        end
        if (parsed.is_ptp && parsed.ptp.msg_type == 4'h0) syncs_ahead++;
        after_release++;
      end
      env.checks.check(position >= 4 && syncs_ahead >= 1, $sformatf(
                       "software frame held at the release leaves after %0d frames (%0d Syncs), 4 and 1 at least",
                       position,
                       syncs_ahead
                       ));
      env.checks.note(
          $sformatf(
          "held software frame left after %0d frames, %0d of them Syncs", position, syncs_ahead));
    end
`endif
    env.checks.check(follow_ups == follow_ups_matched && syncs >= NUM_PORTS, $sformatf(
                     "%0d Syncs, %0d Follow_Ups, %0d matched to their Sync",
                     syncs,
                     follow_ups,
                     follow_ups_matched
                     ));
    env.checks.check(unknown == 0, $sformatf("%0d generated frames of no expected kind", unknown));
    env.checks.note($sformatf(
                    "%0d software frames among %0d Syncs and %0d Follow_Ups, longest wait behind %0d frames",
                    software_seen,
                    syncs,
                    follow_ups,
                    longest_wait
                    ));
    env.checks.note(
        $sformatf(
        "%0d Syncs left near the end, when the context may already be disabled", late_syncs));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
