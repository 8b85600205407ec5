// fz_sync for two-clock proofs: a bit that changed in the step before a receiving edge may be
// taken at its old or its new value, as a first flop that goes metastable resolves either way
module fz_sync #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  logic [WIDTH-1:0] previous;
  logic [WIDTH-1:0] late;
  logic [WIDTH-1:0] changing;
  logic [WIDTH-1:0] taken;
  logic [WIDTH-1:0] meta_r;
  logic [WIDTH-1:0] sync_r;

  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    fz_formal_past u_past (
        .i_value(i_async[i]),
        .o_past (previous[i])
    );
    fz_formal_free u_late (.o_value(late[i]));
  end

  assign changing = i_async ^ previous;
  assign taken = (changing & late & previous) | (~(changing & late) & i_async);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= taken;
      sync_r <= meta_r;
    end
  end

  assign o_sync = sync_r;

  // a Gray pointer, which the proof names by its width, changes one bit at a time or is cleared
  // whole in a flush; a bundle of levels may change in several bits at once
`ifdef FZ_FORMAL_GRAY_WIDTH
  localparam int GRAY_WIDTH = `FZ_FORMAL_GRAY_WIDTH;
`else
  localparam int GRAY_WIDTH = 0;
`endif

  if (WIDTH == GRAY_WIDTH) begin : g_gray
    logic armed;
    fz_formal_past u_armed (
        .i_value(1'b1),
        .o_past (armed)
    );
    always_comb begin
      if (armed) assert ($countones(changing) <= 1 || i_async == '0);
    end
  end

endmodule
