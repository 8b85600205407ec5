// two free clocks and one symbolic value: the destination shows it only once the source held it
module fz_cdc_hold_formal #(
    parameter int WIDTH = 3
) (
    input logic             i_src_clk,
    input logic             i_src_rst_n,
    input logic [WIDTH-1:0] i_src_data,
    input logic             i_dst_clk,
    input logic             i_dst_rst_n,
    input logic [WIDTH-1:0] i_value
);

  localparam logic [WIDTH-1:0] RESET_VALUE = WIDTH'(5);

  logic [WIDTH-1:0] o_dst_data;
  logic             o_dst_valid;
  logic             o_dst_update;

  fz_cdc_hold #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .i_src_clk,
      .i_src_rst_n,
      .i_src_data,
      .i_dst_clk,
      .i_dst_rst_n,
      .o_dst_data,
      .o_dst_valid,
      .o_dst_update
  );

  // the symbolic value never changes
  logic [WIDTH-1:0] value_past;
  logic             armed;

  for (genvar i = 0; i < WIDTH; i++) begin : g_value
    fz_formal_past u_past (
        .i_value(i_value[i]),
        .o_past (value_past[i])
    );
  end

  fz_formal_past u_armed (
      .i_value(1'b1),
      .o_past (armed)
  );

  always_comb begin
    if (armed) assume (i_value == value_past);
  end

  // both sides in reset for their first three edges
  logic [1:0] src_edges_r = '0;
  logic [1:0] dst_edges_r = '0;
  logic starting;

  always_ff @(posedge i_src_clk) begin
    if (src_edges_r != 2'd3) src_edges_r <= src_edges_r + 1'b1;
  end

  always_ff @(posedge i_dst_clk) begin
    if (dst_edges_r != 2'd3) dst_edges_r <= dst_edges_r + 1'b1;
  end

  assign starting = src_edges_r != 2'd3 || dst_edges_r != 2'd3;

  always_comb begin
    if (starting) assume (!i_src_rst_n && !i_dst_rst_n);
  end

  // the value was on the source input at a source edge
  logic seen_r = 1'b0;

  always_ff @(posedge i_src_clk) begin
    if (i_src_data == i_value) seen_r <= 1'b1;
  end

  always_ff @(posedge i_dst_clk) begin
    if (!starting && o_dst_data == i_value) begin
      assert (seen_r || (!o_dst_valid && i_value == RESET_VALUE));
    end
  end

endmodule
