module fz_regs_formal
  import fz_pkg::*;
  import fz_regs_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int CHECK = 0
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_axil_awvalid,
    input logic              [           15:0] i_axil_awaddr,
    input logic                                i_axil_wvalid,
    input logic              [           31:0] i_axil_wdata,
    input logic              [            3:0] i_axil_wstrb,
    input logic                                i_axil_bready,
    input logic                                i_axil_arvalid,
    input logic              [           15:0] i_axil_araddr,
    input logic                                i_axil_rready,
    input fz_snapshot_t                        i_snapshot,
    input fz_time_bus_t                        i_time_bus,
    input fz_servo_status_t                    i_servo_status,
    input fz_port_events_t   [  NUM_PORTS-1:0] i_port_events,
    input logic              [  NUM_PORTS-1:0] i_link_delay_valid,
    input logic              [  NUM_PORTS-1:0] i_link_saturated,
    input fz_link_delay_t    [  NUM_PORTS-1:0] i_link_delay,
    input fz_result_count_t  [  NUM_PORTS-1:0] i_link_count,
    input fz_global_events_t                   i_global_events,
    input fz_ts_occupancy_t  [  NUM_PORTS-1:0] i_store_occupancy,
    input logic                                i_swq_valid,
    input logic              [           31:0] i_swq_data,
    input logic                                i_sw_ts_valid,
    input fz_ts_sw_t                           i_sw_ts,
    input logic                                i_input_ts_valid,
    input fz_input_ts_t                        i_input_ts,
    input logic                                i_swtx_send_ready,
    input logic              [            1:0] i_swtx_busy
);

  localparam int CHECK_ONE_RESPONSE = 0;
  localparam int CHECK_RESPONSE_HELD = 1;
  localparam int CHECK_NO_UNREQUESTED = 2;
  localparam int CHECK_RDATA_HELD = 3;

  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [31:0] rdata;
  logic [1:0] rresp;

  fz_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axil_awvalid    (i_axil_awvalid),
      .o_axil_awready    (awready),
      .i_axil_awaddr     (i_axil_awaddr),
      .i_axil_awprot     (3'b000),
      .i_axil_wvalid     (i_axil_wvalid),
      .o_axil_wready     (wready),
      .i_axil_wdata      (i_axil_wdata),
      .i_axil_wstrb      (i_axil_wstrb),
      .o_axil_bvalid     (bvalid),
      .i_axil_bready     (i_axil_bready),
      .o_axil_bresp      (bresp),
      .i_axil_arvalid    (i_axil_arvalid),
      .o_axil_arready    (arready),
      .i_axil_araddr     (i_axil_araddr),
      .i_axil_arprot     (3'b000),
      .o_axil_rvalid     (rvalid),
      .i_axil_rready     (i_axil_rready),
      .o_axil_rdata      (rdata),
      .o_axil_rresp      (rresp),
      .o_irq             (),
      .o_cfg             (),
      .o_drain           (),
      .o_sw_cmd          (),
      .o_shadow          (),
      .i_snapshot        (i_snapshot),
      .i_time_bus        (i_time_bus),
      .i_servo_status    (i_servo_status),
      .i_port_events     (i_port_events),
      .i_link_delay_valid(i_link_delay_valid),
      .i_link_saturated  (i_link_saturated),
      .i_link_delay      (i_link_delay),
      .i_link_count      (i_link_count),
      .i_global_events   (i_global_events),
      .i_store_occupancy (i_store_occupancy),
      .i_swq_valid       (i_swq_valid),
      .o_swq_ready       (),
      .i_swq_data        (i_swq_data),
      .i_sw_ts_valid     (i_sw_ts_valid),
      .o_sw_ts_ready     (),
      .i_sw_ts           (i_sw_ts),
      .i_input_ts_valid  (i_input_ts_valid),
      .o_input_ts_ready  (),
      .i_input_ts        (i_input_ts),
      .o_swtx_write      (),
      .o_swtx_addr       (),
      .o_swtx_data       (),
      .o_swtx_send_valid (),
      .i_swtx_send_ready (i_swtx_send_ready),
      .o_swtx_send_buffer(),
      .o_swtx_send_length(),
      .o_swtx_send_port  (),
      .i_swtx_busy       (i_swtx_busy)
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // requests taken and not yet answered
  logic [1:0] aw_open_r;
  logic [1:0] w_open_r;
  logic [1:0] ar_open_r;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;

  assign aw_take = i_axil_awvalid && awready;
  assign w_take  = i_axil_wvalid && wready;
  assign ar_take = i_axil_arvalid && arready;
  assign b_take  = bvalid && i_axil_bready;
  assign r_take  = rvalid && i_axil_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
      ar_open_r <= '0;
    end else begin
      aw_open_r <= aw_open_r + 2'(aw_take) - 2'(b_take);
      w_open_r  <= w_open_r + 2'(w_take) - 2'(b_take);
      ar_open_r <= ar_open_r + 2'(ar_take) - 2'(r_take);
    end
  end

  // cycles that a whole request waits with no response of its own kind outstanding
  logic [2:0] write_wait_r;
  logic [2:0] read_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_wait_r <= '0;
      read_wait_r  <= '0;
    end else begin
      write_wait_r <= (aw_open_r != '0 && w_open_r != '0 && !bvalid) ? write_wait_r + 3'd1 : '0;
      read_wait_r  <= (ar_open_r != '0 && !rvalid) ? read_wait_r + 3'd1 : '0;
    end
  end

  // previous cycle
  logic past_rst_n_r = 1'b0;
  logic b_waiting_r;
  logic r_waiting_r;
  logic [1:0] bresp_r;
  logic [1:0] rresp_r;
  logic [31:0] rdata_r;

  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    rdata_r      <= rdata;
    b_waiting_r  <= bvalid && !i_axil_bready;
    r_waiting_r  <= rvalid && !i_axil_rready;
    bresp_r      <= bresp;
    rresp_r      <= rresp;
  end

  if (CHECK == CHECK_ONE_RESPONSE) begin : g_one_response
    always_comb begin
      if (i_rst_n && !first_r) begin
        assert (aw_open_r <= 2'd2 && w_open_r <= 2'd2 && ar_open_r <= 2'd1);
        assert (write_wait_r <= 3'd2 && read_wait_r <= 3'd1);
      end
    end
  end

  if (CHECK == CHECK_RESPONSE_HELD) begin : g_response_held
    always_comb begin
      if (i_rst_n && past_rst_n_r) begin
        assert (!b_waiting_r || (bvalid && bresp == bresp_r));
        assert (!r_waiting_r || (rvalid && rresp == rresp_r));
      end
    end
  end

  if (CHECK == CHECK_NO_UNREQUESTED) begin : g_no_unrequested
    always_comb begin
      if (i_rst_n && !first_r) begin
        assert (!bvalid || (aw_open_r != '0 && w_open_r != '0));
        assert (!rvalid || ar_open_r != '0);
      end
    end
  end

  // the read multiplexer is cut in the proof script, so exec_data is free in every cycle
  if (CHECK == CHECK_RDATA_HELD) begin : g_rdata_held
    always_comb begin
      if (i_rst_n && past_rst_n_r && r_waiting_r) assert (rvalid && rdata == rdata_r && rresp == rresp_r);
    end
  end

endmodule
