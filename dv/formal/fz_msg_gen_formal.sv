module fz_msg_gen_formal
  import fz_pkg::*;
  import fz_cpu_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int CHECK = 0
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input fz_cfg_t             i_cfg,
    input logic         [ 6:0] i_desc_valid,
    input fz_gen_desc_t [ 6:0] i_desc,
    input logic                i_swtx_write,
    input logic         [ 7:0] i_swtx_addr,
    input logic         [31:0] i_swtx_data,
    input logic                i_swtx_send_valid,
    input logic                i_swtx_send_buffer,
    input logic         [ 9:0] i_swtx_send_length,
    input fz_port_t            i_swtx_send_port,
    input logic                i_cpu_out_tready
);

  localparam int CHECK_STREAM_HELD = 0;

  logic        tvalid;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 3:0] tuser;

  fz_msg_gen #(
      .NUM_PORTS(NUM_PORTS),
      .USE_IPV6 (1'b0)
  ) u_dut (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cfg                 (i_cfg),
      .i_sync_valid          (i_desc_valid[0]),
      .o_sync_ready          (),
      .i_sync                (i_desc[0]),
      .i_follow_up_valid     (i_desc_valid[1]),
      .o_follow_up_ready     (),
      .i_follow_up           (i_desc[1]),
      .i_delay_req_valid     (i_desc_valid[2]),
      .o_delay_req_ready     (),
      .i_delay_req           (i_desc[2]),
      .i_delay_resp_valid    (i_desc_valid[3]),
      .o_delay_resp_ready    (),
      .i_delay_resp          (i_desc[3]),
      .i_pdelay_req_valid    (i_desc_valid[4]),
      .o_pdelay_req_ready    (),
      .i_pdelay_req          (i_desc[4]),
      .i_pdelay_resp_valid   (i_desc_valid[5]),
      .o_pdelay_resp_ready   (),
      .i_pdelay_resp         (i_desc[5]),
      .i_pdelay_resp_fu_valid(i_desc_valid[6]),
      .o_pdelay_resp_fu_ready(),
      .i_pdelay_resp_fu      (i_desc[6]),
      .i_swtx_write          (i_swtx_write),
      .i_swtx_addr           (i_swtx_addr),
      .i_swtx_data           (i_swtx_data),
      .i_swtx_send_valid     (i_swtx_send_valid),
      .o_swtx_send_ready     (),
      .i_swtx_send_buffer    (i_swtx_send_buffer),
      .i_swtx_send_length    (i_swtx_send_length),
      .i_swtx_send_port      (i_swtx_send_port),
      .o_swtx_busy           (),
      .o_follow_up_sent      (),
      .o_cpu_out_tvalid      (tvalid),
      .i_cpu_out_tready      (i_cpu_out_tready),
      .o_cpu_out_tdata       (tdata),
      .o_cpu_out_tkeep       (tkeep),
      .o_cpu_out_tlast       (tlast),
      .o_cpu_out_tuser       (tuser)
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  logic past_rst_n_r = 1'b0;
  logic waiting_r;
  logic [76:0] beat_r;

  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    waiting_r <= tvalid && !i_cpu_out_tready;
    beat_r <= {tdata, tkeep, tlast, tuser};
  end

  if (CHECK == CHECK_STREAM_HELD) begin : g_stream_held
    always_comb begin
      if (i_rst_n && past_rst_n_r && waiting_r) assert (tvalid && {tdata, tkeep, tlast, tuser} == beat_r);
    end
  end

endmodule
