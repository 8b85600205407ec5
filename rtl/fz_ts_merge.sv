module fz_ts_merge #(
    parameter  int NUM_PORTS = 8,
    parameter  int WIDTH     = 32,
    parameter  int DEPTH     = 4,
    localparam int PORT_W    = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [NUM_PORTS-1:0]            i_valid,
    output logic [NUM_PORTS-1:0]            o_ready,
    input  logic [NUM_PORTS-1:0][WIDTH-1:0] i_data,
    output logic                            o_valid,
    input  logic                            i_ready,
    output logic [    WIDTH-1:0]            o_data
);

  logic                       out_ready;
  logic                       push;
  logic [          WIDTH-1:0] push_data;
  logic [         PORT_W-1:0] last_r;
  logic [         PORT_W-1:0] pick;
  logic [      NUM_PORTS-1:0] after_last;
  logic [      NUM_PORTS-1:0] waiting_after;
  logic [      NUM_PORTS-1:0] grant;
  logic                       found;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEPTH+1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [NUM_PORTS-1:0] lowest_one(input logic [NUM_PORTS-1:0] bits);
    return bits & (~bits + NUM_PORTS'(1));
  endfunction

  // round robin after the last port served
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      after_last[port] = PORT_W'(port) > last_r;
    end
  end

  assign waiting_after = i_valid & after_last;
  assign grant = (waiting_after != '0) ? lowest_one(waiting_after) : lowest_one(i_valid);
  assign found = i_valid != '0;

  always_comb begin
    pick      = '0;
    push_data = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant[port]) begin
        pick      = pick | PORT_W'(port);
        push_data = push_data | i_data[port];
      end
    end
  end

  assign push = found && out_ready;
  assign o_ready = push ? grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= PORT_W'(NUM_PORTS - 1);
    end else if (push) begin
      last_r <= pick;
    end
  end

  fz_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(out_ready),
      .i_data (push_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(out_count)
  );

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(o_ready))
  else $error("fz_ts_merge: more than one port served");

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (in_reset) found |-> $onehot(grant))
  else $error("fz_ts_merge: grant not one-hot");

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (in_reset) (o_ready & ~i_valid) == '0)
  else $error("fz_ts_merge: served a port without data");

  // reference queue of the items taken, also proved at two and three ports
  localparam int MODEL_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] model_data[DEPTH];
  logic [MODEL_W-1:0] model_head_r;
  logic [MODEL_W-1:0] model_tail_r;
  logic [COUNT_W-1:0] model_count_r;
  logic model_pop;
  logic [NUM_PORTS-1:0][COUNT_W:0] model_wait_r;
  logic model_wait_long;

  assign model_pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_head_r  <= '0;
      model_tail_r  <= '0;
      model_count_r <= '0;
    end else begin
      if (push) begin
        model_data[model_tail_r] <= push_data;
        model_tail_r <= (model_tail_r == MODEL_W'(DEPTH - 1)) ? '0 : model_tail_r + 1'b1;
      end
      if (model_pop) begin
        model_head_r <= (model_head_r == MODEL_W'(DEPTH - 1)) ? '0 : model_head_r + 1'b1;
      end
      model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(model_pop);
    end
  end

  // items taken from other ports while a port waits
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n || !i_valid[port] || o_ready[port]) begin
        model_wait_r[port] <= '0;
      end else if (push) begin
        model_wait_r[port] <= model_wait_r[port] + 1'b1;
      end
    end
  end

  always_comb begin
    model_wait_long = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (int'(model_wait_r[port]) >= NUM_PORTS) begin
        model_wait_long = 1'b1;
      end
    end
  end

  a_order :
  assert property (@(posedge i_clk) disable iff (in_reset)
    !model_pop || (o_data === model_data[model_head_r]))
  else $error("fz_ts_merge: item out of order, lost or repeated");

  a_serve :
  assert property (@(posedge i_clk) disable iff (in_reset)
    !i_rst_n || (((o_ready != '0) == (found && (model_count_r != COUNT_W'(DEPTH)))) && !model_wait_long))
  else $error("fz_ts_merge: item not taken while the queue had room, or a port passed over");
`endif

endmodule
