module fz_cdc_hold #(
    parameter int               WIDTH       = 32,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic [WIDTH-1:0] i_src_data,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic [WIDTH-1:0] o_dst_data,
    output logic             o_dst_valid,
    output logic             o_dst_update
);

  localparam logic [1:0] SETTLED = 2'd3;

  // source side
  logic [1:0] src_settle_r;
  logic src_req_r;
  logic src_dead_sent_r;
  logic src_ack;
  logic src_launch;
  logic [WIDTH-1:0] src_hold_r;
  logic src_hold_live_r;
  logic dst_ack_r;

  fz_sync u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_async(dst_ack_r),
      .o_sync (src_ack)
  );

  assign src_launch = (src_settle_r == SETTLED) && (src_ack == src_req_r);

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_settle_r    <= '0;
      src_req_r       <= 1'b0;
      src_dead_sent_r <= 1'b0;
    end else begin
      if (src_settle_r != SETTLED) begin
        src_settle_r <= src_settle_r + 2'd1;
      end
      if (src_launch) begin
        src_req_r       <= !src_req_r;
        src_dead_sent_r <= 1'b1;
      end
    end
  end

  // the held word is not reset, since the destination may be taking it when the source resets;
  // the first transfer after a reset carries a clear live bit instead
  always_ff @(posedge i_src_clk) begin
    if (src_launch) begin
      src_hold_r      <= i_src_data;
      src_hold_live_r <= src_dead_sent_r;
    end
  end

  // destination side
  logic [1:0] dst_settle_r;
  logic dst_req;
  logic dst_take;
  logic [WIDTH-1:0] dst_data_r;
  logic dst_valid_r;
  logic dst_update_r;

  fz_sync u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_async(src_req_r),
      .o_sync (dst_req)
  );

  assign dst_take = (dst_settle_r == SETTLED) && (dst_req != dst_ack_r);

  // the acknowledge starts from the synchronized request, so only a real change is taken
  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_settle_r <= '0;
      dst_ack_r    <= 1'b0;
    end else begin
      if (dst_settle_r != SETTLED) begin
        dst_settle_r <= dst_settle_r + 2'd1;
      end
      if (dst_settle_r == 2'd2 || dst_take) begin
        dst_ack_r <= dst_req;
      end
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_data_r   <= RESET_VALUE;
      dst_valid_r  <= 1'b0;
      dst_update_r <= 1'b0;
    end else if (dst_take && src_hold_live_r) begin
      dst_data_r   <= src_hold_r;
      dst_valid_r  <= 1'b1;
      dst_update_r <= !dst_valid_r || (src_hold_r != dst_data_r);
    end else if (dst_take) begin
      dst_valid_r  <= 1'b0;
      dst_update_r <= 1'b0;
    end else begin
      dst_update_r <= 1'b0;
    end
  end

  assign o_dst_data   = dst_data_r;
  assign o_dst_valid  = dst_valid_r;
  assign o_dst_update = dst_update_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_src_reset = !i_src_rst_n || !$sampled(i_src_rst_n);
  let in_dst_reset = !i_dst_rst_n || !$sampled(i_dst_rst_n);
  // verilog_format: on

  a_src_hold_stable :
  assert property (@(posedge i_src_clk) disable iff (in_src_reset)
    (src_ack != src_req_r) |=> $stable(
      {src_hold_r, src_hold_live_r}
  ))
  else $error("fz_cdc_hold: held word changed during a transfer");

  a_src_first_dead :
  assert property (@(posedge i_src_clk) disable iff (in_src_reset)
    (src_launch && !src_dead_sent_r) |=> !src_hold_live_r)
  else $error("fz_cdc_hold: first transfer after a reset marked live");

  a_dst_reset :
  assert property (@(posedge i_dst_clk) !i_dst_rst_n |=> (o_dst_data == RESET_VALUE && !o_dst_valid
                                                         && !o_dst_update))
  else $error("fz_cdc_hold: destination not at reset value after reset");

  a_dst_settle :
  assert property (@(posedge i_dst_clk) disable iff (in_dst_reset) dst_take |-> dst_settle_r == SETTLED)
  else $error("fz_cdc_hold: value taken before the request settled");

  a_dst_update_valid :
  assert property (@(posedge i_dst_clk) disable iff (in_dst_reset) o_dst_update |-> o_dst_valid)
  else $error("fz_cdc_hold: update without a valid value");

  a_dst_update_change :
  assert property (@(posedge i_dst_clk) disable iff (in_dst_reset) $past(
      i_dst_rst_n
  ) && o_dst_update |-> ($past(
      o_dst_data
  ) != o_dst_data || !$past(
      o_dst_valid
  )))
  else $error("fz_cdc_hold: update pulse without a new value");

  a_dst_quiet :
  assert property (@(posedge i_dst_clk) disable iff (in_dst_reset) $past(
      i_dst_rst_n
  ) && !$past(
      dst_take
  ) |-> $stable(
      {o_dst_data, o_dst_valid}
  ))
  else $error("fz_cdc_hold: output changed without a transfer");
`endif

endmodule
