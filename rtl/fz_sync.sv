module fz_sync #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  // each bit is synchronized on its own, so a multi-bit input must be gray coded or held stable
  (* async_reg = "true" *)logic [WIDTH-1:0] meta_r;
  (* async_reg = "true" *)logic [WIDTH-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= i_async;
      sync_r <= meta_r;
    end
  end

  assign o_sync = sync_r;

`ifndef SYNTHESIS
  a_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> o_sync == RESET_VALUE)
  else $error("fz_sync: output not at reset value after reset");
`endif

endmodule
