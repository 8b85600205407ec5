module fz_top
  import fz_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int TS_DEPTH = 64,
    parameter bit USE_TC = 1'b1,
    parameter bit USE_P2P = 1'b1,
    parameter bit USE_IPV6 = 1'b1,
    parameter int unsigned RESET_DRAIN_CYCLES = 32'h0008_0000
) (
    input logic i_clk,
    input logic i_rst_n,

    // xgmii receive, pcs to mac
    input  fz_xgmii_t [NUM_PORTS-1:0] i_pcs_rx,
    output fz_xgmii_t [NUM_PORTS-1:0] o_mac_rx,

    // xgmii transmit, mac to pcs
    input  fz_xgmii_t [NUM_PORTS-1:0] i_mac_tx,
    output fz_xgmii_t [NUM_PORTS-1:0] o_pcs_tx,

    // cpu stream in
    input  logic        i_cpu_in_tvalid,
    output logic        o_cpu_in_tready,
    input  logic [63:0] i_cpu_in_tdata,
    input  logic [ 7:0] i_cpu_in_tkeep,
    input  logic        i_cpu_in_tlast,
    input  logic [ 3:0] i_cpu_in_tuser,

    // cpu stream out
    output logic        o_cpu_out_tvalid,
    input  logic        i_cpu_out_tready,
    output logic [63:0] o_cpu_out_tdata,
    output logic [ 7:0] o_cpu_out_tkeep,
    output logic        o_cpu_out_tlast,
    output logic [ 3:0] o_cpu_out_tuser,

    // axi4-lite
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [15:0] i_axil_awaddr,
    input  logic [ 2:0] i_axil_awprot,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [15:0] i_axil_araddr,
    input  logic [ 2:0] i_axil_arprot,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,
    output logic        o_irq,

    // pulse per second
    input  logic                   i_pps,
    input  logic [            1:0] i_event,
    output logic [NUM_DOMAINS-1:0] o_pps
);

  // port-indexed arrays are read with indexes of full width, so only powers of two are built
  if (!(NUM_PORTS inside {1, 2, 4, 8})) begin : g_port_count
    $error("fz_top: NUM_PORTS must be 1, 2, 4 or 8");
  end

  // configuration and status
  fz_cfg_t                                           cfg;
  logic              [NUM_DOMAINS-1:0]               pps_enable_nxt;
  fz_drain_t                                         drain;
  fz_tb_cmd_t                                        sw_cmd;
  fz_tb_shadow_t     [NUM_DOMAINS-1:0]               shadow;
  fz_snapshot_t                                      snapshot;
  fz_servo_status_t                                  servo_status;
  fz_port_events_t   [  NUM_PORTS-1:0]               port_events;
  fz_global_events_t                                 global_events;

  // time
  fz_time_bus_t                                      time_bus;
  fz_servo_cmd_t                                     servo_cmd;
  logic                                              servo_cmd_done;
  logic                                              servo_cmd_dropped;
  logic              [NUM_DOMAINS-1:0]               phase_change;
  logic              [NUM_DOMAINS-1:0]               sw_slew_done;
  logic              [NUM_DOMAINS-1:0][        63:0] sw_slew_amount;

  // timestamp inserts
  logic              [  NUM_PORTS-1:0]               rx_ins_valid;
  fz_ts_insert_t     [  NUM_PORTS-1:0]               rx_ins;
  logic              [  NUM_PORTS-1:0]               tx_ins_valid;
  fz_ts_insert_t     [  NUM_PORTS-1:0]               tx_ins;
  logic              [  NUM_PORTS-1:0][NUM_DROP-1:0] rx_drop;
  logic              [  NUM_PORTS-1:0]               tx_no_trailer;
  logic              [  NUM_PORTS-1:0]               tx_drained;
  logic              [  NUM_PORTS-1:0]               rx_edit_refused;
  logic              [  NUM_PORTS-1:0]               tx_edit_refused;

  // timestamp lookups
  logic              [NUM_LOOKUPS-1:0]               lookup_valid;
  logic              [NUM_LOOKUPS-1:0]               lookup_ready;
  fz_ts_lookup_t     [NUM_LOOKUPS-1:0]               lookup;
  logic              [NUM_LOOKUPS-1:0]               result_valid;
  fz_ts_result_t     [NUM_LOOKUPS-1:0]               result;

  // store notifications and software timestamps
  logic                                              note_xchg_valid;
  logic                                              note_xchg_ready;
  fz_ts_note_t                                       note_xchg;
  logic                                              note_p2p_valid;
  logic                                              note_p2p_ready;
  fz_ts_note_t                                       note_p2p;
  logic                                              sw_ts_valid;
  logic                                              sw_ts_ready;
  fz_ts_sw_t                                         sw_ts;
  logic              [  NUM_PORTS-1:0]               ts_duplicate;
  logic              [  NUM_PORTS-1:0]               ts_overflow;
  logic              [  NUM_PORTS-1:0]               ts_aged;
  fz_ts_occupancy_t  [  NUM_PORTS-1:0]               store_occupancy;

  // messages from the cpu stream
  logic                                              slave_msg_valid;
  logic                                              slave_msg_ready;
  fz_msg_t                                           slave_msg;
  logic                                              delay_req_msg_valid;
  logic                                              delay_req_msg_ready;
  fz_msg_t                                           delay_req_msg;
  logic                                              peer_msg_valid;
  logic                                              peer_msg_ready;
  fz_msg_t                                           peer_msg;
  logic                                              swq_valid;
  logic                                              swq_ready;
  logic              [           31:0]               swq_data;
  logic              [  NUM_PORTS-1:0]               sw_rate_drop;
  logic              [  NUM_PORTS-1:0]               sw_queue_drop;
  logic              [  NUM_PORTS-1:0]               cpu_malformed;

  // frame descriptors
  logic                                              gen_sync_valid;
  logic                                              gen_sync_ready;
  fz_gen_desc_t                                      gen_sync;
  logic                                              gen_follow_up_valid;
  logic                                              gen_follow_up_ready;
  fz_gen_desc_t                                      gen_follow_up;
  logic                                              gen_delay_req_valid;
  logic                                              gen_delay_req_ready;
  fz_gen_desc_t                                      gen_delay_req;
  logic                                              gen_delay_resp_valid;
  logic                                              gen_delay_resp_ready;
  fz_gen_desc_t                                      gen_delay_resp;
  logic                                              gen_pdelay_req_valid;
  logic                                              gen_pdelay_req_ready;
  fz_gen_desc_t                                      gen_pdelay_req;
  logic                                              gen_pdelay_resp_valid;
  logic                                              gen_pdelay_resp_ready;
  fz_gen_desc_t                                      gen_pdelay_resp;
  logic                                              gen_pdelay_resp_fu_valid;
  logic                                              gen_pdelay_resp_fu_ready;
  fz_gen_desc_t                                      gen_pdelay_resp_fu;
  logic                                              follow_up_sent;

  // software transmit buffer
  logic                                              swtx_write;
  logic              [            7:0]               swtx_addr;
  logic              [           31:0]               swtx_data;
  logic                                              swtx_send_valid;
  logic                                              swtx_send_ready;
  logic                                              swtx_send_buffer;
  logic              [            9:0]               swtx_send_length;
  fz_port_t                                          swtx_send_port;
  logic              [            1:0]               swtx_busy;

  // peer delay
  logic              [  NUM_PORTS-1:0]               link_delay_valid;
  fz_link_delay_t    [  NUM_PORTS-1:0]               link_delay;
  logic              [  NUM_PORTS-1:0]               link_delay_saturated;
  fz_result_count_t  [  NUM_PORTS-1:0]               link_delay_count;
  fz_peer_events_t   [  NUM_PORTS-1:0]               peer_events;

  // servo inputs
  logic                                              meas_valid;
  logic                                              meas_ready;
  fz_meas_t                                          meas;
  logic                                              pps_meas_valid;
  logic                                              pps_meas_ready;
  fz_meas_t                                          pps_meas;
  logic                                              input_ts_valid;
  logic                                              input_ts_ready;
  fz_input_ts_t                                      input_ts;
  logic                                              pps_rejected;
  logic                                              event_rejected;
  logic                                              servo_epoch_discard;
  logic                                              xchg_epoch_discard;
  logic                                              xchg_identity_discard;
  logic                                              xchg_ns_discard;
  logic                                              xchg_follow_up_timeout;
  logic                                              xchg_sync_no_ts;
  logic                                              xchg_delay_req_no_ts;
  logic                                              note_overflow;
  logic                                              sw_ts_overflow;

  // time bases
  fz_phc u_phc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .i_sw_cmd           (sw_cmd),
      .i_shadow           (shadow),
      .i_servo_cmd        (servo_cmd),
      .o_servo_cmd_done   (servo_cmd_done),
      .o_servo_cmd_dropped(servo_cmd_dropped),
      .o_phase_change     (phase_change),
      .o_sw_slew_done     (sw_slew_done),
      .o_sw_slew_amount   (sw_slew_amount),
      .o_time_bus         (time_bus),
      .o_snapshot         (snapshot)
  );

  // port shims
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    fz_rx_shim #(
        .PORT    (port),
        .USE_TC  (USE_TC),
        .USE_P2P (USE_P2P),
        .USE_IPV6(USE_IPV6)
    ) u_rx_shim (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cfg       (cfg),
        .i_time_bus  (time_bus),
        .i_link_delay(link_delay[port]),
        .i_pcs       (i_pcs_rx[port]),
        .o_mac       (o_mac_rx[port]),
        .o_ins_valid (rx_ins_valid[port]),
        .o_ins       (rx_ins[port]),
        .o_drop      (rx_drop[port]),
        .o_refused   (rx_edit_refused[port])
    );

    fz_tx_shim #(
        .PORT    (port),
        .USE_TC  (USE_TC),
        .USE_P2P (USE_P2P),
        .USE_IPV6(USE_IPV6)
    ) u_tx_shim (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cfg       (cfg),
        .i_drain     (drain),
        .i_time_bus  (time_bus),
        .i_mac       (i_mac_tx[port]),
        .o_pcs       (o_pcs_tx[port]),
        .o_ins_valid (tx_ins_valid[port]),
        .o_ins       (tx_ins[port]),
        .o_no_trailer(tx_no_trailer[port]),
        .o_drained   (tx_drained[port]),
        .o_refused   (tx_edit_refused[port])
    );

    assign port_events[port] = '{
            rx_drop: rx_drop[port],
            ts_duplicate: ts_duplicate[port],
            ts_overflow: ts_overflow[port],
            ts_aged: ts_aged[port],
            sw_rate_drop: sw_rate_drop[port],
            sw_queue_drop: sw_queue_drop[port],
            cpu_malformed: cpu_malformed[port],
            tx_no_trailer: tx_no_trailer[port],
            tx_drained: tx_drained[port],
            rx_edit_refused: rx_edit_refused[port],
            tx_edit_refused: tx_edit_refused[port],
            peer: peer_events[port]
        };
  end

  // timestamp store
  fz_ts_store #(
      .NUM_PORTS(NUM_PORTS),
      .TS_DEPTH (TS_DEPTH)
  ) u_ts_store (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_rx_ins_valid   (rx_ins_valid),
      .i_rx_ins         (rx_ins),
      .i_tx_ins_valid   (tx_ins_valid),
      .i_tx_ins         (tx_ins),
      .i_lookup_valid   (lookup_valid),
      .o_lookup_ready   (lookup_ready),
      .i_lookup         (lookup),
      .o_result_valid   (result_valid),
      .o_result         (result),
      .o_note_xchg_valid(note_xchg_valid),
      .i_note_xchg_ready(note_xchg_ready),
      .o_note_xchg      (note_xchg),
      .o_note_p2p_valid (note_p2p_valid),
      .i_note_p2p_ready (note_p2p_ready),
      .o_note_p2p       (note_p2p),
      .o_sw_valid       (sw_ts_valid),
      .i_sw_ready       (sw_ts_ready),
      .o_sw             (sw_ts),
      .o_duplicate      (ts_duplicate),
      .o_overflow       (ts_overflow),
      .o_aged           (ts_aged),
      .o_note_overflow  (note_overflow),
      .o_sw_overflow    (sw_ts_overflow),
      .o_occupancy      (store_occupancy)
  );

  // cpu path
  fz_msg_rx #(
      .NUM_PORTS(NUM_PORTS),
      .USE_TC   (USE_TC),
      .USE_P2P  (USE_P2P),
      .USE_IPV6 (USE_IPV6)
  ) u_msg_rx (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (cfg),
      .i_cpu_in_tvalid      (i_cpu_in_tvalid),
      .o_cpu_in_tready      (o_cpu_in_tready),
      .i_cpu_in_tdata       (i_cpu_in_tdata),
      .i_cpu_in_tkeep       (i_cpu_in_tkeep),
      .i_cpu_in_tlast       (i_cpu_in_tlast),
      .i_cpu_in_tuser       (i_cpu_in_tuser),
      .o_lookup_valid       (lookup_valid[LOOKUP_MSG_RX]),
      .i_lookup_ready       (lookup_ready[LOOKUP_MSG_RX]),
      .o_lookup             (lookup[LOOKUP_MSG_RX]),
      .i_result_valid       (result_valid[LOOKUP_MSG_RX]),
      .i_result             (result[LOOKUP_MSG_RX]),
      .o_slave_msg_valid    (slave_msg_valid),
      .i_slave_msg_ready    (slave_msg_ready),
      .o_slave_msg          (slave_msg),
      .o_delay_req_msg_valid(delay_req_msg_valid),
      .i_delay_req_msg_ready(delay_req_msg_ready),
      .o_delay_req_msg      (delay_req_msg),
      .o_peer_msg_valid     (peer_msg_valid),
      .i_peer_msg_ready     (peer_msg_ready),
      .o_peer_msg           (peer_msg),
      .o_swq_valid          (swq_valid),
      .i_swq_ready          (swq_ready),
      .o_swq_data           (swq_data),
      .o_rate_drop          (sw_rate_drop),
      .o_queue_drop         (sw_queue_drop),
      .o_malformed          (cpu_malformed)
  );

  fz_msg_gen #(
      .NUM_PORTS(NUM_PORTS),
      .USE_IPV6 (USE_IPV6)
  ) u_msg_gen (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (cfg),
      .i_sync_valid          (gen_sync_valid),
      .o_sync_ready          (gen_sync_ready),
      .i_sync                (gen_sync),
      .i_follow_up_valid     (gen_follow_up_valid),
      .o_follow_up_ready     (gen_follow_up_ready),
      .i_follow_up           (gen_follow_up),
      .i_delay_req_valid     (gen_delay_req_valid),
      .o_delay_req_ready     (gen_delay_req_ready),
      .i_delay_req           (gen_delay_req),
      .i_delay_resp_valid    (gen_delay_resp_valid),
      .o_delay_resp_ready    (gen_delay_resp_ready),
      .i_delay_resp          (gen_delay_resp),
      .i_pdelay_req_valid    (gen_pdelay_req_valid),
      .o_pdelay_req_ready    (gen_pdelay_req_ready),
      .i_pdelay_req          (gen_pdelay_req),
      .i_pdelay_resp_valid   (gen_pdelay_resp_valid),
      .o_pdelay_resp_ready   (gen_pdelay_resp_ready),
      .i_pdelay_resp         (gen_pdelay_resp),
      .i_pdelay_resp_fu_valid(gen_pdelay_resp_fu_valid),
      .o_pdelay_resp_fu_ready(gen_pdelay_resp_fu_ready),
      .i_pdelay_resp_fu      (gen_pdelay_resp_fu),
      .i_swtx_write          (swtx_write),
      .i_swtx_addr           (swtx_addr),
      .i_swtx_data           (swtx_data),
      .i_swtx_send_valid     (swtx_send_valid),
      .o_swtx_send_ready     (swtx_send_ready),
      .i_swtx_send_buffer    (swtx_send_buffer),
      .i_swtx_send_length    (swtx_send_length),
      .i_swtx_send_port      (swtx_send_port),
      .o_swtx_busy           (swtx_busy),
      .o_follow_up_sent      (follow_up_sent),
      .o_cpu_out_tvalid      (o_cpu_out_tvalid),
      .i_cpu_out_tready      (i_cpu_out_tready),
      .o_cpu_out_tdata       (o_cpu_out_tdata),
      .o_cpu_out_tkeep       (o_cpu_out_tkeep),
      .o_cpu_out_tlast       (o_cpu_out_tlast),
      .o_cpu_out_tuser       (o_cpu_out_tuser)
  );

  // exchange contexts
  fz_xchg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_xchg (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (cfg),
      .i_time_bus           (time_bus),
      .i_slave_msg_valid    (slave_msg_valid),
      .o_slave_msg_ready    (slave_msg_ready),
      .i_slave_msg          (slave_msg),
      .i_delay_req_msg_valid(delay_req_msg_valid),
      .o_delay_req_msg_ready(delay_req_msg_ready),
      .i_delay_req_msg      (delay_req_msg),
      .i_note_valid         (note_xchg_valid),
      .o_note_ready         (note_xchg_ready),
      .i_note               (note_xchg),
      .o_lookup_valid       (lookup_valid[LOOKUP_XCHG]),
      .i_lookup_ready       (lookup_ready[LOOKUP_XCHG]),
      .o_lookup             (lookup[LOOKUP_XCHG]),
      .i_result_valid       (result_valid[LOOKUP_XCHG]),
      .i_result             (result[LOOKUP_XCHG]),
      .o_sync_valid         (gen_sync_valid),
      .i_sync_ready         (gen_sync_ready),
      .o_sync               (gen_sync),
      .o_follow_up_valid    (gen_follow_up_valid),
      .i_follow_up_ready    (gen_follow_up_ready),
      .o_follow_up          (gen_follow_up),
      .o_delay_req_valid    (gen_delay_req_valid),
      .i_delay_req_ready    (gen_delay_req_ready),
      .o_delay_req          (gen_delay_req),
      .o_delay_resp_valid   (gen_delay_resp_valid),
      .i_delay_resp_ready   (gen_delay_resp_ready),
      .o_delay_resp         (gen_delay_resp),
      .i_follow_up_sent     (follow_up_sent),
      .i_link_delay_valid   (link_delay_valid),
      .i_link_delay         (link_delay),
      .o_meas_valid         (meas_valid),
      .i_meas_ready         (meas_ready),
      .o_meas               (meas),
      .o_epoch_discard      (xchg_epoch_discard),
      .o_identity_discard   (xchg_identity_discard),
      .o_ns_range_discard   (xchg_ns_discard),
      .o_sync_no_ts         (xchg_sync_no_ts),
      .o_delay_req_no_ts    (xchg_delay_req_no_ts),
      .o_follow_up_timeout  (xchg_follow_up_timeout)
  );

  // peer delay
  if (USE_P2P) begin : g_p2p
    fz_p2p #(
        .NUM_PORTS(NUM_PORTS)
    ) u_p2p (
        .i_clk                 (i_clk),
        .i_rst_n               (i_rst_n),
        .i_cfg                 (cfg),
        .i_time_bus            (time_bus),
        .i_peer_msg_valid      (peer_msg_valid),
        .o_peer_msg_ready      (peer_msg_ready),
        .i_peer_msg            (peer_msg),
        .i_note_valid          (note_p2p_valid),
        .o_note_ready          (note_p2p_ready),
        .i_note                (note_p2p),
        .o_lookup_valid        (lookup_valid[LOOKUP_P2P]),
        .i_lookup_ready        (lookup_ready[LOOKUP_P2P]),
        .o_lookup              (lookup[LOOKUP_P2P]),
        .i_result_valid        (result_valid[LOOKUP_P2P]),
        .i_result              (result[LOOKUP_P2P]),
        .o_pdelay_req_valid    (gen_pdelay_req_valid),
        .i_pdelay_req_ready    (gen_pdelay_req_ready),
        .o_pdelay_req          (gen_pdelay_req),
        .o_pdelay_resp_valid   (gen_pdelay_resp_valid),
        .i_pdelay_resp_ready   (gen_pdelay_resp_ready),
        .o_pdelay_resp         (gen_pdelay_resp),
        .o_pdelay_resp_fu_valid(gen_pdelay_resp_fu_valid),
        .i_pdelay_resp_fu_ready(gen_pdelay_resp_fu_ready),
        .o_pdelay_resp_fu      (gen_pdelay_resp_fu),
        .o_link_delay_valid    (link_delay_valid),
        .o_link_delay          (link_delay),
        .o_link_delay_saturated(link_delay_saturated),
        .o_link_delay_count    (link_delay_count),
        .o_events              (peer_events)
    );
  end else begin : g_no_p2p
    assign peer_msg_ready = 1'b1;
    assign note_p2p_ready = 1'b1;
    assign lookup_valid[LOOKUP_P2P] = 1'b0;
    assign lookup[LOOKUP_P2P] = '0;
    assign gen_pdelay_req_valid = 1'b0;
    assign gen_pdelay_req = '0;
    assign gen_pdelay_resp_valid = 1'b0;
    assign gen_pdelay_resp = '0;
    assign gen_pdelay_resp_fu_valid = 1'b0;
    assign gen_pdelay_resp_fu = '0;
    assign link_delay_valid = '0;
    assign link_delay = '0;
    assign link_delay_saturated = '0;
    assign link_delay_count = '0;
    assign peer_events = '0;

    // peer traffic is never produced without peer delay
    logic unused_p2p;
    assign unused_p2p = ^{
      note_p2p_valid,
      note_p2p,
      peer_msg_valid,
      peer_msg,
      gen_pdelay_req_ready,
      gen_pdelay_resp_ready,
      gen_pdelay_resp_fu_ready
    };
  end

  // servo
  fz_servo u_servo (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_time_bus      (time_bus),
      .i_meas_valid    (meas_valid),
      .o_meas_ready    (meas_ready),
      .i_meas          (meas),
      .i_pps_meas_valid(pps_meas_valid),
      .o_pps_meas_ready(pps_meas_ready),
      .i_pps_meas      (pps_meas),
      .i_phase_change  (phase_change),
      .i_sw_slew_done  (sw_slew_done),
      .i_sw_slew_amount(sw_slew_amount),
      .o_cmd           (servo_cmd),
      .i_cmd_done      (servo_cmd_done),
      .i_cmd_dropped   (servo_cmd_dropped),
      .o_status        (servo_status),
      .o_epoch_discard (servo_epoch_discard)
  );

  // pulse per second
  fz_pps u_pps (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_pps_enable_nxt(pps_enable_nxt),
      .i_time_bus      (time_bus),
      .i_pps           (i_pps),
      .i_event         (i_event),
      .o_pps           (o_pps),
      .o_pps_meas_valid(pps_meas_valid),
      .i_pps_meas_ready(pps_meas_ready),
      .o_pps_meas      (pps_meas),
      .o_input_ts_valid(input_ts_valid),
      .i_input_ts_ready(input_ts_ready),
      .o_input_ts      (input_ts),
      .o_pps_rejected  (pps_rejected),
      .o_event_rejected(event_rejected)
  );

  assign global_events = '{
          servo_cmd_dropped: servo_cmd_dropped,
          epoch_discard: xchg_epoch_discard | servo_epoch_discard,
          identity_discard: xchg_identity_discard,
          ns_range_discard: xchg_ns_discard,
          follow_up_timeout: xchg_follow_up_timeout,
          note_overflow: note_overflow,
          sw_ts_overflow: sw_ts_overflow,
          pps_rejected: pps_rejected,
          event_rejected: event_rejected,
          sync_no_ts: xchg_sync_no_ts,
          delay_req_no_ts: xchg_delay_req_no_ts
      };

  // registers
  fz_regs #(
      .NUM_PORTS         (NUM_PORTS),
      .USE_TC            (USE_TC),
      .USE_P2P           (USE_P2P),
      .USE_IPV6          (USE_IPV6),
      .RESET_DRAIN_CYCLES(RESET_DRAIN_CYCLES)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axil_awvalid    (i_axil_awvalid),
      .o_axil_awready    (o_axil_awready),
      .i_axil_awaddr     (i_axil_awaddr),
      .i_axil_awprot     (i_axil_awprot),
      .i_axil_wvalid     (i_axil_wvalid),
      .o_axil_wready     (o_axil_wready),
      .i_axil_wdata      (i_axil_wdata),
      .i_axil_wstrb      (i_axil_wstrb),
      .o_axil_bvalid     (o_axil_bvalid),
      .i_axil_bready     (i_axil_bready),
      .o_axil_bresp      (o_axil_bresp),
      .i_axil_arvalid    (i_axil_arvalid),
      .o_axil_arready    (o_axil_arready),
      .i_axil_araddr     (i_axil_araddr),
      .i_axil_arprot     (i_axil_arprot),
      .o_axil_rvalid     (o_axil_rvalid),
      .i_axil_rready     (i_axil_rready),
      .o_axil_rdata      (o_axil_rdata),
      .o_axil_rresp      (o_axil_rresp),
      .o_irq             (o_irq),
      .o_cfg             (cfg),
      .o_pps_enable_nxt  (pps_enable_nxt),
      .o_drain           (drain),
      .o_sw_cmd          (sw_cmd),
      .o_shadow          (shadow),
      .i_snapshot        (snapshot),
      .i_time_bus        (time_bus),
      .i_servo_status    (servo_status),
      .i_port_events     (port_events),
      .i_link_delay_valid(link_delay_valid),
      .i_link_saturated  (link_delay_saturated),
      .i_link_delay      (link_delay),
      .i_link_count      (link_delay_count),
      .i_global_events   (global_events),
      .i_store_occupancy (store_occupancy),
      .i_swq_valid       (swq_valid),
      .o_swq_ready       (swq_ready),
      .i_swq_data        (swq_data),
      .i_sw_ts_valid     (sw_ts_valid),
      .o_sw_ts_ready     (sw_ts_ready),
      .i_sw_ts           (sw_ts),
      .i_input_ts_valid  (input_ts_valid),
      .o_input_ts_ready  (input_ts_ready),
      .i_input_ts        (input_ts),
      .o_swtx_write      (swtx_write),
      .o_swtx_addr       (swtx_addr),
      .o_swtx_data       (swtx_data),
      .o_swtx_send_valid (swtx_send_valid),
      .i_swtx_send_ready (swtx_send_ready),
      .o_swtx_send_buffer(swtx_send_buffer),
      .o_swtx_send_length(swtx_send_length),
      .o_swtx_send_port  (swtx_send_port),
      .i_swtx_busy       (swtx_busy)
  );

endmodule
