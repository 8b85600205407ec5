package fz_util_pkg;

  // ieee 802.3 crc-32, reflected, state kept uncomplemented between steps
  localparam logic [31:0] CRC32_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC32_RESIDUE = 32'hDEBB_20E3;

  // byte 0 (data[7:0]) goes first, and only bytes below count are taken (count 1 to 8)
  function automatic logic [31:0] fz_crc32_step(input logic [31:0] state, input logic [63:0] data,
                                                input logic [3:0] count);
    logic [31:0] crc;
    crc = state;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      if (byte_index < int'(count)) begin
        crc = crc ^ {24'h0, data[byte_index*8+:8]};
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? ((crc >> 1) ^ CRC32_POLY) : (crc >> 1);
        end
      end
    end
    return crc;
  endfunction

  // frame check sequence as sent, bytes in wire order from fcs[7:0]
  function automatic logic [31:0] fz_crc32_fcs(input logic [31:0] state);
    return ~state;
  endfunction

  // ones' complement sum, end-around carry
  function automatic logic [15:0] fz_ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'h0, sum[16]};
  endfunction

  // fold a 32-bit partial sum to 16 bits
  function automatic logic [15:0] fz_ones_fold(input logic [31:0] value);
    return fz_ones_add(value[31:16], value[15:0]);
  endfunction

  // ones' complement difference a - b
  function automatic logic [15:0] fz_ones_sub(input logic [15:0] a, input logic [15:0] b);
    return fz_ones_add(a, ~b);
  endfunction

endpackage
