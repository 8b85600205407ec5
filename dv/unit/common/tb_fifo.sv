module tb_fifo;

  localparam int NUM_CONFIGS = 3;
  localparam int CONFIG_WIDTH[NUM_CONFIGS] = '{16, 72, 40};
  localparam int CONFIG_DEPTH[NUM_CONFIGS] = '{8, 100, 5};
  localparam int CYCLES = 30000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int STALL_LIMIT = 4;

  logic clk;
  logic rst_n;
  int   seed;
  int   cycle;
  int   checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reset at start and now and then in mid-traffic
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < CYCLES) begin
      @(negedge clk);
      if ($urandom_range(0, 2999) == 0) begin
        rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display("tb_fifo: %0d checks passed", checks);
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_fifo: watchdog expired");
  end

  for (genvar config_index = 0; config_index < NUM_CONFIGS; config_index++) begin : g_config
    localparam int WIDTH = CONFIG_WIDTH[config_index];
    localparam int DEPTH = CONFIG_DEPTH[config_index];
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic in_valid;
    logic in_ready;
    logic [WIDTH-1:0] in_data;
    logic out_valid;
    logic out_ready;
    logic [WIDTH-1:0] out_data;
    logic [COUNT_W-1:0] count;
    logic [WIDTH-1:0] model[$];
    logic [WIDTH-1:0] held_data;
    logic held;
    int push_percent;
    int pop_percent;
    int stall;

    fz_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'($urandom());
      end
      return word;
    endfunction

    // stimulus between edges, with fill and drain phases
    initial begin
      in_valid = 1'b0;
      out_ready = 1'b0;
      in_data = '0;
      push_percent = 50;
      pop_percent = 50;
      forever begin
        @(negedge clk);
        if (cycle % 700 == 0) begin
          push_percent = $urandom_range(10, 100);
          pop_percent  = $urandom_range(10, 100);
        end
        in_valid  = ($urandom_range(1, 100) <= push_percent);
        in_data   = random_word();
        out_ready = ($urandom_range(1, 100) <= pop_percent);
      end
    end

    // scoreboard
    always @(posedge clk) begin
      if (!rst_n) begin
        if (out_valid !== 1'b0 || in_ready !== 1'b0) begin
          $error("tb_fifo[%0d]: handshake open in reset", config_index);
        end
        model.delete();
        held  <= 1'b0;
        stall <= 0;
      end else begin
        checks++;
        if (count !== COUNT_W'(model.size())) begin
          $error("tb_fifo[%0d]: count %0d, model %0d", config_index, count, model.size());
        end
        if (in_ready !== (model.size() < DEPTH)) begin
          $error("tb_fifo[%0d]: ready %b with %0d of %0d", config_index, in_ready, model.size(),
                 DEPTH);
        end
        if (out_valid && model.size() == 0) begin
          $error("tb_fifo[%0d]: valid while empty", config_index);
        end
        if (out_valid && model.size() != 0 && out_data !== model[0]) begin
          $error("tb_fifo[%0d]: head %h, model %h", config_index, out_data, model[0]);
        end
        if (held && (!out_valid || out_data !== held_data)) begin
          $error("tb_fifo[%0d]: output changed before ready", config_index);
        end
        stall <= (model.size() != 0 && !out_valid) ? stall + 1 : 0;
        if (stall > STALL_LIMIT) begin
          $error("tb_fifo[%0d]: head not shown after %0d cycles", config_index, stall);
        end
        held <= out_valid && !out_ready;
        held_data <= out_data;
        if (out_valid && out_ready) begin
          void'(model.pop_front());
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end
      end
    end
  end

endmodule
