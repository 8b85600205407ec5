module fz_msg_rx_parse
  import fz_pkg::*;
  import fz_cpu_pkg::*;
#(
    parameter bit USE_IPV6 = 1'b1
) (
    input logic    i_clk,
    input logic    i_rst_n,
    // only the domain table is read
    /* verilator lint_off UNUSEDSIGNAL */
    input fz_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // beats of the frame
    input logic              i_beat_valid,
    input logic [BEAT_W-1:0] i_beat_index,
    input logic [      63:0] i_beat_data,

    // end of the frame
    input logic                 i_end_valid,
    input fz_port_t             i_end_port,
    input logic     [LEN_W-1:0] i_end_length,
    input logic                 i_end_bad,

    output logic         o_valid,
    output fz_rx_frame_t o_frame
);

  localparam int ETH_HEADER_LEN = 14;
  localparam int PTP_HEADER_LEN_I = PTP_HEADER_LEN;

  // first octets of the frame
  logic [HEAD_BEATS-1:0][63:0] head_r;

  always_ff @(posedge i_clk) begin
    if (i_beat_valid && i_beat_index < BEAT_W'(HEAD_BEATS)) begin
      head_r[i_beat_index[3:0]] <= i_beat_data;
    end
  end

  function automatic logic [7:0] octet(input logic [HEAD_BEATS-1:0][63:0] head, input int n);
    return head[n/8][8*(n%8)+:8];
  endfunction

  function automatic logic [15:0] field16(input logic [HEAD_BEATS-1:0][63:0] head, input int n);
    return {octet(head, n), octet(head, n + 1)};
  endfunction

  function automatic logic [31:0] field32(input logic [HEAD_BEATS-1:0][63:0] head, input int n);
    return {field16(head, n), field16(head, n + 2)};
  endfunction

  // ptp message fields at a fixed offset
  function automatic fz_rx_fields_t ptp_at(input fz_rx_fields_t fields,
                                           input logic [HEAD_BEATS-1:0][63:0] head, input int ptp);
    fz_rx_fields_t result;
    result = fields;
    result.msg_type = octet(head, ptp) [3:0];
    result.version = octet(head, ptp + 1) [3:0];
    result.msg_len = field16(head, ptp + 2);
    result.domain = octet(head, ptp + 4);
    result.flags = field16(head, ptp + 6);
    result.correction = {field32(head, ptp + 8), field32(head, ptp + 12)};
    result.source.clock_id = {field32(head, ptp + 20), field32(head, ptp + 24)};
    result.source.port_num = field16(head, ptp + 28);
    result.sequence_id = field16(head, ptp + 30);
    result.log_interval = octet(head, ptp + 33);
    result.body_sec = {field16(head, ptp + 34), field32(head, ptp + 36)};
    result.body_ns = field32(head, ptp + 40);
    result.requesting.clock_id = {field32(head, ptp + 44), field32(head, ptp + 48)};
    result.requesting.port_num = field16(head, ptp + 52);
    return result;
  endfunction

  // ip and udp fields behind a given number of tags
  function automatic fz_rx_fields_t ip_at(input fz_rx_fields_t fields,
                                          input logic [HEAD_BEATS-1:0][63:0] head, input int ip);
    fz_rx_fields_t result;
    result = fields;
    if (fields.encap == ENCAP_IPV6) begin
      result.ip_version = octet(head, ip) [7:4];
      result.ip_length = field16(head, ip + 4);
      result.ip_protocol = octet(head, ip + 6);
      result.udp_port = field16(head, ip + IPV6_HEADER_LEN + 2);
      result.udp_len = field16(head, ip + IPV6_HEADER_LEN + 4);
      result = ptp_at(result, head, ip + IPV6_HEADER_LEN + UDP_HEADER_LEN);
    end else if (fields.encap == ENCAP_IPV4) begin
      result.ip_version = octet(head, ip) [7:4];
      result.ip_ihl = octet(head, ip) [3:0];
      result.ip_length = field16(head, ip + 2);
      result.ip_more_fragments = octet(head, ip + 6) [5];
      result.ip_offset_nonzero = (field16(head, ip + 6) & 16'h1FFF) != 16'h0;
      result.ip_protocol = octet(head, ip + 9);
      result.udp_port = field16(head, ip + IPV4_HEADER_LEN + 2);
      result.udp_len = field16(head, ip + IPV4_HEADER_LEN + 4);
      result = ptp_at(result, head, ip + IPV4_HEADER_LEN + UDP_HEADER_LEN);
    end else begin
      result = ptp_at(result, head, ip);
    end
    return result;
  endfunction

  // end of frame, once its last beat is in the buffer
  logic                 end_valid_r;
  fz_port_t             end_port_r;
  logic     [LEN_W-1:0] end_length_r;
  logic                 end_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= 1'b0;
    end else begin
      end_valid_r <= i_end_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    end_port_r <= i_end_port;
    end_length_r <= i_end_length;
    end_bad_r <= i_end_bad;
  end

  // stage 1, fields
  logic [15:0] tpid_outer;
  logic [15:0] tpid_inner;
  logic [1:0] vlans;
  logic [15:0] ethertype;
  fz_rx_fields_t fields;
  fz_rx_fields_t fields_r;
  logic fields_valid_r;

  assign tpid_outer = field16(head_r, 12);
  assign tpid_inner = field16(head_r, 16);

  always_comb begin
    vlans = 2'd0;
    if (tpid_outer == TPID_CTAG || tpid_outer == TPID_STAG) begin
      vlans = (tpid_inner == TPID_CTAG) ? 2'd2 : 2'd1;
    end
    case (vlans)
      2'd1: ethertype = field16(head_r, 16);
      2'd2: ethertype = field16(head_r, 20);
      default: ethertype = field16(head_r, 12);
    endcase

    fields = '0;
    fields.port = end_port_r;
    fields.length = end_length_r;
    fields.bad = end_bad_r;
    fields.vlans = vlans;
    if (ethertype == ETHERTYPE_PTP) begin
      fields.encap = ENCAP_L2;
    end else if (ethertype == ETHERTYPE_IPV4) begin
      fields.encap = ENCAP_IPV4;
    end else if (USE_IPV6 && ethertype == ETHERTYPE_IPV6) begin
      fields.encap = ENCAP_IPV6;
    end else begin
      fields.encap = ENCAP_NONE;
    end
    case (vlans)
      2'd1: fields = ip_at(fields, head_r, ETH_HEADER_LEN + 4);
      2'd2: fields = ip_at(fields, head_r, ETH_HEADER_LEN + 8);
      default: fields = ip_at(fields, head_r, ETH_HEADER_LEN);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fields_valid_r <= 1'b0;
    end else begin
      fields_valid_r <= end_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fields_r <= fields;
  end

  // stage 2, checks
  logic [15:0] length;
  logic [15:0] ip_off;
  logic [15:0] udp_off;
  logic [15:0] ptp_off;
  logic [15:0] ip_end;
  logic [15:0] udp_expected;
  logic has_eth;
  logic has_ip;
  logic has_udp_port;
  logic has_udp;
  logic has_ptp_header;
  logic udp_ptp_port;
  logic ptp;
  logic malformed;
  logic [NUM_DOMAINS-1:0] domain_hit;
  logic mapped;
  fz_tb_t tb;
  fz_rx_frame_t frame;

  assign length = 16'(fields_r.length);
  assign ip_off = 16'(ETH_HEADER_LEN) + {12'd0, fields_r.vlans, 2'b00};
  assign udp_off = ip_off
      + ((fields_r.encap == ENCAP_IPV6) ? 16'(IPV6_HEADER_LEN) : 16'(IPV4_HEADER_LEN));
  assign ptp_off = (fields_r.encap == ENCAP_L2) ? ip_off : udp_off + 16'(UDP_HEADER_LEN);
  assign ip_end = ip_off + fields_r.ip_length
      + ((fields_r.encap == ENCAP_IPV6) ? 16'(IPV6_HEADER_LEN) : 16'd0);
  assign udp_expected = (fields_r.encap == ENCAP_IPV6) ? fields_r.ip_length
      : fields_r.ip_length - 16'(IPV4_HEADER_LEN);
  assign has_eth = length >= ip_off;
  assign has_ip = length >= udp_off;
  assign has_udp_port = length >= udp_off + 16'd4;
  assign has_udp = length >= udp_off + 16'(UDP_HEADER_LEN);
  assign has_ptp_header = length >= ptp_off + 16'(PTP_HEADER_LEN_I);
  assign udp_ptp_port = (fields_r.udp_port == UDP_PORT_EVENT) || (fields_r.udp_port == UDP_PORT_GENERAL);

  always_comb begin
    ptp = 1'b0;
    malformed = fields_r.bad || (length < 16'(RUNT_LEN));
    if (has_eth) begin
      unique case (fields_r.encap)
        ENCAP_L2: begin
          ptp = 1'b1;
          malformed = malformed || !has_ptp_header || (ptp_off + fields_r.msg_len > length);
        end
        ENCAP_IPV4: begin
          if (has_ip && fields_r.ip_version == 4'd4 && fields_r.ip_ihl >= 4'd5
              && fields_r.ip_protocol == IP_PROTO_UDP && !fields_r.ip_offset_nonzero) begin
            if (fields_r.ip_ihl != 4'd5) begin
              // options move the udp header, so the frame counts as malformed ptp without its ports
              ptp = 1'b1;
              malformed = 1'b1;
            end else if (has_udp_port && udp_ptp_port) begin
              ptp = 1'b1;
              malformed = malformed || fields_r.ip_more_fragments || !has_udp
                  || (fields_r.udp_len != udp_expected) || (ip_end > length)
                  || (fields_r.msg_len + 16'(UDP_HEADER_LEN) > fields_r.udp_len)
                  || !has_ptp_header;
            end
          end
        end
        ENCAP_IPV6: begin
          if (has_ip && fields_r.ip_version == 4'd6) begin
            if (fields_r.ip_protocol == IP_PROTO_UDP) begin
              if (has_udp_port && udp_ptp_port) begin
                ptp = 1'b1;
                malformed = malformed || !has_udp || (fields_r.udp_len != udp_expected)
                    || (ip_end > length)
                    || (fields_r.msg_len + 16'(UDP_HEADER_LEN) > fields_r.udp_len)
                    || !has_ptp_header;
              end
            end else if (fields_r.ip_protocol inside {IPV6_HOP_BY_HOP, IPV6_ROUTING, IPV6_FRAGMENT,
                                                      IPV6_DEST_OPTIONS}) begin
              ptp = 1'b1;
              malformed = 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
    if (ptp) begin
      malformed = malformed || (fields_r.version != 4'd2) ||
          (fields_r.msg_len < fz_min_msg_len(fields_r.msg_type));
    end
  end

  // domain table, lowest matching entry
  always_comb begin
    for (int i = 0; i < NUM_DOMAINS; i++) begin
      domain_hit[i] = i_cfg.tb[i].map_valid && (i_cfg.tb[i].domain == fields_r.domain);
    end
    mapped = |domain_hit;
    tb = '0;
    for (int i = NUM_DOMAINS - 1; i >= 0; i--) begin
      if (domain_hit[i]) tb = fz_tb_t'(i);
    end
  end

  always_comb begin
    frame = '0;
    frame.port = fields_r.port;
    frame.length = fields_r.length;
    frame.malformed = malformed;
    frame.ptp = ptp && !malformed;
    if (ptp && !malformed) begin
      frame.mapped = mapped;
      frame.tb = mapped ? tb : '0;
      frame.msg_type = fields_r.msg_type;
      frame.tlvs = fields_r.msg_len > fz_min_msg_len(fields_r.msg_type);
      frame.sequence_id = fields_r.sequence_id;
      frame.source = fields_r.source;
      frame.flags = fields_r.flags;
      frame.correction = fields_r.correction;
      frame.log_interval = fields_r.log_interval;
      frame.body_sec = fields_r.body_sec;
      frame.body_ns = fields_r.body_ns;
      if (fields_r.msg_type inside {MSG_DELAY_RESP, MSG_PDELAY_RESP, MSG_PDELAY_RESP_FU}) begin
        frame.requesting = fields_r.requesting;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= fields_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_frame <= frame;
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (in_reset) !$isunknown({i_beat_valid, i_end_valid}))
  else $error("fz_msg_rx_parse: unknown valid");

  a_latency :
  assert property (@(posedge i_clk) disable iff (in_reset) i_end_valid |-> ##3 o_valid)
  else $error("fz_msg_rx_parse: decision out of step");

  a_ptp_not_malformed :
  assert property (@(posedge i_clk) disable iff (in_reset) o_valid |-> !(o_frame.ptp && o_frame.malformed))
  else $error("fz_msg_rx_parse: frame both good ptp and malformed");
`endif

endmodule
