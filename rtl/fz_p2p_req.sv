module fz_p2p_req
  import fz_pkg::*;
  import fz_p2p_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // clock identity, peer bits, intervals and the map of time base 0 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fz_cfg_t                          i_cfg,
    input  fz_msg_t                          i_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             i_msg_valid,
    input  logic                             i_t1_valid,
    input  fz_port_t                         i_t1_port,
    input  logic             [         15:0] i_t1_sequence_id,
    input  logic                             i_t1_hit,
    input  fz_corr_t                         i_t1_count,
    output logic                             o_desc_valid,
    input  logic                             i_desc_ready,
    output fz_gen_desc_t                     o_desc,
    output logic                             o_exchange_valid,
    output fz_p2p_exchange_t                 o_exchange,
    output fz_peer_events_t  [NUM_PORTS-1:0] o_events
);

  localparam int PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  // a one-port build masks the one-bit index of a one-entry array to zero, to keep its reads in range
  localparam logic [PORT_INDEX_W-1:0] PORT_INDEX_MASK = (NUM_PORTS > 1) ? '1 : '0;

  logic [NUM_PORTS-1:0] enable;
  logic [NUM_PORTS-1:0][31:0] reload;
  logic [NUM_PORTS-1:0][31:0] timer_r;
  logic [NUM_PORTS-1:0] fire;
  logic [NUM_PORTS-1:0] pending_r;
  logic [NUM_PORTS-1:0] pending_nxt;
  logic [NUM_PORTS-1:0][15:0] counter_r;
  fz_p2p_request_t [NUM_PORTS-1:0] request_r;
  fz_p2p_request_t [NUM_PORTS-1:0] request_nxt;

  logic desc_valid_r;
  fz_gen_desc_t desc_r;
  logic desc_free;
  logic launch_any;
  logic [PORT_INDEX_W-1:0] launch_port;
  logic [NUM_PORTS-1:0] launch;

  logic [NUM_PORTS-1:0] complete;
  logic complete_any;
  logic [PORT_INDEX_W-1:0] complete_port;

  fz_peer_events_t [NUM_PORTS-1:0] events_nxt;
  fz_peer_events_t [NUM_PORTS-1:0] events_r;

  // launch timers
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_timer
    assign enable[port] = i_cfg.port[port].peer_enable;
    assign reload[port] = (i_cfg.port[port].pdelay_interval < MIN_INTERVAL) ?
        MIN_INTERVAL - 32'd1 : i_cfg.port[port].pdelay_interval - 32'd1;
    assign fire[port] = enable[port] && (timer_r[port] == '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !enable[port] || fire[port]) begin
        timer_r[port] <= reload[port];
      end else begin
        timer_r[port] <= timer_r[port] - 32'd1;
      end
    end
  end

  // launch arbiter, lowest port first
  assign desc_free = !desc_valid_r || i_desc_ready;

  always_comb begin
    launch_any  = 1'b0;
    launch_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (pending_r[port] && enable[port] && !complete[port]) begin
        launch_any  = 1'b1;
        launch_port = PORT_INDEX_W'(port);
      end
    end
  end

  always_comb begin
    launch = '0;
    if (desc_free && launch_any) begin
      launch[launch_port] = 1'b1;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      pending_nxt[port] = pending_r[port];
      if (fire[port] && i_cfg.tb[PEER_TB].map_valid) begin
        pending_nxt[port] = 1'b1;
      end
      if (launch[port] || !enable[port]) begin
        pending_nxt[port] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      counter_r <= '0;
    end else begin
      pending_r <= pending_nxt;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (launch[port]) begin
          counter_r[port] <= counter_r[port] + 16'd1;
        end
      end
    end
  end

  // pdelay_req descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r <= 1'b0;
    end else if (desc_free) begin
      desc_valid_r <= launch_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_free && launch_any) begin
      desc_r <= '0;
      desc_r.kind <= GEN_PDELAY_REQ;
      desc_r.port <= fz_port_t'(launch_port);
      desc_r.tb <= PEER_TB;
      desc_r.sequence_id <= counter_r[launch_port&PORT_INDEX_MASK];
      desc_r.log_interval <= LOG_INTERVAL_PEER;
    end
  end

  assign o_desc_valid = i_rst_n && desc_valid_r;
  assign o_desc = desc_r;

  // complete exchanges, one per cycle
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      complete[port] = request_r[port].active && !request_r[port].computed
          && request_r[port].have_t1
          && request_r[port].have_resp
          && (!request_r[port].two_step || request_r[port].have_follow_up);
    end
  end

  always_comb begin
    complete_any  = 1'b0;
    complete_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (complete[port]) begin
        complete_any  = 1'b1;
        complete_port = PORT_INDEX_W'(port);
      end
    end
  end

  always_comb begin
    o_exchange = '0;
    o_exchange.port = fz_port_t'(complete_port);
    o_exchange.two_step = request_r[complete_port&PORT_INDEX_MASK].two_step;
    o_exchange.t1 = request_r[complete_port&PORT_INDEX_MASK].t1;
    o_exchange.t4 = request_r[complete_port&PORT_INDEX_MASK].t4;
    o_exchange.resp_correction = request_r[complete_port&PORT_INDEX_MASK].resp_correction;
    o_exchange.follow_up_correction = request_r[complete_port&PORT_INDEX_MASK].follow_up_correction;
    o_exchange.t2 = request_r[complete_port&PORT_INDEX_MASK].t2;
    o_exchange.t3 = request_r[complete_port&PORT_INDEX_MASK].t3;
  end

  assign o_exchange_valid = complete_any;

  // request state
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      fz_p2p_request_t request;
      fz_peer_events_t events;
      fz_port_id_t own;
      logic for_port;
      logic foreign;
      logic known;

      request = request_r[port];
      events = '0;
      own = '{clock_id: i_cfg.global_cfg.clock_id, port_num: 16'(port) + 16'd1};

      // a launch replaces the request before anything else in its cycle
      if (launch[port]) begin
        if (request.active && !request.computed) begin
          if (!request.have_resp) begin
            events.resp_lost = 1'b1;
          end else if (request.two_step && !request.have_follow_up) begin
            events.follow_up_lost = 1'b1;
          end
        end
        request = '0;
        request.active = 1'b1;
        request.sequence_id = counter_r[port];
      end

      // a computed request stays until the next launch to catch duplicates
      if (complete_any && (complete_port == PORT_INDEX_W'(port))) begin
        request.computed = 1'b1;
      end

      // egress timestamp of the pdelay_req
      if (i_t1_valid && (i_t1_port == fz_port_t'(port)) && request.active && !request.have_t1
          && (i_t1_sequence_id == request.sequence_id)) begin
        if (i_t1_hit) begin
          request.have_t1 = 1'b1;
          request.t1 = i_t1_count;
        end else begin
          request.active = 1'b0;
        end
      end

      // response and follow-up, a message in the launch cycle is late
      for_port = i_msg_valid && (i_msg.port == fz_port_t'(port));
      foreign = (i_msg.tb != PEER_TB) || (i_msg.requesting != own);
      known = request.active && !launch[port] && (i_msg.sequence_id == request.sequence_id);

      if (for_port && (i_msg.msg_type == MSG_PDELAY_RESP)) begin
        if (foreign) begin
          events.foreign = 1'b1;
        end else if (!known) begin
          events.resp_late = 1'b1;
        end else if (request.have_resp) begin
          events.resp_duplicate = 1'b1;
        end else if (!i_msg.rx_valid) begin
          events.resp_lost = 1'b1;
          request.active   = 1'b0;
        end else begin
          request.have_resp = 1'b1;
          request.two_step = i_msg.flags[FLAG_TWO_STEP];
          request.responder = i_msg.source;
          request.t4 = i_msg.rx.count;
          request.resp_correction = i_msg.correction;
          request.t2 = '{sec: i_msg.body_sec, ns: i_msg.body_ns};
        end
      end

      if (for_port && (i_msg.msg_type == MSG_PDELAY_RESP_FU)) begin
        if (foreign) begin
          events.foreign = 1'b1;
        end else if (!known || !request.have_resp || !request.two_step) begin
          events.follow_up_late = 1'b1;
        end else if (i_msg.source != request.responder) begin
          events.foreign = 1'b1;
        end else if (request.have_follow_up) begin
          events.follow_up_duplicate = 1'b1;
        end else begin
          request.have_follow_up = 1'b1;
          request.follow_up_correction = i_msg.correction;
          request.t3 = '{sec: i_msg.body_sec, ns: i_msg.body_ns};
        end
      end

      if (!enable[port]) begin
        request = '0;
        events  = '0;
      end

      request_nxt[port] = request;
      events_nxt[port]  = events;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= '0;
      events_r  <= '0;
    end else begin
      request_r <= request_nxt;
      events_r  <= events_nxt;
    end
  end

  assign o_events = events_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_desc_valid && !i_desc_ready) |=> (o_desc_valid && $stable(
      o_desc
  )))
  else $error("fz_p2p_req: descriptor withdrawn");

  a_desc_kind :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_desc_valid |-> (o_desc.kind == GEN_PDELAY_REQ))
  else $error("fz_p2p_req: wrong descriptor kind");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    a_follow_up_after_resp :
    assert property (@(posedge i_clk) disable iff (in_reset)
      request_r[port].have_follow_up |-> (request_r[port].have_resp && request_r[port].two_step))
    else $error("fz_p2p_req: follow-up held without a two-step response");

    a_computed_was_complete :
    assert property (@(posedge i_clk) disable iff (in_reset) (request_r[port].computed && !$past(
        request_r[port].computed
    )) |-> $past(
        complete[port]
    ))
    else $error("fz_p2p_req: request marked computed without being complete");

    a_no_launch_over_complete :
    assert property (@(posedge i_clk) disable iff (in_reset) !(launch[port] && complete[port]))
    else $error("fz_p2p_req: launch replaced a complete request");

    a_idle_when_disabled :
    assert property (@(posedge i_clk) disable iff (in_reset)
      !enable[port] |=> !request_r[port].active)
    else $error("fz_p2p_req: request kept on a disabled port");
  end
`endif

endmodule
