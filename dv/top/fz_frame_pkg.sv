package fz_frame_pkg;

  typedef byte unsigned fz_bytes_t[$];

  typedef enum int {
    ENC_L2   = 0,
    ENC_IPV4 = 1,
    ENC_IPV6 = 2,
    ENC_RAW  = 3
  } fz_enc_e;

  localparam int ETH_MIN_NO_FCS = 60;

  // crc and checksums

  function automatic logic [31:0] crc32(const ref fz_bytes_t data, input int first = 0, input int count = -1);
    logic [31:0] crc = 32'hFFFF_FFFF;
    int last = (count < 0) ? data.size() : first + count;
    for (int i = first; i < last; i++) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic void append_fcs(ref fz_bytes_t data);
    logic [31:0] fcs = crc32(data);
    for (int i = 0; i < 4; i++) data.push_back(fcs[8*i+:8]);
  endfunction

  function automatic bit fcs_ok(const ref fz_bytes_t data);
    logic [31:0] fcs;
    if (data.size() < 5) return 0;
    fcs = crc32(data, 0, data.size() - 4);
    for (int i = 0; i < 4; i++) if (data[data.size()-4+i] != fcs[8*i+:8]) return 0;
    return 1;
  endfunction

  function automatic logic [31:0] sum16(const ref fz_bytes_t data, input int first, input int count,
                                        input logic [31:0] acc = 0);
    for (int i = 0; i < count; i += 2) begin
      logic [7:0] high = data[first+i];
      logic [7:0] low = (i + 1 < count) ? data[first+i+1] : 8'h00;
      acc += {16'd0, high, low};
    end
    return acc;
  endfunction

  function automatic logic [15:0] fold16(input logic [31:0] acc);
    while (acc[31:16] != 0) acc = {16'd0, acc[15:0]} + {16'd0, acc[31:16]};
    return acc[15:0];
  endfunction

  function automatic void put16(ref fz_bytes_t data, input int offset, input logic [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  function automatic logic [15:0] get16(const ref fz_bytes_t data, input int offset);
    return {data[offset], data[offset+1]};
  endfunction

  function automatic logic [31:0] get32(const ref fz_bytes_t data, input int offset);
    return {data[offset], data[offset+1], data[offset+2], data[offset+3]};
  endfunction

  function automatic logic [63:0] get64(const ref fz_bytes_t data, input int offset);
    return {get32(data, offset), get32(data, offset + 4)};
  endfunction

  function automatic void push_be(ref fz_bytes_t data, input logic [127:0] value, input int bytes);
    for (int i = bytes - 1; i >= 0; i--) data.push_back(value[8*i+:8]);
  endfunction

  function automatic string hex(const ref fz_bytes_t data);
    string text = "";
    foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
    return text;
  endfunction

  // ptp message

  class fz_ptp_msg;
    rand bit [3:0] msg_type;
    bit [3:0] transport_specific;
    bit [3:0] minor_version;
    bit [3:0] version = 4'd2;
    bit [15:0] length_override;
    bit [7:0] domain;
    bit [7:0] minor_sdo_id;
    bit [15:0] flags;
    logic signed [63:0] correction = 64'sd0;
    bit [31:0] type_specific;
    bit [63:0] clock_id;
    bit [15:0] port_num;
    bit [15:0] sequence_id;
    bit [7:0] control = 8'hFF;
    bit [7:0] log_interval;
    bit [47:0] ts_sec;
    bit [31:0] ts_ns;
    bit [63:0] req_clock_id;
    bit [15:0] req_port_num;
    fz_bytes_t extra;

    function new(bit [3:0] msg_type = 0);
      this.msg_type = msg_type;
      control = default_control(msg_type);
    endfunction

    static function bit [7:0] default_control(bit [3:0] msg_type);
      case (msg_type)
        4'h0: return 8'd0;
        4'h1: return 8'd1;
        4'h8: return 8'd2;
        4'h9: return 8'd3;
        4'hD: return 8'd4;
        default: return 8'd5;
      endcase
    endfunction

    static function int body_len(bit [3:0] msg_type);
      case (msg_type)
        4'h0, 4'h1, 4'h8: return 10;
        4'h2, 4'h3, 4'h9, 4'hA: return 20;
        4'hB: return 30;
        4'hC: return 10;
        4'hD: return 14;
        default: return 0;
      endcase
    endfunction

    static function bit has_timestamp(bit [3:0] msg_type);
      return msg_type inside {4'h0, 4'h1, 4'h2, 4'h3, 4'h8, 4'h9, 4'hA};
    endfunction

    // organization extension tlv with a payload of count bytes
    function void add_org_tlv(int count);
      push_be(extra, 16'h0003, 2);
      push_be(extra, 6 + count, 2);
      push_be(extra, 24'h00_1B_19, 3);
      push_be(extra, 24'h00_00_01, 3);
      repeat (count) extra.push_back(8'($urandom));
    endfunction

    function void add_null_management_tlv();
      push_be(extra, 16'h0001, 2);
      push_be(extra, 16'd2, 2);
      push_be(extra, 16'h2000, 2);
    endfunction

    function bit two_step();
      return flags[9];
    endfunction

    function void set_two_step(bit value);
      flags[9] = value;
    endfunction

    function int natural_len();
      return 34 + body_len(msg_type) + extra.size();
    endfunction

    function fz_bytes_t pack();
      fz_bytes_t data;
      int len = (length_override != 0) ? length_override : natural_len();
      data.push_back({transport_specific, msg_type});
      data.push_back({minor_version, version});
      push_be(data, len, 2);
      data.push_back(domain);
      data.push_back(minor_sdo_id);
      push_be(data, flags, 2);
      push_be(data, correction, 8);
      push_be(data, type_specific, 4);
      push_be(data, clock_id, 8);
      push_be(data, port_num, 2);
      push_be(data, sequence_id, 2);
      data.push_back(control);
      data.push_back(log_interval);
      case (msg_type)
        4'h0, 4'h1, 4'h8: begin
          push_be(data, ts_sec, 6);
          push_be(data, ts_ns, 4);
        end
        4'h2: begin
          push_be(data, ts_sec, 6);
          push_be(data, ts_ns, 4);
          push_be(data, 0, 10);
        end
        4'h3, 4'h9, 4'hA: begin
          push_be(data, ts_sec, 6);
          push_be(data, ts_ns, 4);
          push_be(data, req_clock_id, 8);
          push_be(data, req_port_num, 2);
        end
        default: for (int i = 0; i < body_len(msg_type); i++) data.push_back(8'h00);
      endcase
      foreach (extra[i]) data.push_back(extra[i]);
      return data;
    endfunction

    // returns 0 when the bytes cannot hold the header or the body of the type
    function bit unpack(const ref fz_bytes_t data, input int offset, input int available);
      if (available < 34) return 0;
      transport_specific = data[offset][7:4];
      msg_type = data[offset][3:0];
      minor_version = data[offset+1][7:4];
      version = data[offset+1][3:0];
      length_override = get16(data, offset + 2);
      domain = data[offset+4];
      minor_sdo_id = data[offset+5];
      flags = get16(data, offset + 6);
      correction = get64(data, offset + 8);
      type_specific = get32(data, offset + 16);
      clock_id = get64(data, offset + 20);
      port_num = get16(data, offset + 28);
      sequence_id = get16(data, offset + 30);
      control = data[offset+32];
      log_interval = data[offset+33];
      if (available < 34 + body_len(msg_type)) return 0;
      if (has_timestamp(msg_type)) begin
        ts_sec = {get16(data, offset + 34), get32(data, offset + 36)};
        ts_ns  = get32(data, offset + 40);
      end
      if (msg_type == 4'h3 || msg_type == 4'h9 || msg_type == 4'hA) begin
        req_clock_id = get64(data, offset + 44);
        req_port_num = get16(data, offset + 52);
      end
      extra.delete();
      return 1;
    endfunction

    function fz_ptp_msg copy();
      fz_ptp_msg other = new(msg_type);
      other.transport_specific = transport_specific;
      other.minor_version = minor_version;
      other.version = version;
      other.length_override = length_override;
      other.domain = domain;
      other.minor_sdo_id = minor_sdo_id;
      other.flags = flags;
      other.correction = correction;
      other.type_specific = type_specific;
      other.clock_id = clock_id;
      other.port_num = port_num;
      other.sequence_id = sequence_id;
      other.control = control;
      other.log_interval = log_interval;
      other.ts_sec = ts_sec;
      other.ts_ns = ts_ns;
      other.req_clock_id = req_clock_id;
      other.req_port_num = req_port_num;
      other.extra = extra;
      return other;
    endfunction

    function string describe();
      return $sformatf(
          "type %0h seq %0d dom %0d flags %04h corr %0d ts %0d.%09d",
          msg_type,
          sequence_id,
          domain,
          flags,
          correction,
          ts_sec,
          ts_ns
      );
    endfunction
  endclass

  // frame: ethernet, tags, ip and udp around a payload

  class fz_frame;
    fz_enc_e enc = ENC_L2;
    int vlans;
    bit [15:0] tpid[2] = '{16'h88A8, 16'h8100};
    bit [15:0] tci[2];
    bit [47:0] dst_mac = 48'h011B_1900_0000;
    bit [47:0] src_mac = 48'h0200_0000_0001;
    bit [15:0] ethertype = 16'h88F7;
    bit [5:0] dscp;
    bit [1:0] ecn;
    bit [7:0] ttl = 8'd1;
    bit [15:0] ip_id;
    bit [15:0] ip_frag;
    int ipv4_options;
    bit [31:0] ipv4_src = 32'hC0A8_0001;
    bit [31:0] ipv4_dst = 32'hE000_0181;
    bit [127:0] ipv6_src = 128'hFE80_0000_0000_0000_0000_0000_0000_0001;
    bit [127:0] ipv6_dst = 128'hFF02_0000_0000_0000_0000_0000_0000_006B;
    bit [7:0] ipv6_next = 8'd17;
    bit [7:0] ipv4_proto = 8'd17;
    bit [15:0] udp_src = 16'd319;
    bit [15:0] udp_dst = 16'd319;
    bit udp_csum_zero;
    bit ipv6_trailer;
    int ipv6_ext_headers;
    bit no_pad;
    int udp_len_adjust;
    int ip_len_adjust;
    fz_ptp_msg ptp;
    fz_bytes_t payload;

    function bit is_ptp();
      return ptp != null;
    endfunction

    function fz_bytes_t body();
      fz_bytes_t data;
      if (ptp != null) data = ptp.pack();
      else data = payload;
      return data;
    endfunction

    // frame bytes from the destination address, padded, without FCS
    function fz_bytes_t build();
      fz_bytes_t data;
      fz_bytes_t inner = body();
      push_be(data, dst_mac, 6);
      push_be(data, src_mac, 6);
      for (int i = 0; i < vlans; i++) begin
        push_be(data, tpid[i], 2);
        push_be(data, tci[i], 2);
      end
      case (enc)
        ENC_L2: begin
          push_be(data, ethertype, 2);
          foreach (inner[i]) data.push_back(inner[i]);
        end
        ENC_RAW:  foreach (inner[i]) data.push_back(inner[i]);
        ENC_IPV4: build_ipv4(data, inner);
        ENC_IPV6: build_ipv6(data, inner);
        default:  ;
      endcase
      if (!no_pad) while (data.size() < ETH_MIN_NO_FCS) data.push_back(8'h00);
      return data;
    endfunction

    function fz_bytes_t build_with_fcs();
      fz_bytes_t data = build();
      append_fcs(data);
      return data;
    endfunction

    local function void build_ipv4(ref fz_bytes_t data, input fz_bytes_t inner);
      int ip_start;
      int udp_start;
      int udp_len = 8 + inner.size();
      int header_len = 20 + 4 * ipv4_options;
      logic [15:0] csum;
      push_be(data, 16'h0800, 2);
      ip_start = data.size();
      data.push_back({4'd4, 4'(header_len / 4)});
      data.push_back({dscp, ecn});
      push_be(data, header_len + udp_len + ip_len_adjust, 2);
      push_be(data, ip_id, 2);
      push_be(data, ip_frag, 2);
      data.push_back(ttl);
      data.push_back(ipv4_proto);
      push_be(data, 0, 2);
      push_be(data, ipv4_src, 4);
      push_be(data, ipv4_dst, 4);
      for (int i = 0; i < 4 * ipv4_options; i++) data.push_back(8'h01);
      put16(data, ip_start + 10, ~fold16(sum16(data, ip_start, header_len)));
      udp_start = data.size();
      push_be(data, udp_src, 2);
      push_be(data, udp_dst, 2);
      push_be(data, udp_len + udp_len_adjust, 2);
      push_be(data, 0, 2);
      foreach (inner[i]) data.push_back(inner[i]);
      if (!udp_csum_zero) begin
        logic [31:0] acc = 0;
        acc += ipv4_src[31:16];
        acc += ipv4_src[15:0];
        acc += ipv4_dst[31:16];
        acc += ipv4_dst[15:0];
        acc += 32'd17;
        acc += udp_len;
        csum = ~fold16(sum16(data, udp_start, udp_len, acc));
        put16(data, udp_start + 6, (csum == 0) ? 16'hFFFF : csum);
      end
    endfunction

    local function void build_ipv6(ref fz_bytes_t data, input fz_bytes_t inner);
      int udp_start;
      int udp_len = 8 + inner.size() + (ipv6_trailer ? 2 : 0);
      logic [31:0] acc = 0;
      logic [15:0] csum;
      push_be(data, 16'h86DD, 2);
      push_be(data, {4'd6, dscp, ecn, 20'd0}, 4);
      push_be(data, udp_len + 8 * ipv6_ext_headers + ip_len_adjust, 2);
      data.push_back(ipv6_ext_headers > 0 ? 8'd0 : ipv6_next);
      data.push_back(ttl);
      push_be(data, ipv6_src, 16);
      push_be(data, ipv6_dst, 16);
      // hop-by-hop first, then destination options, each 8 bytes of padding options
      for (int i = 0; i < ipv6_ext_headers; i++) begin
        data.push_back(i + 1 < ipv6_ext_headers ? 8'd60 : ipv6_next);
        data.push_back(8'd0);
        push_be(data, 48'h0104_0000_0000, 6);
      end
      udp_start = data.size();
      push_be(data, udp_src, 2);
      push_be(data, udp_dst, 2);
      push_be(data, udp_len + udp_len_adjust, 2);
      push_be(data, 0, 2);
      foreach (inner[i]) data.push_back(inner[i]);
      if (ipv6_trailer) push_be(data, 0, 2);
      for (int i = 0; i < 8; i++) begin
        acc += ipv6_src[127-16*i-:16];
        acc += ipv6_dst[127-16*i-:16];
      end
      acc += udp_len;
      acc += 32'd17;
      csum = ~fold16(sum16(data, udp_start, udp_len, acc));
      put16(data, udp_start + 6, (csum == 0) ? 16'hFFFF : csum);
    endfunction
  endclass

  // parse result of frame bytes without FCS

  class fz_parsed;
    bit ok;
    string error;
    fz_enc_e enc;
    int vlans;
    bit [15:0] tci[2];
    bit [47:0] dst_mac;
    bit [47:0] src_mac;
    bit [15:0] ethertype;
    int ip_off = -1;
    int udp_off = -1;
    int ptp_off = -1;
    int ptp_avail;
    bit is_ptp;
    bit event_port;
    bit ipv4_csum_ok;
    bit udp_csum_ok;
    bit udp_csum_zero;
    bit [15:0] udp_len;
    bit [15:0] ip_len;
    fz_ptp_msg ptp;

    function string describe();
      if (!ok) return $sformatf("unparsed (%s)", error);
      if (!is_ptp) return $sformatf("non-ptp ethertype %04h", ethertype);
      return $sformatf("enc %0d vlans %0d %s", enc, vlans, ptp.describe());
    endfunction
  endclass

  function automatic fz_parsed parse_frame(const ref fz_bytes_t data);
    fz_parsed result = new();
    int offset = 12;
    bit [15:0] type_word;
    result.ok = 0;
    if (data.size() < 14) begin
      result.error = "short";
      return result;
    end
    result.dst_mac = {get16(data, 0), get32(data, 2)};
    result.src_mac = {get16(data, 6), get32(data, 8)};
    type_word = get16(data, offset);
    while ((type_word == 16'h8100 || type_word == 16'h88A8) && result.vlans < 2) begin
      if (data.size() < offset + 8) begin
        result.error = "short tag";
        return result;
      end
      result.tci[result.vlans] = get16(data, offset + 2);
      result.vlans++;
      offset += 4;
      type_word = get16(data, offset);
    end
    result.ethertype = type_word;
    offset += 2;
    result.ok = 1;
    if (type_word == 16'h88F7) begin
      result.enc = ENC_L2;
      result.ptp_off = offset;
      result.ptp_avail = data.size() - offset;
    end else if (type_word == 16'h0800) begin
      int header_len;
      logic [31:0] acc;
      result.enc = ENC_IPV4;
      result.ip_off = offset;
      if (data.size() < offset + 28) return result;
      header_len = 4 * data[offset][3:0];
      result.ip_len = get16(data, offset + 2);
      result.ipv4_csum_ok = fold16(sum16(data, offset, header_len)) == 16'hFFFF;
      if (data[offset+9] != 8'd17 || data.size() < offset + header_len + 8) return result;
      result.udp_off = offset + header_len;
      result.udp_len = get16(data, result.udp_off + 4);
      result.udp_csum_zero = get16(data, result.udp_off + 6) == 0;
      if (result.udp_off + result.udp_len <= data.size()) begin
        acc = 0;
        for (int i = 0; i < 4; i++) acc += get16(data, offset + 12 + 2 * i);
        acc += 32'd17;
        acc += result.udp_len;
        result.udp_csum_ok = result.udp_csum_zero ||
            fold16(sum16(data, result.udp_off, result.udp_len, acc)) == 16'hFFFF;
      end
    end else if (type_word == 16'h86DD) begin
      logic [31:0] acc;
      result.enc = ENC_IPV6;
      result.ip_off = offset;
      if (data.size() < offset + 48) return result;
      result.ip_len = get16(data, offset + 4);
      if (data[offset+6] != 8'd17) return result;
      result.udp_off = offset + 40;
      result.udp_len = get16(data, result.udp_off + 4);
      result.udp_csum_zero = get16(data, result.udp_off + 6) == 0;
      if (result.udp_off + result.udp_len <= data.size()) begin
        acc = 0;
        for (int i = 0; i < 16; i++) acc += get16(data, offset + 8 + 2 * i);
        acc += 32'd17;
        acc += result.udp_len;
        result.udp_csum_ok = fold16(sum16(data, result.udp_off, result.udp_len, acc)) == 16'hFFFF;
      end
    end else begin
      result.enc = ENC_RAW;
    end
    if (result.udp_off >= 0) begin
      bit [15:0] port = get16(data, result.udp_off + 2);
      if (port != 16'd319 && port != 16'd320) return result;
      result.event_port = port == 16'd319;
      result.ptp_off = result.udp_off + 8;
      result.ptp_avail = result.udp_len - 8;
      if (result.ptp_off + result.ptp_avail > data.size()) result.ptp_avail = data.size() - result.ptp_off;
    end
    if (result.ptp_off >= 0) begin
      result.ptp = new();
      result.is_ptp = result.ptp.unpack(data, result.ptp_off, result.ptp_avail);
      if (!result.is_ptp) result.ptp = null;
    end
    return result;
  endfunction

  // pcap writer, nanosecond timestamps

  class fz_pcap;
    int fd;
    int count;
    string path;

    function new(string path);
      this.path = path;
      fd = $fopen(path, "wb");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      put32(32'hA1B2_3C4D);
      put16le(16'd2);
      put16le(16'd4);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    endfunction

    local function void put32(logic [31:0] value);
      for (int i = 0; i < 4; i++) $fwrite(fd, "%c", value[8*i+:8]);
    endfunction

    local function void put16le(logic [15:0] value);
      $fwrite(fd, "%c%c", value[7:0], value[15:8]);
    endfunction

    function void write(const ref fz_bytes_t data, input longint unsigned time_ns);
      put32(32'(time_ns / 64'd1_000_000_000));
      put32(32'(time_ns % 64'd1_000_000_000));
      put32(data.size());
      put32(data.size());
      foreach (data[i]) $fwrite(fd, "%c", data[i]);
      count++;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

endpackage
