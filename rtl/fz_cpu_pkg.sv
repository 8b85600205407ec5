package fz_cpu_pkg;
  import fz_pkg::*;

  // trapped frames
  localparam int FRAME_MAX = 2048;
  localparam int LEN_W = 12;
  localparam int BEAT_W = 9;
  localparam int HEAD_BEATS = 16;
  localparam int RUNT_LEN = 14;

  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [7:0] IPV6_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] IPV6_ROUTING = 8'd43;
  localparam logic [7:0] IPV6_FRAGMENT = 8'd44;
  localparam logic [7:0] IPV6_DEST_OPTIONS = 8'd60;
  localparam int IPV4_HEADER_LEN = 20;
  localparam int IPV6_HEADER_LEN = 40;
  localparam int UDP_HEADER_LEN = 8;

  // software receive queue
  localparam int SWQ_WORDS = 1024;
  localparam int SWQ_ADDR_W = $clog2(SWQ_WORDS);
  localparam int SWQ_RECORDS = 64;
  localparam int SWQ_META_WORDS = 8;

  typedef enum logic [1:0] {
    DEST_SW        = 2'd0,
    DEST_SLAVE     = 2'd1,
    DEST_DELAY_REQ = 2'd2,
    DEST_PEER      = 2'd3
  } fz_rx_dest_e;

  // fields read from the first octets of a frame
  typedef struct packed {
    fz_port_t         port;
    logic [LEN_W-1:0] length;
    logic             bad;
    logic [1:0]       vlans;
    fz_encap_e        encap;
    logic [3:0]       ip_version;
    logic [3:0]       ip_ihl;
    logic [15:0]      ip_length;
    logic             ip_more_fragments;
    logic             ip_offset_nonzero;
    logic [7:0]       ip_protocol;
    logic [15:0]      udp_port;
    logic [15:0]      udp_len;
    logic [3:0]       msg_type;
    logic [3:0]       version;
    logic [15:0]      msg_len;
    logic [7:0]       domain;
    logic [15:0]      flags;
    fz_corr_t         correction;
    fz_port_id_t      source;
    logic [15:0]      sequence_id;
    logic [7:0]       log_interval;
    logic [47:0]      body_sec;
    logic [31:0]      body_ns;
    fz_port_id_t      requesting;
  } fz_rx_fields_t;

  // frame after the field checks
  typedef struct packed {
    fz_port_t         port;
    logic [LEN_W-1:0] length;
    logic             malformed;
    logic             ptp;
    logic             mapped;
    fz_tb_t           tb;
    logic [3:0]       msg_type;
    logic             tlvs;
    logic [15:0]      sequence_id;
    fz_port_id_t      source;
    logic [15:0]      flags;
    fz_corr_t         correction;
    logic [7:0]       log_interval;
    logic [47:0]      body_sec;
    logic [31:0]      body_ns;
    fz_port_id_t      requesting;
  } fz_rx_frame_t;

  // frame waiting for its lookup
  typedef struct packed {
    fz_rx_dest_e  dest;
    logic         copy;
    logic         lookup;
    fz_rx_frame_t frame;
  } fz_rx_decided_t;

  typedef struct packed {logic [SWQ_META_WORDS-1:0][31:0] words;} fz_swq_meta_t;

  // generated frames
  localparam int IMAGE_BEATS = 16;
  localparam int IMAGE_BYTES = IMAGE_BEATS * 8;
  localparam int IMAGE_WORDS = IMAGE_BYTES / 2;
  localparam int MIN_FRAME = 60;
  localparam int GEN_SLOTS = 3;
  localparam int SLOT_W = 2;
  localparam int SWTX_BYTES = 512;
  localparam int SWTX_BEATS = SWTX_BYTES / 8;
  localparam int SW_FAIR_FRAMES = 64;

  typedef enum logic [1:0] {
    GEN_ENCAP_L2   = 2'd0,
    GEN_ENCAP_IPV4 = 2'd1,
    GEN_ENCAP_IPV6 = 2'd2
  } fz_gen_encap_e;

  // everything a frame is built from, latched when its descriptor is taken
  typedef struct packed {
    fz_gen_kind_e  kind;
    fz_port_t      port;
    fz_gen_encap_e encap;
    logic [1:0]    vlans;
    logic [15:0]   outer_tpid;
    logic [15:0]   outer_tci;
    logic [15:0]   inner_tci;
    logic [47:0]   dst_mac;
    logic [47:0]   src_mac;
    logic [31:0]   ipv4_src;
    logic [31:0]   ipv4_dst;
    logic [127:0]  ipv6_src;
    logic [127:0]  ipv6_dst;
    logic [5:0]    dscp;
    logic [7:0]    ttl;
    logic [63:0]   clock_id;
    logic [7:0]    domain;
    logic [15:0]   sequence_id;
    logic          two_step;
    logic [7:0]    log_interval;
    fz_corr_t      correction;
    logic [47:0]   ts_sec;
    logic [29:0]   ts_ns;
    fz_port_id_t   requesting;
    logic [15:0]   ip_csum;
    logic [15:0]   udp_csum;
  } fz_gen_frame_t;

  // octet-swapped, so the most significant octet lands first in a little-endian image
  function automatic logic [15:0] fz_be16(input logic [15:0] value);
    return {value[7:0], value[15:8]};
  endfunction

  function automatic logic [3:0] fz_gen_msg_type(input fz_gen_kind_e kind);
    case (kind)
      GEN_SYNC:        return MSG_SYNC;
      GEN_DELAY_REQ:   return MSG_DELAY_REQ;
      GEN_PDELAY_REQ:  return MSG_PDELAY_REQ;
      GEN_PDELAY_RESP: return MSG_PDELAY_RESP;
      GEN_FOLLOW_UP:   return MSG_FOLLOW_UP;
      GEN_DELAY_RESP:  return MSG_DELAY_RESP;
      default:         return MSG_PDELAY_RESP_FU;
    endcase
  endfunction

  function automatic logic [7:0] fz_gen_control(input fz_gen_kind_e kind);
    case (kind)
      GEN_SYNC:       return 8'd0;
      GEN_DELAY_REQ:  return 8'd1;
      GEN_FOLLOW_UP:  return 8'd2;
      GEN_DELAY_RESP: return 8'd3;
      default:        return 8'd5;
    endcase
  endfunction

  function automatic logic [15:0] fz_gen_msg_len(input fz_gen_kind_e kind);
    case (kind)
      GEN_SYNC, GEN_DELAY_REQ, GEN_FOLLOW_UP: return 16'd44;
      default:                                return 16'd54;
    endcase
  endfunction

  function automatic logic fz_gen_event(input fz_gen_kind_e kind);
    return kind inside {GEN_SYNC, GEN_DELAY_REQ, GEN_PDELAY_REQ, GEN_PDELAY_RESP};
  endfunction

  function automatic logic fz_gen_peer(input fz_gen_kind_e kind);
    return kind inside {GEN_PDELAY_REQ, GEN_PDELAY_RESP, GEN_PDELAY_RESP_FU};
  endfunction

  // udp length, ipv6 event messages carry two trailing octets
  function automatic logic [15:0] fz_gen_udp_len(input fz_gen_kind_e kind,
                                                 input fz_gen_encap_e encap);
    logic [15:0] length;
    length = 16'(UDP_HEADER_LEN) + fz_gen_msg_len(kind);
    if (encap == GEN_ENCAP_IPV6 && fz_gen_event(kind)) begin
      length = length + 16'd2;
    end
    return length;
  endfunction

  function automatic int fz_gen_ip_off(input int vlans);
    return 14 + 4 * vlans;
  endfunction

  // last octet index of a frame
  function automatic logic [6:0] fz_gen_last_octet(
      input fz_gen_kind_e kind, input fz_gen_encap_e encap, input logic [1:0] vlans);
    logic [7:0] length;
    length = 8'(fz_gen_ip_off(int'(vlans)));
    case (encap)
      GEN_ENCAP_IPV4: length = length + 8'(IPV4_HEADER_LEN) + 8'(fz_gen_udp_len(kind, encap));
      GEN_ENCAP_IPV6: length = length + 8'(IPV6_HEADER_LEN) + 8'(fz_gen_udp_len(kind, encap));
      default: begin
        length = length + 8'(fz_gen_msg_len(kind));
        if (length < 8'(MIN_FRAME)) length = 8'(MIN_FRAME);
      end
    endcase
    return 7'(length - 8'd1);
  endfunction

  // frame octets for one encapsulation and tag count, octet n in bits 8n+7:8n
  // encapsulation and tag count arrive as constants, so the frame's own copies go unread
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IMAGE_BYTES*8-1:0] fz_gen_image_at(input fz_gen_frame_t frame,
                                                               input int encap, input int vlans);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [IMAGE_BYTES*8-1:0] image;
    logic [15:0] msg_len;
    logic [15:0] udp_len;
    logic [15:0] ethertype;
    logic [15:0] udp_port;
    logic [3:0] transport;
    int ip;
    int udp;
    int ptp;

    image = '0;
    msg_len = fz_gen_msg_len(frame.kind);
    udp_len = 16'(UDP_HEADER_LEN) + msg_len +
        ((encap == 2 && fz_gen_event(frame.kind)) ? 16'd2 : 16'd0);
    udp_port = fz_gen_event(frame.kind) ? UDP_PORT_EVENT : UDP_PORT_GENERAL;
    transport = (encap == 1) ? 4'd1 : 4'd0;

    // ethernet and tags
    for (int i = 0; i < 6; i++) begin
      image[8*i+:8] = frame.dst_mac[8*(5-i)+:8];
      image[8*(6+i)+:8] = frame.src_mac[8*(5-i)+:8];
    end
    if (vlans >= 1) begin
      image[8*12+:16] = {frame.outer_tpid[7:0], frame.outer_tpid[15:8]};
      image[8*14+:16] = {frame.outer_tci[7:0], frame.outer_tci[15:8]};
    end
    if (vlans >= 2) begin
      image[8*16+:16] = {TPID_CTAG[7:0], TPID_CTAG[15:8]};
      image[8*18+:16] = {frame.inner_tci[7:0], frame.inner_tci[15:8]};
    end
    ip = fz_gen_ip_off(vlans);
    ethertype = (encap == 1) ? ETHERTYPE_IPV4 : ((encap == 2) ? ETHERTYPE_IPV6 : ETHERTYPE_PTP);
    image[8*(ip-2)+:16] = {ethertype[7:0], ethertype[15:8]};

    // ip and udp
    udp = ip;
    if (encap == 1) begin
      udp = ip + IPV4_HEADER_LEN;
      image[8*ip+:8] = 8'h45;
      image[8*(ip+1)+:8] = {frame.dscp, 2'b00};
      image[8*(ip+2)+:16] = fz_be16(16'(IPV4_HEADER_LEN) + udp_len);
      image[8*(ip+8)+:8] = frame.ttl;
      image[8*(ip+9)+:8] = IP_PROTO_UDP;
      image[8*(ip+10)+:16] = fz_be16(frame.ip_csum);
      for (int i = 0; i < 4; i++) begin
        image[8*(ip+12+i)+:8] = frame.ipv4_src[8*(3-i)+:8];
        image[8*(ip+16+i)+:8] = frame.ipv4_dst[8*(3-i)+:8];
      end
    end else if (encap == 2) begin
      udp = ip + IPV6_HEADER_LEN;
      image[8*ip+:8] = {4'h6, frame.dscp[5:2]};
      image[8*(ip+1)+:8] = {frame.dscp[1:0], 6'd0};
      image[8*(ip+4)+:16] = fz_be16(udp_len);
      image[8*(ip+6)+:8] = IP_PROTO_UDP;
      image[8*(ip+7)+:8] = frame.ttl;
      for (int i = 0; i < 16; i++) begin
        image[8*(ip+8+i)+:8]  = frame.ipv6_src[8*(15-i)+:8];
        image[8*(ip+24+i)+:8] = frame.ipv6_dst[8*(15-i)+:8];
      end
    end
    ptp = udp;
    if (encap != 0) begin
      ptp = udp + UDP_HEADER_LEN;
      image[8*udp+:16] = fz_be16(udp_port);
      image[8*(udp+2)+:16] = fz_be16(udp_port);
      image[8*(udp+4)+:16] = fz_be16(udp_len);
      image[8*(udp+6)+:16] = (encap == 2) ? fz_be16(frame.udp_csum) : 16'h0000;
    end

    // common header
    image[8*ptp+:8] = {transport, fz_gen_msg_type(frame.kind)};
    image[8*(ptp+1)+:8] = 8'h02;
    image[8*(ptp+2)+:16] = fz_be16(msg_len);
    image[8*(ptp+4)+:8] = frame.domain;
    image[8*(ptp+6)+:8] = {
      6'd0, frame.two_step && (frame.kind inside {GEN_SYNC, GEN_PDELAY_RESP}), 1'b0
    };
    for (int i = 0; i < 8; i++) begin
      image[8*(ptp+8+i)+:8]  = frame.correction[8*(7-i)+:8];
      image[8*(ptp+20+i)+:8] = frame.clock_id[8*(7-i)+:8];
    end
    image[8*(ptp+28)+:16] = fz_be16(16'(frame.port) + 16'd1);
    image[8*(ptp+30)+:16] = fz_be16(frame.sequence_id);
    image[8*(ptp+32)+:8]  = fz_gen_control(frame.kind);
    image[8*(ptp+33)+:8]  = frame.log_interval;

    // body
    if (frame.kind inside {GEN_FOLLOW_UP, GEN_DELAY_RESP}) begin
      for (int i = 0; i < 6; i++) begin
        image[8*(ptp+34+i)+:8] = frame.ts_sec[8*(5-i)+:8];
      end
      for (int i = 0; i < 4; i++) begin
        image[8*(ptp+40+i)+:8] = 8'({2'b00, frame.ts_ns} >> (8 * (3 - i)));
      end
    end
    if (frame.kind inside {GEN_DELAY_RESP, GEN_PDELAY_RESP, GEN_PDELAY_RESP_FU}) begin
      for (int i = 0; i < 8; i++) begin
        image[8*(ptp+44+i)+:8] = frame.requesting.clock_id[8*(7-i)+:8];
      end
      image[8*(ptp+52)+:16] = fz_be16(frame.requesting.port_num);
    end
    return image;
  endfunction

  function automatic logic [IMAGE_BYTES*8-1:0] fz_gen_image(input fz_gen_frame_t frame);
    logic [IMAGE_BYTES*8-1:0] image;
    image = '0;
    case ({
      frame.encap, frame.vlans
    })
      {GEN_ENCAP_L2, 2'd0} :   image = fz_gen_image_at(frame, 0, 0);
      {GEN_ENCAP_L2, 2'd1} :   image = fz_gen_image_at(frame, 0, 1);
      {GEN_ENCAP_L2, 2'd2} :   image = fz_gen_image_at(frame, 0, 2);
      {GEN_ENCAP_IPV4, 2'd0} : image = fz_gen_image_at(frame, 1, 0);
      {GEN_ENCAP_IPV4, 2'd1} : image = fz_gen_image_at(frame, 1, 1);
      {GEN_ENCAP_IPV4, 2'd2} : image = fz_gen_image_at(frame, 1, 2);
      {GEN_ENCAP_IPV6, 2'd0} : image = fz_gen_image_at(frame, 2, 0);
      {GEN_ENCAP_IPV6, 2'd1} : image = fz_gen_image_at(frame, 2, 1);
      {GEN_ENCAP_IPV6, 2'd2} : image = fz_gen_image_at(frame, 2, 2);
      default:                 image = '0;
    endcase
    return image;
  endfunction

endpackage
