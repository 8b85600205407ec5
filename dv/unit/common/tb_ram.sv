module tb_ram;

  localparam int NUM_CONFIGS = 3;
  localparam int CONFIG_WIDTH[NUM_CONFIGS] = '{24, 100, 64};
  localparam int CONFIG_DEPTH[NUM_CONFIGS] = '{40, 300, 128};
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic clk;
  int   seed;
  int   cycle;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait (cycle == CYCLES);
    $display("tb_ram: %0d checks passed", checks);
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ram: watchdog expired");
  end

  for (genvar config_index = 0; config_index < NUM_CONFIGS; config_index++) begin : g_config
    localparam int WIDTH = CONFIG_WIDTH[config_index];
    localparam int DEPTH = CONFIG_DEPTH[config_index];
    localparam int ADDR_W = $clog2(DEPTH);

    // one-port
    logic single_en;
    logic single_we;
    logic [ADDR_W-1:0] single_addr;
    logic [WIDTH-1:0] single_wdata;
    logic [WIDTH-1:0] single_rdata;
    logic [WIDTH-1:0] single_model[DEPTH];
    logic [DEPTH-1:0] single_written;
    logic single_expect;
    logic [WIDTH-1:0] single_expected;

    // one read, one write
    logic dual_we;
    logic [ADDR_W-1:0] dual_waddr;
    logic [WIDTH-1:0] dual_wdata;
    logic dual_re;
    logic [ADDR_W-1:0] dual_raddr;
    logic [WIDTH-1:0] dual_rdata;
    logic [WIDTH-1:0] dual_model[DEPTH];
    logic [DEPTH-1:0] dual_written;
    logic dual_expect;
    logic [WIDTH-1:0] dual_expected;

    fz_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_single (
        .i_clk  (clk),
        .i_en   (single_en),
        .i_we   (single_we),
        .i_addr (single_addr),
        .i_wdata(single_wdata),
        .o_rdata(single_rdata)
    );

    fz_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dual (
        .i_clk  (clk),
        .i_we   (dual_we),
        .i_waddr(dual_waddr),
        .i_wdata(dual_wdata),
        .i_re   (dual_re),
        .i_raddr(dual_raddr),
        .o_rdata(dual_rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'($urandom());
      end
      return word;
    endfunction

    initial begin
      single_en = 1'b0;
      single_we = 1'b0;
      single_addr = '0;
      single_wdata = '0;
      dual_we = 1'b0;
      dual_re = 1'b0;
      dual_waddr = '0;
      dual_raddr = '0;
      dual_wdata = '0;
      single_expect = 1'b0;
      dual_expect = 1'b0;
      forever begin
        @(negedge clk);
        single_en = $urandom_range(0, 3) != 0;
        single_we = $urandom_range(0, 1);
        single_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
        single_wdata = random_word();
        dual_we = $urandom_range(0, 1);
        dual_re = $urandom_range(0, 3) != 0;
        dual_waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
        dual_raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
        dual_wdata = random_word();
      end
    end

    // read data is defined only in the cycle after a read, and not for a read that meets a write
    always @(posedge clk) begin
      if (single_expect) begin
        checks++;
        if (single_rdata !== single_expected) begin
          $error("tb_ram[%0d]: one-port read %h, model %h", config_index, single_rdata,
                 single_expected);
        end
      end
      if (dual_expect) begin
        checks++;
        if (dual_rdata !== dual_expected) begin
          $error("tb_ram[%0d]: two-port read %h, model %h", config_index, dual_rdata,
                 dual_expected);
        end
      end
      single_expect <= 1'b0;
      dual_expect   <= 1'b0;
      if (cycle == 0) begin
        single_written <= '0;
        dual_written   <= '0;
      end else begin
        if (single_en && single_we) begin
          single_model[single_addr]   <= single_wdata;
          single_written[single_addr] <= 1'b1;
        end
        if (single_en && !single_we && single_written[single_addr]) begin
          single_expect   <= 1'b1;
          single_expected <= single_model[single_addr];
        end
        if (dual_we) begin
          dual_model[dual_waddr]   <= dual_wdata;
          dual_written[dual_waddr] <= 1'b1;
        end
        if (dual_re && dual_written[dual_raddr] && !(dual_we && dual_waddr == dual_raddr)) begin
          dual_expect   <= 1'b1;
          dual_expected <= dual_model[dual_raddr];
        end
      end
    end
  end

endmodule
