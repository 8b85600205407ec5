module fz_msg_rx_formal
  import fz_pkg::*;
  import fz_cpu_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int CHECK = 0
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input fz_cfg_t              i_cfg,
    input logic                 i_cpu_in_tvalid,
    input logic          [63:0] i_cpu_in_tdata,
    input logic          [ 7:0] i_cpu_in_tkeep,
    input logic                 i_cpu_in_tlast,
    input logic          [ 3:0] i_cpu_in_tuser,
    input logic                 i_lookup_ready,
    input logic                 i_result_valid,
    input fz_ts_result_t        i_result,
    input logic                 i_slave_msg_ready,
    input logic                 i_delay_req_msg_ready,
    input logic                 i_peer_msg_ready,
    input logic                 i_swq_ready
);

  localparam int CHECK_BUCKET = 0;

  fz_msg_rx #(
      .NUM_PORTS(NUM_PORTS),
      .USE_TC   (1'b1),
      .USE_P2P  (1'b1),
      .USE_IPV6 (1'b1)
  ) u_dut (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_cpu_in_tvalid      (i_cpu_in_tvalid),
      .o_cpu_in_tready      (),
      .i_cpu_in_tdata       (i_cpu_in_tdata),
      .i_cpu_in_tkeep       (i_cpu_in_tkeep),
      .i_cpu_in_tlast       (i_cpu_in_tlast),
      .i_cpu_in_tuser       (i_cpu_in_tuser),
      .o_lookup_valid       (),
      .i_lookup_ready       (i_lookup_ready),
      .o_lookup             (),
      .i_result_valid       (i_result_valid),
      .i_result             (i_result),
      .o_slave_msg_valid    (),
      .i_slave_msg_ready    (i_slave_msg_ready),
      .o_slave_msg          (),
      .o_delay_req_msg_valid(),
      .i_delay_req_msg_ready(i_delay_req_msg_ready),
      .o_delay_req_msg      (),
      .o_peer_msg_valid     (),
      .i_peer_msg_ready     (i_peer_msg_ready),
      .o_peer_msg           (),
      .o_swq_valid          (),
      .i_swq_ready          (i_swq_ready),
      .o_swq_data           (),
      .o_rate_drop          (),
      .o_queue_drop         (),
      .o_malformed          ()
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // the parser is cut in the proof script, so a good frame's port is the parser's output rule
  always_comb begin
    if (u_dut.parsed_valid && !u_dut.parsed.malformed) assume (int'(u_dut.parsed.port) < NUM_PORTS);
  end

  // bucket of each port from the rate rule: tokens every rate_period cycles, at most rate_burst
  // ahead, and the largest excess of frames over tokens in any window ending now
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [23:0] period;
    logic [ 7:0] burst;
    logic [ 7:0] burst_r;
    logic [23:0] count_r;
    logic        tick;
    logic        pass;
    logic [ 7:0] excess_r;
    logic [ 7:0] excess;
    logic [ 9:0] excess_next;
    logic [ 7:0] tokens;

    assign period = i_cfg.port[port].rate_period;
    assign burst = i_cfg.port[port].rate_burst;
    assign tick = (period != '0) && ({1'b0, count_r} + 25'd1 >= {1'b0, period});
    assign pass = u_dut.commit && (u_dut.dport == fz_port_t'(port)) && (period != '0);

    // a lowered burst starts a new window, since the bucket is then cut to the new burst
    assign excess = (burst < burst_r) ? '0 : excess_r;
    assign excess_next = {2'b00, excess} + 10'(pass) - 10'(tick);
    assign tokens = (u_dut.tokens_r[port] > burst) ? burst : u_dut.tokens_r[port];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r  <= '0;
        excess_r <= '0;
      end else begin
        count_r  <= tick ? '0 : count_r + 24'd1;
        excess_r <= excess_next[9] ? '0 : (excess_next[8] ? '1 : excess_next[7:0]);
      end
      burst_r <= burst;
    end

    if (CHECK == CHECK_BUCKET) begin : g_bucket
      always_comb begin
        if (i_rst_n && !first_r) begin
          assert (!pass || excess < burst);
          assert ({1'b0, excess} + {1'b0, tokens} <= {1'b0, burst});
          assert (count_r == u_dut.period_count_r[port]);
        end
      end
    end
  end

endmodule
