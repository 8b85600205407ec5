// The ASAP7 memory macros have no simulation models. For gate-level runs of a laid-out netlist,
// each macro name stands for the RAM wrapper's own behavioural model at the macro's size, so the
// netlist's memories behave exactly as the source's do in simulation.

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  fz_ram_1p #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  fz_ram_1p #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  fz_ram_1p #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  fz_ram_1p #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  fz_ram_1p #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_model (
      .i_clk  (clk),
      .i_en   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  fz_ram_1r1w #(
      .WIDTH(46),
      .DEPTH(32)
  ) u_model (
      .i_clk  (wclk),
      .i_we   (wen_in),
      .i_waddr(waddr_in),
      .i_wdata(wdata_in),
      .i_re   (ren_in),
      .i_raddr(raddr_in),
      .o_rdata(rdata_out)
  );

  // the model writes whole words, as the wrapper asks for
  a_whole_words :
  assert property (@(posedge wclk) wen_in |-> &wmask_in)
  else $error("fakeregfile_32x46: write with a partial mask %h", wmask_in);

endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  fz_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_model (
      .i_clk  (wclk),
      .i_we   (wen_in),
      .i_waddr(waddr_in),
      .i_wdata(wdata_in),
      .i_re   (ren_in),
      .i_raddr(raddr_in),
      .o_rdata(rdata_out)
  );

  // the model writes whole words, as the wrapper asks for
  a_whole_words :
  assert property (@(posedge wclk) wen_in |-> &wmask_in)
  else $error("fakeregfile_64x64: write with a partial mask %h", wmask_in);

endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  fz_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .i_clk  (wclk),
      .i_we   (wen_in),
      .i_waddr(waddr_in),
      .i_wdata(wdata_in),
      .i_re   (ren_in),
      .i_raddr(raddr_in),
      .o_rdata(rdata_out)
  );

  // the model writes whole words, as the wrapper asks for
  a_whole_words :
  assert property (@(posedge wclk) wen_in |-> &wmask_in)
  else $error("fakeregfile_128x64: write with a partial mask %h", wmask_in);

endmodule
