module fz_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // arrays up to this size stay in flops
  localparam int FLOP_BITS_MAX = 4096;

  // macro choice, smallest total area of whole tiles
  localparam int NUM_MACROS = 3;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{32, 64, 128};
  localparam int MACRO_WIDTH[NUM_MACROS] = '{46, 64, 64};

  function automatic int pick_macro();
    int best_bits;
    int bits;
    int best;
    best = 0;
    best_bits = 0;
    for (int m = 0; m < NUM_MACROS; m++) begin
      bits = ((DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m]) * ((WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m])
          * MACRO_DEPTH[m] * MACRO_WIDTH[m];
      if (m == 0 || bits < best_bits) begin
        best = m;
        best_bits = bits;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
`ifndef SYNTHESIS
      // a read that meets a write to its address, or no read, leaves the data undefined
      if (!i_re || (i_we && i_waddr == i_raddr)) begin
        rdata_r <= 'x;
      end
`endif
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
`ifdef SYNTHESIS
    localparam int MACRO = pick_macro();
    localparam int TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0] row_we;
    logic [ROWS-1:0] row_re;
    logic [ROW_W-1:0] row_sel_r;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [2**ROW_W-1:0][COLS*TILE_WIDTH-1:0] row_rdata;
    logic [COLS*TILE_WIDTH-1:0] wdata_wide;

    assign tile_waddr = TILE_ADDR_W'(i_waddr);
    assign tile_raddr = TILE_ADDR_W'(i_raddr);
    assign wdata_wide = (COLS * TILE_WIDTH)'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      if (ROWS > 1) begin : g_sel
        assign row_we[row] = i_we && (i_waddr[ADDR_W-1:TILE_ADDR_W] == (ADDR_W - TILE_ADDR_W)'(row));
        assign row_re[row] = i_re && (i_raddr[ADDR_W-1:TILE_ADDR_W] == (ADDR_W - TILE_ADDR_W)'(row));
      end else begin : g_one
        assign row_we[row] = i_we;
        assign row_re[row] = i_re;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_rdata;
        logic [TILE_WIDTH-1:0] tile_wdata;

        assign tile_wdata = wdata_wide[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (MACRO == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re[row]),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (row_we[row]),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re[row]),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (row_we[row]),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re[row]),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (row_we[row]),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end
      end
    end

    // read row select
    if (2 ** ROW_W > ROWS) begin : g_pad
      assign row_rdata[2**ROW_W-1:ROWS] = '0;
    end

    if (ROWS > 1) begin : g_row_sel
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          row_sel_r <= i_raddr[ADDR_W-1:TILE_ADDR_W];
        end
      end
    end else begin : g_no_row_sel
      assign row_sel_r = '0;
    end

    assign o_rdata = WIDTH'(row_rdata[row_sel_r]);
`else
    // the macros have no simulation models, so this model stands in for them
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re && !(i_we && i_waddr == i_raddr)) begin
        rdata_r <= mem[i_raddr];
      end else begin
        rdata_r <= 'x;
      end
    end

    assign o_rdata = rdata_r;
`endif
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH))
  else $error("fz_ram_1r1w: write address %0d past depth %0d", i_waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH))
  else $error("fz_ram_1r1w: read address %0d past depth %0d", i_raddr, DEPTH);

  a_controls_known :
  assert property (@(posedge i_clk) !$isunknown({i_we, i_re}))
  else $error("fz_ram_1r1w: unknown enable");
`endif

endmodule
