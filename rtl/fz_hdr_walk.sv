module fz_hdr_walk
  import fz_pkg::*;
  import fz_util_pkg::*;
#(
    parameter int LANES = 4,
    parameter bit USE_IPV6 = 1'b1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // xgmii word laid out as {data, ctrl}
    input  logic        [9*LANES-1:0] i_word,
    output logic                      o_start,
    output logic                      o_encap_valid,
    output logic                      o_type_valid,
    output logic                      o_corr_room,
    output logic                      o_hdr_valid,
    output fz_ptp_hdr_t               o_hdr,
    output fz_drop_e                  o_early_drop,
    output logic                      o_end,
    output logic                      o_ptp,
    output logic        [       15:0] o_frame_len,
    output logic                      o_fcs_ok,
    output fz_drop_e                  o_drop
);

  localparam int GROUPS = LANES / 4;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORD_W = 15;
  localparam int SECTION_W = 9;
  localparam int OFFSET_W = 8;
  localparam int LENGTH_W = 16;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [7:0] IPV6_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] IPV6_ROUTING = 8'd43;
  localparam logic [7:0] IPV6_FRAGMENT = 8'd44;
  localparam logic [7:0] IPV6_DEST_OPTIONS = 8'd60;
  localparam logic [3:0] IPV4_MIN_IHL = 4'd5;
  localparam logic [3:0] PTP_VERSION = 4'd2;
  localparam int IPV6_HEADER_WORDS = 10;
  localparam int ETH_TYPE_WORD = 3;
  localparam logic [15:0] IPV6_HEADER_LEN = 16'd40;
  localparam logic [15:0] UDP_HEADER_LEN = 16'd8;
  localparam logic [15:0] FCS_LEN = 16'd4;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PREAMBLE,
    ST_ETH,
    ST_IPV4,
    ST_IPV6,
    ST_EXT,
    ST_UDP,
    ST_PTP,
    ST_SKIP
  } walk_state_e;

  typedef struct packed {
    logic [8*LANES-1:0] data;
    logic [LANES-1:0]   ctrl;
  } word_t;

  if (LANES != 4 && LANES != 8) begin : g_lane_count
    $error("fz_hdr_walk: LANES must be 4 or 8");
  end

  // crc step as a fixed xor matrix over {data, state}, so that every bit is one balanced xor tree
  typedef logic [31:0][95:0] crc_matrix_t;

  function automatic crc_matrix_t crc_matrix(input logic [3:0] count);
    crc_matrix_t matrix;
    logic [95:0] unit;
    logic [31:0] column;
    for (int input_bit = 0; input_bit < 96; input_bit++) begin
      unit   = 96'(1) << input_bit;
      column = fz_crc32_step(unit[31:0], unit[95:32], count);
      for (int output_bit = 0; output_bit < 32; output_bit++) begin
        matrix[output_bit][input_bit] = column[output_bit];
      end
    end
    return matrix;
  endfunction

  function automatic logic [31:0] crc_apply(input crc_matrix_t matrix, input logic [31:0] state,
                                            input logic [63:0] data);
    logic [31:0] crc;
    for (int output_bit = 0; output_bit < 32; output_bit++) begin
      crc[output_bit] = ^(matrix[output_bit] &{data, state});
    end
    return crc;
  endfunction

  localparam crc_matrix_t CRC_WORD = crc_matrix(4'(LANES));
  localparam crc_matrix_t CRC_HALF = crc_matrix(4'd4);

  function automatic logic [OFFSET_W-1:0] word_offset(input logic [WORD_W-1:0] word);
    logic [WORD_W+1:0] bytes;
    bytes = {word, 2'b10};
    if (bytes[WORD_W+1:OFFSET_W] != '0) return '1;
    return bytes[OFFSET_W-1:0];
  endfunction

  // registers
  walk_state_e                 state_r;
  walk_state_e                 state_nxt;
  // four-byte steps of the frame so far, one per word at 4 lanes
  logic        [   WORD_W-1:0] word_r;
  logic        [   WORD_W-1:0] word_nxt;
  logic        [SECTION_W-1:0] section_r;
  logic        [SECTION_W-1:0] section_nxt;
  logic        [SECTION_W-1:0] section_last_r;
  logic        [SECTION_W-1:0] section_last_nxt;
  logic        [         15:0] high_lanes_r;
  logic        [         31:0] crc_r;
  logic        [         31:0] crc_nxt;
  fz_ptp_hdr_t                 hdr_r;
  fz_ptp_hdr_t                 hdr_nxt;
  logic                        ptp_r;
  logic                        ptp_nxt;
  logic                        ipv6_r;
  logic                        ipv6_nxt;
  logic        [          7:0] next_header_r;
  logic        [          7:0] next_header_nxt;
  logic        [          3:0] ihl_r;
  logic        [          3:0] ihl_nxt;
  logic        [ OFFSET_W-1:0] ip_off_r;
  logic        [ OFFSET_W-1:0] ip_off_nxt;
  logic        [         16:0] ip_end_r;
  logic        [         16:0] ip_end_nxt;
  logic                        options_r;
  logic                        options_nxt;
  logic                        fragment_r;
  logic                        fragment_nxt;
  logic                        extension_r;
  logic                        extension_nxt;
  logic                        udp_bad_r;
  logic                        udp_bad_nxt;
  logic                        version_bad_r;
  logic                        version_bad_nxt;
  logic                        type_short_r;
  logic                        type_short_nxt;
  logic                        udp_short_r;
  logic                        udp_short_nxt;
  logic                        hdr_done_r;
  logic                        hdr_done_nxt;
  logic                        ptp_placed_r;
  logic                        ptp_placed_nxt;
  logic                        start_r;
  logic                        encap_valid_r;
  logic                        encap_valid_nxt;
  logic                        type_valid_r;
  logic                        corr_room_r;
  logic                        corr_room_nxt;
  logic                        type_valid_nxt;
  logic                        hdr_valid_r;
  logic                        hdr_valid_nxt;

  // end of frame, first stage
  logic                        close_r;
  logic                        close_nxt;
  logic                        close_xgmii_r;
  logic                        close_xgmii_nxt;
  logic                        close_fcs_ok_r;
  logic                        close_fcs_ok_nxt;
  logic        [ LENGTH_W-1:0] close_len_r;
  logic        [ LENGTH_W-1:0] close_len_nxt;
  logic                        close_ptp_r;

  // end of frame, second stage
  logic                        end_r;
  logic                        end_ptp_r;
  logic        [ LENGTH_W-1:0] end_len_r;
  logic                        end_fcs_ok_r;
  fz_drop_e                    end_drop_r;
  fz_drop_e                    end_drop_nxt;

  // word decode
  word_t                       in_word;
  logic                        start_low;
  logic                        start_high;
  logic                        start_char;
  logic                        cut_low;
  logic                        cut_high;
  logic                        in_frame;
  logic                        frame_ends;
  logic                        any_ctrl;
  logic        [   LANE_W-1:0] ctrl_lane;
  logic                        term_char;
  logic        [         63:0] crc_data;
  logic        [         31:0] crc_word;
  logic        [         31:0] crc_upper;
  logic        [         31:0] crc_last;
  logic        [   LENGTH_W:0] length_sum;
  logic        [ LENGTH_W-1:0] bytes_before;
  logic        [ LENGTH_W-1:0] preamble_bytes;

  assign in_word = i_word;
  assign start_low = in_word.ctrl[0] && (in_word.data[7:0] == XGMII_START);
  assign start_high = (LANES == 8) && in_word.ctrl[LANES/2]
      && (in_word.data[8*(LANES/2)+:8] == XGMII_START);
  assign start_char = start_low || start_high;
  assign in_frame = (state_r != ST_IDLE);
  assign any_ctrl = |in_word.ctrl;
  assign frame_ends = in_frame && any_ctrl;

  // at 8 lanes a control character behind a start in its own word ends that frame in its preamble
  assign cut_low = (LANES == 8) && start_low && (in_word.ctrl[LANES-1:1] != '0);
  assign cut_high = (LANES == 8) && start_high && (in_word.ctrl[LANES-1:LANES/2+1] != '0);

  // lowest control lane
  always_comb begin
    ctrl_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (in_word.ctrl[lane]) ctrl_lane = LANE_W'(lane);
    end
  end

  assign term_char = any_ctrl && (in_word.data[8*ctrl_lane+:8] == XGMII_TERM);

  // section words of 4 bytes, the first one completed by lane 1
  logic [GROUPS-1:0][31:0] group_word;

  always_comb begin
    group_word[0] = {high_lanes_r, in_word.data[7:0], in_word.data[15:8]};
    for (int group = 1; group < GROUPS; group++) begin
      group_word[group] = {
        in_word.data[8*(4*group-2)+:8],
        in_word.data[8*(4*group-1)+:8],
        in_word.data[8*(4*group)+:8],
        in_word.data[8*(4*group+1)+:8]
      };
    end
  end

  // crc of the whole word, of its upper half and of the lanes below the ending character
  logic [LANES-1:0][31:0] crc_part;

  assign crc_data  = 64'(in_word.data);
  assign crc_word  = crc_apply(CRC_WORD, crc_r, crc_data);
  assign crc_upper = crc_apply(CRC_HALF, crc_r, 64'(crc_data[63:32]));

  for (genvar count = 0; count < LANES; count++) begin : g_crc_part
    localparam crc_matrix_t CRC_PART = crc_matrix(4'(count));
    assign crc_part[count] = crc_apply(CRC_PART, crc_r, crc_data);
  end

  assign crc_last = crc_part[ctrl_lane];

  // the word count runs one bit past the length so that the length saturates exactly
  assign length_sum = {1'b0, word_r[WORD_W-2:0], 2'b00} + (LENGTH_W + 1)'(ctrl_lane);
  assign bytes_before = (word_r[WORD_W-1] || length_sum[LENGTH_W]) ? '1 : length_sum[LENGTH_W-1:0];

  // a lane-4 start leaves its frame's first bytes in lanes 4 to 7 of the next word
  assign preamble_bytes = (LANES == 8 && ctrl_lane[LANE_W-1]) ? LENGTH_W'(ctrl_lane[LANE_W-2:0]) : '0;

  // one group step, taken once per section word of the input word
  walk_state_e                 state_now;
  logic        [SECTION_W-1:0] section_now;
  logic        [SECTION_W-1:0] section_last_now;
  fz_encap_e                   encap_now;
  logic        [          1:0] vlans_now;
  logic        [         15:0] ip_len_now;
  logic        [         15:0] udp_len_now;
  logic                        ipv6_now;
  logic        [          7:0] next_header_now;
  logic        [          3:0] ihl_now;
  logic        [ OFFSET_W-1:0] ip_off_now;
  logic        [   WORD_W-1:0] group_index;
  logic        [         31:0] section_word;
  logic        [         15:0] ether_type;
  logic                        tag_follows;
  logic                        extension_follows;
  logic                        at_section_last;

  // walk
  always_comb begin
    state_nxt = state_r;
    word_nxt = word_r;
    section_nxt = section_r;
    section_last_nxt = section_last_r;
    crc_nxt = crc_r;
    hdr_nxt = hdr_r;
    ptp_nxt = ptp_r;
    ipv6_nxt = ipv6_r;
    next_header_nxt = next_header_r;
    ihl_nxt = ihl_r;
    ip_off_nxt = ip_off_r;
    ip_end_nxt = ip_end_r;
    options_nxt = options_r;
    fragment_nxt = fragment_r;
    extension_nxt = extension_r;
    udp_bad_nxt = udp_bad_r;
    version_bad_nxt = version_bad_r;
    type_short_nxt = type_short_r;
    udp_short_nxt = udp_short_r;
    hdr_done_nxt = hdr_done_r;
    ptp_placed_nxt = ptp_placed_r;
    encap_valid_nxt = 1'b0;
    type_valid_nxt = 1'b0;
    corr_room_nxt = 1'b0;
    hdr_valid_nxt = 1'b0;
    close_nxt = 1'b0;
    close_xgmii_nxt = 1'b0;
    close_fcs_ok_nxt = 1'b0;
    close_len_nxt = close_len_r;
    state_now = state_r;
    section_now = section_r;
    section_last_now = section_last_r;
    encap_now = hdr_r.encap;
    vlans_now = hdr_r.vlans;
    ip_len_now = hdr_r.ip_len;
    udp_len_now = hdr_r.udp_len;
    ipv6_now = ipv6_r;
    next_header_now = next_header_r;
    ihl_now = ihl_r;
    ip_off_now = ip_off_r;
    group_index = word_r;
    section_word = group_word[0];
    ether_type = section_word[15:0];
    tag_follows = 1'b0;
    extension_follows = 1'b0;
    at_section_last = 1'b0;

    // group steps, taken as though the word were a data word of the frame
    for (int group = 0; group < GROUPS; group++) begin
      state_now = state_nxt;
      section_now = section_nxt;
      section_last_now = section_last_nxt;
      encap_now = hdr_nxt.encap;
      vlans_now = hdr_nxt.vlans;
      ip_len_now = hdr_nxt.ip_len;
      udp_len_now = hdr_nxt.udp_len;
      ipv6_now = ipv6_nxt;
      next_header_now = next_header_nxt;
      ihl_now = ihl_nxt;
      ip_off_now = ip_off_nxt;
      group_index = word_r + WORD_W'(group);
      section_word = group_word[group];
      ether_type = section_word[15:0];
      tag_follows = (vlans_now == 2'd0 && (ether_type == TPID_CTAG || ether_type == TPID_STAG))
          || (vlans_now == 2'd1 && ether_type == TPID_CTAG);
      extension_follows = (next_header_now == IPV6_HOP_BY_HOP) || (next_header_now == IPV6_ROUTING)
          || (next_header_now == IPV6_FRAGMENT) || (next_header_now == IPV6_DEST_OPTIONS);
      at_section_last = (section_now == section_last_now);
      section_nxt = section_now + SECTION_W'(1);

      unique case (state_now)
        ST_ETH: begin
          if (group_index == WORD_W'(ETH_TYPE_WORD) + WORD_W'(vlans_now)) begin
            section_nxt = '0;
            if (tag_follows) begin
              hdr_nxt.vlans = vlans_now + 2'd1;
            end else if (ether_type == ETHERTYPE_PTP) begin
              state_nxt = ST_PTP;
              ptp_nxt = 1'b1;
              encap_valid_nxt = 1'b1;
              hdr_nxt.encap = ENCAP_L2;
              hdr_nxt.ptp_off = word_offset(group_index);
              ptp_placed_nxt = 1'b1;
            end else if (ether_type == ETHERTYPE_IPV4) begin
              state_nxt  = ST_IPV4;
              ip_off_nxt = word_offset(group_index);
            end else if (USE_IPV6 && ether_type == ETHERTYPE_IPV6) begin
              state_nxt  = ST_IPV6;
              ipv6_nxt   = 1'b1;
              ip_off_nxt = word_offset(group_index);
            end else begin
              state_nxt = ST_SKIP;
            end
          end
        end

        ST_IPV4: begin
          if (section_now == 0) begin
            if (section_word[31:28] != 4'd4 || section_word[27:24] < IPV4_MIN_IHL) begin
              state_nxt = ST_SKIP;
            end
            ihl_nxt = section_word[27:24];
            section_last_nxt = SECTION_W'(section_word[27:24]) - SECTION_W'(1);
            options_nxt = (section_word[27:24] != IPV4_MIN_IHL);
            hdr_nxt.ip_len = section_word[15:0];
            ip_end_nxt = {9'd0, ip_off_now} + {1'b0, section_word[15:0]};
          end else if (section_now == 1) begin
            fragment_nxt = section_word[13];
            if (section_word[12:0] != '0) state_nxt = ST_SKIP;
          end else if (section_now == 2) begin
            if (section_word[23:16] != IP_PROTO_UDP) state_nxt = ST_SKIP;
          end
          if (section_now != 0 && at_section_last && state_nxt == ST_IPV4) begin
            state_nxt = ST_UDP;
            section_nxt = '0;
            hdr_nxt.udp_off = word_offset(group_index);
          end
        end

        ST_IPV6: begin
          if (section_now == 0) begin
            if (section_word[31:28] != 4'd6) state_nxt = ST_SKIP;
          end else if (section_now == 1) begin
            hdr_nxt.ip_len = section_word[31:16];
            next_header_nxt = section_word[15:8];
            ip_end_nxt = {9'd0, ip_off_now} + {1'b0, IPV6_HEADER_LEN} + {1'b0, section_word[31:16]};
          end else if (section_now == SECTION_W'(IPV6_HEADER_WORDS - 1)) begin
            section_nxt = '0;
            if (next_header_now == IP_PROTO_UDP) begin
              state_nxt = ST_UDP;
              hdr_nxt.udp_off = word_offset(group_index);
            end else if (extension_follows) begin
              state_nxt = ST_EXT;
              extension_nxt = 1'b1;
            end else begin
              state_nxt = ST_SKIP;
            end
          end
        end

        ST_EXT: begin
          if (section_now == 0) begin
            next_header_nxt  = section_word[31:24];
            section_last_nxt = {section_word[23:16], 1'b1};
          end else if (at_section_last) begin
            section_nxt = '0;
            if (next_header_now == IP_PROTO_UDP) begin
              state_nxt = ST_UDP;
              hdr_nxt.udp_off = word_offset(group_index);
            end else if (extension_follows) begin
              state_nxt = ST_EXT;
            end else begin
              state_nxt = ST_SKIP;
            end
          end
        end

        ST_UDP: begin
          if (section_now == 0) begin
            if (section_word[15:0] inside {UDP_PORT_EVENT, UDP_PORT_GENERAL}) begin
              ptp_nxt = 1'b1;
              encap_valid_nxt = 1'b1;
              hdr_nxt.encap = ipv6_now ? ENCAP_IPV6 : ENCAP_IPV4;
              hdr_nxt.event_port = (section_word[15:0] == UDP_PORT_EVENT);
            end else begin
              state_nxt = ST_SKIP;
            end
          end else begin
            hdr_nxt.udp_len  = section_word[31:16];
            hdr_nxt.udp_csum = section_word[15:0];
            if (ipv6_now) begin
              udp_bad_nxt = (section_word[31:16] != ip_len_now);
            end else begin
              udp_bad_nxt = (section_word[31:16] != (ip_len_now - {10'd0, ihl_now, 2'b00}));
            end
            state_nxt = ST_PTP;
            section_nxt = '0;
            hdr_nxt.ptp_off = word_offset(group_index);
            ptp_placed_nxt = 1'b1;
          end
        end

        ST_PTP: begin
          unique case (section_now)
            0: begin
              hdr_nxt.msg_type = section_word[27:24];
              hdr_nxt.version = section_word[19:16];
              hdr_nxt.msg_len = section_word[15:0];
              version_bad_nxt = (section_word[19:16] != PTP_VERSION);
              type_short_nxt = (section_word[15:0] < fz_min_msg_len(section_word[27:24]));
              udp_short_nxt = (encap_now != ENCAP_L2)
                && ({1'b0, section_word[15:0]} + {1'b0, UDP_HEADER_LEN} > {1'b0, udp_len_now});
            end
            1: begin
              hdr_nxt.domain = section_word[31:24];
              hdr_nxt.flags  = section_word[15:0];
              type_valid_nxt = 1'b1;
            end
            2: hdr_nxt.correction[63:32] = section_word;
            3: hdr_nxt.correction[31:0] = section_word;
            4: corr_room_nxt = 1'b1;
            5: hdr_nxt.source.clock_id[63:32] = section_word;
            6: hdr_nxt.source.clock_id[31:0] = section_word;
            7: begin
              hdr_nxt.source.port_num = section_word[31:16];
              hdr_nxt.sequence_id = section_word[15:0];
            end
            8: begin
              hdr_nxt.log_interval = section_word[23:16];
              hdr_done_nxt = 1'b1;
              hdr_valid_nxt = 1'b1;
              state_nxt = ST_SKIP;
            end
            default: ;
          endcase
        end

        default: ;
      endcase
    end

    // only a data word of a frame past its preamble keeps what the groups found. The choice is
    // made last, so that the control lanes do not start the chain of groups.
    if (!(in_frame && !any_ctrl && state_r != ST_PREAMBLE)) begin
      state_nxt = state_r;
      section_nxt = section_r;
      section_last_nxt = section_last_r;
      hdr_nxt = hdr_r;
      ptp_nxt = ptp_r;
      ipv6_nxt = ipv6_r;
      next_header_nxt = next_header_r;
      ihl_nxt = ihl_r;
      ip_off_nxt = ip_off_r;
      ip_end_nxt = ip_end_r;
      options_nxt = options_r;
      fragment_nxt = fragment_r;
      extension_nxt = extension_r;
      udp_bad_nxt = udp_bad_r;
      version_bad_nxt = version_bad_r;
      type_short_nxt = type_short_r;
      udp_short_nxt = udp_short_r;
      hdr_done_nxt = hdr_done_r;
      ptp_placed_nxt = ptp_placed_r;
      encap_valid_nxt = 1'b0;
      type_valid_nxt = 1'b0;
      corr_room_nxt = 1'b0;
      hdr_valid_nxt = 1'b0;
    end

    // any control character ends the frame, and only a terminate ends it cleanly. A terminate in
    // the word of a lane-4 start leaves too short a gap, so that frame counts as an xgmii error.
    if (frame_ends) begin
      state_nxt = ST_IDLE;
      close_nxt = 1'b1;
      close_xgmii_nxt = !term_char || (state_r == ST_PREAMBLE) || start_high;
      close_fcs_ok_nxt = (crc_last == CRC32_RESIDUE);
      close_len_nxt = (state_r == ST_PREAMBLE) ? preamble_bytes : bytes_before;
    end

    // a start character begins a frame, also where it ends the frame before it, so that
    // a frame behind a cut one is still walked
    if (start_char) begin
      state_nxt = (LANES == 4 || start_high) ? ST_PREAMBLE : ST_ETH;
      if (start_high ? cut_high : cut_low) state_nxt = ST_IDLE;
      word_nxt = '0;
      crc_nxt = CRC32_INIT;
      ptp_nxt = 1'b0;
      ipv6_nxt = 1'b0;
      options_nxt = 1'b0;
      fragment_nxt = 1'b0;
      extension_nxt = 1'b0;
      udp_bad_nxt = 1'b0;
      version_bad_nxt = 1'b0;
      type_short_nxt = 1'b0;
      udp_short_nxt = 1'b0;
      hdr_done_nxt = 1'b0;
      ptp_placed_nxt = 1'b0;
      hdr_nxt.encap = ENCAP_NONE;
      hdr_nxt.vlans = 2'd0;

      // only one end is reported a word, so a frame cut in its preamble is reported only when no
      // frame ended before it
      if (!frame_ends && (cut_low || cut_high)) begin
        close_nxt = 1'b1;
        close_xgmii_nxt = 1'b1;
        close_len_nxt = '0;
      end
    end else if (in_frame && !any_ctrl && state_r == ST_PREAMBLE) begin
      state_nxt = ST_ETH;
      if (LANES == 8) begin
        crc_nxt  = crc_upper;
        word_nxt = WORD_W'(1);
      end
    end else if (in_frame && !any_ctrl) begin
      crc_nxt = crc_word;
      if (LANES == 4 ? word_r != '1 : !word_r[WORD_W-1]) word_nxt = word_r + WORD_W'(GROUPS);
    end

    // At 8 lanes the end of the IP packet is formed a cycle later from the registered header, which
    // keeps its add off the chain of two groups. Only the end of the frame reads it.
    if (LANES == 8) begin
      ip_end_nxt = {9'd0, ip_off_r} + {1'b0, ipv6_r ? IPV6_HEADER_LEN : 16'd0} + {1'b0, hdr_r.ip_len};
    end
  end

  // drop reason of a closed frame
  logic [16:0] l2_need;
  logic [16:0] header_need;
  logic        header_short;

  assign l2_need = {9'd0, hdr_r.ptp_off} + {1'b0, hdr_r.msg_len} + {1'b0, FCS_LEN};
  assign header_need = {9'd0, hdr_r.ptp_off} + 17'd38;

  // At 4 lanes the last header group is read exactly when the frame reaches PTP offset 38. An
  // 8-lane word can end the frame up to four bytes later with that group unread, so the length
  // itself is compared there.
  assign header_short = !hdr_done_r
      && (LANES == 4 || !ptp_placed_r || header_need > {1'b0, close_len_r});

  always_comb begin
    end_drop_nxt = DROP_NONE;
    if (close_ptp_r) begin
      if (close_xgmii_r) end_drop_nxt = DROP_XGMII;
      else if (!close_fcs_ok_r) end_drop_nxt = DROP_FCS;
      else if (options_r) end_drop_nxt = DROP_IPV4_OPT;
      else if (fragment_r) end_drop_nxt = DROP_IPV4_FRAG;
      else if (extension_r) end_drop_nxt = DROP_IPV6_EXT;
      else if (header_short) end_drop_nxt = DROP_LEN_FRAME;
      else if (hdr_r.encap != ENCAP_L2
               && (udp_bad_r || (ip_end_r + {1'b0, FCS_LEN} > {1'b0, close_len_r})))
        end_drop_nxt = DROP_UDP_LEN;
      else if (version_bad_r) end_drop_nxt = DROP_VERSION;
      else if (type_short_r) end_drop_nxt = DROP_LEN_TYPE;
      else if (udp_short_r || (hdr_r.encap == ENCAP_L2 && l2_need > {1'b0, close_len_r}))
        end_drop_nxt = DROP_LEN_FRAME;
    end
  end

  // drop reason known from the header so far
  always_comb begin
    o_early_drop = DROP_NONE;
    if (options_r) o_early_drop = DROP_IPV4_OPT;
    else if (fragment_r) o_early_drop = DROP_IPV4_FRAG;
    else if (extension_r) o_early_drop = DROP_IPV6_EXT;
    else if (udp_bad_r) o_early_drop = DROP_UDP_LEN;
    else if (version_bad_r) o_early_drop = DROP_VERSION;
    else if (type_short_r) o_early_drop = DROP_LEN_TYPE;
    else if (udp_short_r) o_early_drop = DROP_LEN_FRAME;
  end

  // state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      word_r <= '0;
      section_r <= '0;
      section_last_r <= '0;
      crc_r <= CRC32_INIT;
      hdr_r <= '0;
      ptp_r <= 1'b0;
      ipv6_r <= 1'b0;
      next_header_r <= '0;
      ihl_r <= '0;
      ip_off_r <= '0;
      ip_end_r <= '0;
      options_r <= 1'b0;
      fragment_r <= 1'b0;
      extension_r <= 1'b0;
      udp_bad_r <= 1'b0;
      version_bad_r <= 1'b0;
      type_short_r <= 1'b0;
      udp_short_r <= 1'b0;
      hdr_done_r <= 1'b0;
      ptp_placed_r <= 1'b0;
      high_lanes_r <= '0;
      start_r <= 1'b0;
      encap_valid_r <= 1'b0;
      type_valid_r <= 1'b0;
      corr_room_r <= 1'b0;
      hdr_valid_r <= 1'b0;
      close_r <= 1'b0;
      close_xgmii_r <= 1'b0;
      close_fcs_ok_r <= 1'b0;
      close_len_r <= '0;
      close_ptp_r <= 1'b0;
      end_r <= 1'b0;
      end_ptp_r <= 1'b0;
      end_len_r <= '0;
      end_fcs_ok_r <= 1'b0;
      end_drop_r <= DROP_NONE;
    end else begin
      state_r <= state_nxt;
      word_r <= word_nxt;
      section_r <= section_nxt;
      section_last_r <= section_last_nxt;
      crc_r <= crc_nxt;
      hdr_r <= hdr_nxt;
      ptp_r <= ptp_nxt;
      ipv6_r <= ipv6_nxt;
      next_header_r <= next_header_nxt;
      ihl_r <= ihl_nxt;
      ip_off_r <= ip_off_nxt;
      ip_end_r <= ip_end_nxt;
      options_r <= options_nxt;
      fragment_r <= fragment_nxt;
      extension_r <= extension_nxt;
      udp_bad_r <= udp_bad_nxt;
      version_bad_r <= version_bad_nxt;
      type_short_r <= type_short_nxt;
      udp_short_r <= udp_short_nxt;
      hdr_done_r <= hdr_done_nxt;
      ptp_placed_r <= ptp_placed_nxt;
      high_lanes_r <= {in_word.data[8*(LANES-2)+:8], in_word.data[8*(LANES-1)+:8]};
      start_r <= start_char;
      encap_valid_r <= encap_valid_nxt;
      type_valid_r <= type_valid_nxt;
      corr_room_r <= corr_room_nxt;
      hdr_valid_r <= hdr_valid_nxt;
      close_r <= close_nxt;
      close_xgmii_r <= close_xgmii_nxt;
      close_fcs_ok_r <= close_fcs_ok_nxt;
      close_len_r <= close_len_nxt;
      // a frame cut in the preamble of its start word is not the frame that the flag belongs to
      close_ptp_r <= ptp_r && (LANES == 4 || frame_ends);
      end_r <= close_r;
      end_ptp_r <= close_r && close_ptp_r;
      end_len_r <= close_len_r;
      end_fcs_ok_r <= close_fcs_ok_r;
      end_drop_r <= close_r ? end_drop_nxt : DROP_NONE;
    end
  end

  // every output is registered. a header field is valid from the cycle after the input word that
  // completes its section word. o_end comes two cycles after the word that ends the frame.
  assign o_start = start_r;
  assign o_encap_valid = encap_valid_r;
  assign o_type_valid = type_valid_r;
  assign o_corr_room = corr_room_r;
  assign o_hdr_valid = hdr_valid_r;
  assign o_hdr = hdr_r;
  assign o_end = end_r;
  assign o_ptp = end_ptp_r;
  assign o_frame_len = end_len_r;
  assign o_fcs_ok = end_fcs_ok_r;
  assign o_drop = end_drop_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_start_ends_with_error :
  assert property (@(posedge i_clk) disable iff (in_reset) o_start && close_r |-> close_xgmii_r);

  a_type_before_hdr :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_hdr_valid |-> o_hdr.encap != ENCAP_NONE);

  a_drop_only_ptp :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_end && !o_ptp) |-> o_drop == DROP_NONE);

  a_one_pulse :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(
      {o_encap_valid, o_type_valid, o_corr_room, o_hdr_valid}
  ));

  if (!USE_IPV6) begin : g_no_ipv6
    a_no_ipv6 :
    assert property (@(posedge i_clk) disable iff (in_reset) o_hdr.encap != ENCAP_IPV6);
  end

  if (LANES == 8) begin : g_shared_word
    a_shared_word_error :
    assert property (@(posedge i_clk) disable iff (in_reset)
      frame_ends && start_high |=> close_r && close_xgmii_r);
  end
`endif

endmodule
