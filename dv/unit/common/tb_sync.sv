module tb_sync;

  localparam int WIDTH = 4;
  localparam logic [WIDTH-1:0] RESET_VALUE = 4'b1010;
  localparam int CYCLES = 5000;

  logic clk;
  logic rst_n;
  logic [WIDTH-1:0] async_in;
  logic [WIDTH-1:0] sync_out;
  logic [WIDTH-1:0] history[2];
  int seed;
  int cycle;
  int checks;
  int since_reset;

  fz_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_async(async_in),
      .o_sync (sync_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // input changes away from the clock edge, reset now and then
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    async_in = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < CYCLES) begin
      #($urandom_range(1, 9));
      async_in = WIDTH'($urandom());
      @(negedge clk);
      if ($urandom_range(0, 199) == 0) rst_n = 1'b0;
      else rst_n = 1'b1;
    end
    $display("tb_sync: %0d checks passed", checks);
    $finish;
  end

  // each bit appears two edges after it was sampled
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLES + 100) $fatal(1, "tb_sync: watchdog expired");
    if (!rst_n) begin
      since_reset <= 0;
    end else begin
      since_reset <= since_reset + 1;
      checks++;
      if (since_reset == 0 && sync_out !== RESET_VALUE) begin
        $error("tb_sync: %b after reset, expected %b", sync_out, RESET_VALUE);
      end
      if (since_reset >= 2 && sync_out !== history[1]) begin
        $error("tb_sync: %b, expected %b", sync_out, history[1]);
      end
    end
    history[0] <= async_in;
    history[1] <= history[0];
  end

endmodule
