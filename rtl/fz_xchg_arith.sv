module fz_xchg_arith
  import fz_pkg::*;
  import fz_xchg_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    input  fz_xchg_job_t i_job,
    output logic         o_valid,
    output fz_meas_t     o_meas
);

  localparam int TERM_STAGES = 11;

  // job fields ride beside the two terms
  fz_tb_t [TERM_STAGES-1:0] tb_r;
  fz_meas_kind_e [TERM_STAGES-1:0] kind_r;
  fz_epoch_t [TERM_STAGES-1:0] epoch_r;
  fz_link_delay_t [TERM_STAGES-1:0] link_delay_r;

  always_ff @(posedge i_clk) begin
    tb_r <= {tb_r[TERM_STAGES-2:0], i_job.tb};
    kind_r <= {kind_r[TERM_STAGES-2:0], i_job.kind};
    epoch_r <= {epoch_r[TERM_STAGES-2:0], i_job.epoch};
    link_delay_r <= {link_delay_r[TERM_STAGES-2:0], i_job.link_delay};
  end

  logic master_valid;
  logic slave_valid;
  logic signed [TERM_W-1:0] master_term;
  logic signed [TERM_W-1:0] slave_term;
  logic master_saturated;
  logic slave_saturated;

  fz_xchg_term u_master_term (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_term     (i_job.master_to_slave),
      .o_valid    (master_valid),
      .o_term     (master_term),
      .o_saturated(master_saturated)
  );

  fz_xchg_term u_slave_term (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_term     (i_job.slave_to_master),
      .o_valid    (slave_valid),
      .o_term     (slave_term),
      .o_saturated(slave_saturated)
  );

  // second operand: the slave term, or the link delay for peer delay
  logic peer;
  logic signed [63:0] ms;
  logic signed [63:0] other;
  logic signed [63:0] link_twice;

  assign peer = (kind_r[TERM_STAGES-1] == MEAS_P2P);
  assign ms = 64'(master_term);
  assign other = peer ? 64'($signed(link_delay_r[TERM_STAGES-1])) : 64'(slave_term);
  assign link_twice = 64'($signed(link_delay_r[TERM_STAGES-1])) <<< 1;

  // combine, low halves
  logic combine_valid_r;
  logic [32:0] sum_low_r;
  logic [32:0] diff_low_r;
  logic [32:0] reverse_low_r;
  logic signed [63:0] ms_r;
  logic signed [63:0] other_r;
  logic signed [63:0] link_twice_r;
  logic peer_r;
  logic saturated_r;
  fz_tb_t tb_c_r;
  fz_epoch_t epoch_c_r;

  always_ff @(posedge i_clk) begin
    sum_low_r <= {1'b0, ms[31:0]} + {1'b0, other[31:0]};
    diff_low_r <= {1'b0, ms[31:0]} - {1'b0, other[31:0]};
    reverse_low_r <= {1'b0, link_twice[31:0]} - {1'b0, ms[31:0]};
    ms_r <= ms;
    other_r <= other;
    link_twice_r <= link_twice;
    peer_r <= peer;
    saturated_r <= master_saturated || (!peer && slave_saturated);
    tb_c_r <= tb_r[TERM_STAGES-1];
    epoch_c_r <= epoch_r[TERM_STAGES-1];
  end

  // combine, high halves
  logic [31:0] sum_high;
  logic [31:0] diff_high;
  logic [31:0] reverse_high;
  logic signed [63:0] sum;
  logic signed [63:0] diff;
  logic signed [63:0] reverse;

  assign sum_high = ms_r[63:32] + other_r[63:32] + 32'(sum_low_r[32]);
  assign diff_high = ms_r[63:32] - other_r[63:32] - 32'(diff_low_r[32]);
  assign reverse_high = link_twice_r[63:32] - ms_r[63:32] - 32'(reverse_low_r[32]);
  assign sum = $signed({sum_high, sum_low_r[31:0]});
  assign diff = $signed({diff_high, diff_low_r[31:0]});
  assign reverse = $signed({reverse_high, reverse_low_r[31:0]});

  always_ff @(posedge i_clk) begin
    o_meas.tb <= tb_c_r;
    o_meas.kind <= peer_r ? MEAS_P2P : MEAS_E2E;
    o_meas.epoch <= epoch_c_r;
    o_meas.saturated <= saturated_r;
    o_meas.master_to_slave <= ms_r <<< 1;
    if (peer_r) begin
      o_meas.slave_to_master <= reverse <<< 1;
      o_meas.delay <= link_twice_r;
      o_meas.offset <= diff <<< 1;
    end else begin
      o_meas.slave_to_master <= other_r <<< 1;
      o_meas.delay <= sum;
      o_meas.offset <= diff;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      combine_valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      combine_valid_r <= master_valid;
      o_valid <= combine_valid_r;
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_terms_together :
  assert property (@(posedge i_clk) disable iff (in_reset) master_valid == slave_valid)
  else $error("fz_xchg_arith: term pipelines out of step");

  a_halving_exact :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_valid |-> (o_meas.delay + o_meas.offset == o_meas.master_to_slave)
        && (o_meas.delay - o_meas.offset == o_meas.slave_to_master))
  else $error("fz_xchg_arith: delay and offset disagree with the one-way terms");
`endif

endmodule
