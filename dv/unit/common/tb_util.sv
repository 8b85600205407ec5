module tb_util;
  import fz_util_pkg::*;

  localparam int MESSAGES = 400;

  int seed;
  int checks;
  logic [31:0] table_crc[256];

  // table-driven reference built from the normal form of the polynomial
  function automatic logic [31:0] reflect32(input logic [31:0] value);
    logic [31:0] result;
    for (int bit_index = 0; bit_index < 32; bit_index++) result[bit_index] = value[31-bit_index];
    return result;
  endfunction

  function automatic logic [7:0] reflect8(input logic [7:0] value);
    logic [7:0] result;
    for (int bit_index = 0; bit_index < 8; bit_index++) result[bit_index] = value[7-bit_index];
    return result;
  endfunction

  function automatic logic [31:0] reference_crc(input logic [7:0] message[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (message[index]) begin
      crc = (crc << 8) ^ table_crc[crc[31:24]^reflect8(message[index])];
    end
    return ~reflect32(crc);
  endfunction

  function automatic logic [15:0] reference_ones_add(input logic [15:0] a, input logic [15:0] b);
    int unsigned sum;
    sum = int'(a) + int'(b);
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    return 16'(sum);
  endfunction

  initial begin
    logic [7:0] message[$];
    logic [31:0] state;
    logic [63:0] data;
    logic [3:0] count;
    int position;
    logic [31:0] fcs;
    logic [15:0] a;
    logic [15:0] b;
    logic [31:0] wide;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int index = 0; index < 256; index++) begin
      logic [31:0] entry;
      entry = 32'(index) << 24;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        entry = entry[31] ? ((entry << 1) ^ 32'h04C1_1DB7) : (entry << 1);
      end
      table_crc[index] = entry;
    end

    // check value of the standard
    message = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    if (reference_crc(message) !== 32'hCBF4_3926) $fatal(1, "tb_util: reference model is wrong");
    state = CRC32_INIT;
    state =
        fz_crc32_step(state, {8'h0, 8'h38, 8'h37, 8'h36, 8'h35, 8'h34, 8'h33, 8'h32, 8'h31}, 4'd8);
    state = fz_crc32_step(state, {56'h0, 8'h39}, 4'd1);
    checks++;
    if (fz_crc32_fcs(state) !== 32'hCBF4_3926)
      $error("tb_util: check value %h", fz_crc32_fcs(state));

    // random messages in random steps, then the residue over message and fcs
    for (int message_index = 0; message_index < MESSAGES; message_index++) begin
      message.delete();
      repeat ($urandom_range(1, 200)) message.push_back(8'($urandom()));
      state = CRC32_INIT;
      position = 0;
      while (position < message.size()) begin
        count = 4'($urandom_range(1, 8));
        if (position + int'(count) > message.size()) count = 4'(message.size() - position);
        data = {$urandom(), $urandom()};
        for (int byte_index = 0; byte_index < int'(count); byte_index++) begin
          data[byte_index*8+:8] = message[position+byte_index];
        end
        state = fz_crc32_step(state, data, count);
        position += int'(count);
      end
      fcs = fz_crc32_fcs(state);
      checks++;
      if (fcs !== reference_crc(message)) begin
        $error("tb_util: crc %h, reference %h, %0d bytes", fcs, reference_crc(message),
               message.size());
      end
      state = fz_crc32_step(state, {32'h0, fcs}, 4'd4);
      checks++;
      if (state !== CRC32_RESIDUE) $error("tb_util: residue %h", state);
    end

    // ones' complement arithmetic
    for (int trial = 0; trial < 20000; trial++) begin
      a = 16'($urandom());
      b = 16'($urandom());
      if (trial < 4) begin
        a = (trial[0]) ? 16'hFFFF : 16'h0000;
        b = (trial[1]) ? 16'hFFFF : 16'h0001;
      end
      wide = $urandom();
      checks += 3;
      if (fz_ones_add(a, b) !== reference_ones_add(a, b)) $error("tb_util: %h + %h", a, b);
      if (fz_ones_sub(a, b) !== reference_ones_add(a, ~b)) $error("tb_util: %h - %h", a, b);
      if (fz_ones_fold(wide) !== reference_ones_add(wide[31:16], wide[15:0])) begin
        $error("tb_util: fold %h", wide);
      end
    end

    $display("tb_util: %0d checks passed", checks);
    $finish;
  end

  // watchdog
  initial begin
    #1000000;
    $fatal(1, "tb_util: watchdog expired");
  end

endmodule
