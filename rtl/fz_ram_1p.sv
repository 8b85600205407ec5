module fz_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // arrays up to this size stay in flops
  localparam int FLOP_BITS_MAX = 4096;

  // macro choice, smallest total area of whole tiles
  localparam int NUM_MACROS = 5;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{64, 128, 256, 256, 2048};
  localparam int MACRO_WIDTH[NUM_MACROS] = '{256, 64, 64, 32, 39};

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
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem[i_addr];
      end
`ifndef SYNTHESIS
      // read data is defined only in the cycle after a read
      if (!i_en || i_we) begin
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

    logic [ROWS-1:0] row_en;
    logic [ROW_W-1:0] row_sel_r;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [2**ROW_W-1:0][COLS*TILE_WIDTH-1:0] row_rdata;
    logic [COLS*TILE_WIDTH-1:0] wdata_wide;

    assign tile_addr  = TILE_ADDR_W'(i_addr);
    assign wdata_wide = (COLS * TILE_WIDTH)'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      if (ROWS > 1) begin : g_sel
        assign row_en[row] = i_en && (i_addr[ADDR_W-1:TILE_ADDR_W] == (ADDR_W - TILE_ADDR_W)'(row));
      end else begin : g_one
        assign row_en[row] = i_en;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_rdata;
        logic [TILE_WIDTH-1:0] tile_wdata;

        assign tile_wdata = wdata_wide[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (MACRO == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[row]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 1) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[row]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 2) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[row]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 3) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[row]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[row]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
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
        if (i_en && !i_we) begin
          row_sel_r <= i_addr[ADDR_W-1:TILE_ADDR_W];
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
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem[i_addr];
      end else begin
        rdata_r <= 'x;
      end
    end

    assign o_rdata = rdata_r;
`endif
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("fz_ram_1p: address %0d past depth %0d", i_addr, DEPTH);

  a_controls_known :
  assert property (@(posedge i_clk) !$isunknown(i_en) && (!i_en || !$isunknown({i_we, i_addr})))
  else $error("fz_ram_1p: unknown enable, write or address");
`endif

endmodule
