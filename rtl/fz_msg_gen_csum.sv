module fz_msg_gen_csum
  import fz_pkg::*;
  import fz_cpu_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  logic          [       SLOT_W-1:0] i_slot,
    input  logic          [IMAGE_BYTES*8-1:0] i_image,
    input  fz_gen_encap_e                     i_encap,
    input  logic          [              1:0] i_vlans,
    input  logic          [             15:0] i_udp_len,
    output logic                              o_valid,
    output logic          [       SLOT_W-1:0] o_slot,
    output logic          [             15:0] o_ip_csum,
    output logic          [             15:0] o_udp_csum
);

  localparam int GROUPS = IMAGE_WORDS / 4;
  localparam int IP_GROUPS = 4;
  localparam int IP_FIRST_WORD = 7;
  localparam int IP_HEADER_WORDS = IPV4_HEADER_LEN / 2;

  // checksum words of the image
  logic [IMAGE_WORDS-1:0][15:0] words;
  logic [IMAGE_WORDS-1:0] udp_mask;
  logic [IMAGE_WORDS-1:0] ip_mask;
  logic [4:0] ip_first;
  logic [5:0] udp_first;

  always_comb begin
    for (int w = 0; w < IMAGE_WORDS; w++) begin
      words[w] = {i_image[16*w+:8], i_image[16*w+8+:8]};
    end
    ip_first  = 5'(IP_FIRST_WORD) + {2'b00, i_vlans, 1'b0};
    udp_first = 6'(IP_FIRST_WORD + 4) + {3'b000, i_vlans, 1'b0};
    for (int w = 0; w < IMAGE_WORDS; w++) begin
      ip_mask[w] = (i_encap == GEN_ENCAP_IPV4) && (w >= int'(ip_first))
          && (w < int'(ip_first) + IP_HEADER_WORDS);
      udp_mask[w] = (i_encap == GEN_ENCAP_IPV6) && (w >= int'(udp_first));
    end
  end

  // stage 0, masked words, so the slot read and the adders sit in different cycles
  logic                         s0_valid_r;
  logic [     SLOT_W-1:0]       s0_slot_r;
  logic [           15:0]       s0_udp_len_r;
  logic [IMAGE_WORDS-1:0][15:0] s0_udp_r;
  logic [IP_GROUPS*4-1:0][15:0] s0_ip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_slot_r <= i_slot;
    s0_udp_len_r <= i_udp_len;
    for (int w = 0; w < IMAGE_WORDS; w++) begin
      s0_udp_r[w] <= udp_mask[w] ? words[w] : 16'h0;
    end
    for (int w = 0; w < IP_GROUPS * 4; w++) begin
      s0_ip_r[w] <= ip_mask[IP_FIRST_WORD+w] ? words[IP_FIRST_WORD+w] : 16'h0;
    end
  end

  // stage 1, sums of four words
  logic                       s1_valid_r;
  logic [   SLOT_W-1:0]       s1_slot_r;
  logic [         15:0]       s1_udp_len_r;
  logic [   GROUPS-1:0][17:0] s1_udp_r;
  logic [IP_GROUPS-1:0][17:0] s1_ip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_slot_r <= s0_slot_r;
    s1_udp_len_r <= s0_udp_len_r;
    for (int g = 0; g < GROUPS; g++) begin
      s1_udp_r[g] <= 18'(s0_udp_r[4*g]) + 18'(s0_udp_r[4*g+1]) + 18'(s0_udp_r[4*g+2])
          + 18'(s0_udp_r[4*g+3]);
    end
    for (int g = 0; g < IP_GROUPS; g++) begin
      s1_ip_r[g] <= 18'(s0_ip_r[4*g]) + 18'(s0_ip_r[4*g+1]) + 18'(s0_ip_r[4*g+2])
          + 18'(s0_ip_r[4*g+3]);
    end
  end

  // stage 2
  logic                    s2_valid_r;
  logic [SLOT_W-1:0]       s2_slot_r;
  logic [      15:0]       s2_udp_len_r;
  logic [       3:0][19:0] s2_udp_r;
  logic [      19:0]       s2_ip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_slot_r <= s1_slot_r;
    s2_udp_len_r <= s1_udp_len_r;
    for (int g = 0; g < 4; g++) begin
      s2_udp_r[g] <= 20'(s1_udp_r[4*g]) + 20'(s1_udp_r[4*g+1]) + 20'(s1_udp_r[4*g+2])
          + 20'(s1_udp_r[4*g+3]);
    end
    s2_ip_r <= 20'(s1_ip_r[0]) + 20'(s1_ip_r[1]) + 20'(s1_ip_r[2]) + 20'(s1_ip_r[3]);
  end

  // stage 3, pseudo-header length and next header join the udp sum
  logic              s3_valid_r;
  logic [SLOT_W-1:0] s3_slot_r;
  logic [      21:0] s3_udp_r;
  logic [      16:0] s3_ip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_slot_r <= s2_slot_r;
    s3_udp_r <= 22'(s2_udp_r[0]) + 22'(s2_udp_r[1]) + 22'(s2_udp_r[2]) + 22'(s2_udp_r[3])
        + 22'(s2_udp_len_r) + 22'(IP_PROTO_UDP);
    s3_ip_r <= 17'(s2_ip_r[15:0]) + 17'(s2_ip_r[19:16]);
  end

  // stage 4, first fold
  logic              s4_valid_r;
  logic [SLOT_W-1:0] s4_slot_r;
  logic [      16:0] s4_udp_r;
  logic [      15:0] s4_ip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_slot_r <= s3_slot_r;
    s4_udp_r  <= 17'(s3_udp_r[15:0]) + 17'(s3_udp_r[21:16]);
    s4_ip_r   <= ~(s3_ip_r[15:0] + 16'(s3_ip_r[16]));
  end

  // stage 5, second fold, a computed zero goes out as 0xffff
  logic [15:0] udp_sum;

  assign udp_sum = s4_udp_r[15:0] + 16'(s4_udp_r[16]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_slot <= s4_slot_r;
    o_ip_csum <= s4_ip_r;
    o_udp_csum <= (udp_sum == 16'hFFFF) ? 16'hFFFF : ~udp_sum;
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (in_reset) !$isunknown({i_valid, o_valid}))
  else $error("fz_msg_gen_csum: unknown valid");

  a_latency :
  assert property (@(posedge i_clk) disable iff (in_reset) i_valid |-> ##6 (o_valid && o_slot == $past(
      i_slot, 6
  )))
  else $error("fz_msg_gen_csum: result out of step");
`endif

endmodule
