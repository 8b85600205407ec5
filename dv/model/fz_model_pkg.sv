package fz_model_pkg;

  import fz_pkg::*;
  import fz_frame_pkg::*;

  typedef logic [127:0] u128_t;
  typedef logic signed [127:0] s128_t;

  localparam u128_t NS_SEC = 128'd1_000_000_000;
  localparam u128_t FRAC_SEC = NS_SEC << 32;
  localparam u128_t TIME_MOD = (u128_t'(1) << 48) * FRAC_SEC;

  // build options of the block under test, set by the harness before any model is made
  class fz_build;
    static int num_ports = MAX_PORTS;
    static bit use_tc = 1;
    static bit use_p2p = 1;
    static bit use_ipv6 = 1;
  endclass

  // time arithmetic, 2^-32 ns

  function automatic u128_t time_total(fz_time_t value);
    return (u128_t'(value.sec) * NS_SEC + u128_t'(value.ns)) * (u128_t'(1) << 32) + u128_t'(value.frac);
  endfunction

  function automatic fz_time_t time_norm(u128_t total);
    fz_time_t value;
    total = total % TIME_MOD;
    value.sec = 48'(total / FRAC_SEC);
    value.ns = 30'((total >> 32) % NS_SEC);
    value.frac = total[31:0];
    return value;
  endfunction

  function automatic u128_t count_total(fz_count_t value);
    return {48'd0, value.ns, value.frac};
  endfunction

  // free-running time of cycle n
  function automatic u128_t free_total(longint n);
    if (n <= 4) return 0;
    return (u128_t'(n - 4) << 36) / 5;
  endfunction

  // timestamps and amounts, 2^-16 ns

  function automatic s128_t ts_units(fz_ts_t value);
    return s128_t'((u128_t'(value.sec) * NS_SEC + u128_t'(value.ns)) * 65536 + u128_t'(value.frac));
  endfunction

  function automatic s128_t time_units(fz_time_t value);
    return s128_t'((u128_t'(value.sec) * NS_SEC + u128_t'(value.ns)) * 65536 + u128_t'(value.frac[31:16]));
  endfunction

  function automatic fz_ts_t ts_from_units(s128_t amount);
    fz_ts_t value;
    s128_t  modulus = s128_t'((u128_t'(1) << 48) * NS_SEC * 65536);
    s128_t  reduced = amount % modulus;
    u128_t  total;
    if (reduced < 0) reduced += modulus;
    total = u128_t'(reduced);
    value.sec = 48'(total / (NS_SEC * 65536));
    value.ns = 30'((total / 65536) % NS_SEC);
    value.frac = total[15:0];
    return value;
  endfunction

  function automatic fz_corr_t count_units(fz_count_t value);
    return {value.ns, value.frac[31:16]};
  endfunction

  // domain table: lowest valid entry holding the number
  function automatic int map_domain(const ref fz_cfg_t cfg, input logic [7:0] domain);
    for (int i = 0; i < NUM_DOMAINS; i++) if (cfg.tb[i].map_valid && cfg.tb[i].domain == domain) return i;
    return -1;
  endfunction

  // the bytes that the header walker reads: four-byte groups from offset 2 modulo 4, each read only
  // when the word that completes it carries four data characters, which needs two more bytes
  function automatic fz_bytes_t read_view(const ref fz_bytes_t data);
    fz_bytes_t view;
    int reach = 2;
    while (reach + 6 <= data.size()) reach += 4;
    if (data.size() < 4) reach = 0;
    for (int i = 0; i < reach && i < data.size(); i++) view.push_back(data[i]);
    return view;
  endfunction

  // common header fields of a message whose header was not read in full
  function automatic void header_part(fz_ptp_msg msg, const ref fz_bytes_t view, input int offset, input int seen);
    msg.msg_type = 4'h0;
    msg.version = 4'h0;
    msg.domain = 8'h00;
    msg.flags = 16'h0000;
    msg.correction = 64'sd0;
    if (seen >= 4) begin
      msg.transport_specific = view[offset][7:4];
      msg.msg_type = view[offset][3:0];
      msg.minor_version = view[offset+1][7:4];
      msg.version = view[offset+1][3:0];
      msg.length_override = get16(view, offset + 2);
    end
    if (seen >= 8) begin
      msg.domain = view[offset+4];
      msg.minor_sdo_id = view[offset+5];
      msg.flags = get16(view, offset + 6);
    end
    if (seen >= 16) msg.correction = get64(view, offset + 8);
  endfunction

  // receive parse of one frame, bytes from the destination address through the FCS

  class fz_rx_result;
    bit is_ptp;
    bit event_msg;
    fz_drop_e drop;
    bit early_ok;
    int ptp_off;
    int ptp_seen;
    int udp_off;
    int ip_off;
    fz_encap_e encap;
    fz_ptp_msg ptp;
    int tb;
    bit edited;
    fz_corr_t net;
    bit insert;
    fz_ts_key_t key;
    fz_ts_entry_t entry;
    fz_bytes_t out;

    function string describe();
      return $sformatf("ptp %0d event %0d drop %0d tb %0d edited %0d insert %0d", is_ptp, event_msg, drop, tb, edited,
                       insert);
    endfunction
  endclass

  class fz_rx_model;
    bit use_tc   = fz_build::use_tc;
    bit use_p2p  = fz_build::use_p2p;
    bit use_ipv6 = fz_build::use_ipv6;

    // framing: error_char set when the frame ended on another control character
    function fz_rx_result parse(const ref fz_bytes_t data, input bit error_char, const ref fz_cfg_t cfg);
      fz_rx_result result = new();
      int frame_len = data.size();
      fz_bytes_t view = read_view(data);
      int offset = 12;
      int tags = 0;
      bit [15:0] type_word;
      int msg_len;
      int udp_len;
      bit ext_headers;
      bit ipv4_options;
      bit ipv4_more;
      int ip_payload;
      int ip_end;
      result.tb = -1;
      result.drop = DROP_NONE;
      result.out = data;
      result.udp_off = -1;
      result.ip_off = -1;
      if (view.size() < 14) return result;
      type_word = get16(view, 12);
      if (type_word == 16'h8100 || type_word == 16'h88A8) begin
        tags = 1;
        if (view.size() < 18) return result;
        type_word = get16(view, 16);
        if (type_word == 16'h8100) begin
          tags = 2;
          if (view.size() < 22) return result;
          type_word = get16(view, 20);
        end
      end
      offset = 14 + 4 * tags;

      // recognition
      if (type_word == 16'h88F7) begin
        result.encap   = ENCAP_L2;
        result.ptp_off = offset;
      end else if (type_word == 16'h0800) begin
        int ihl;
        if (view.size() < offset + 20) return result;
        ihl = view[offset][3:0];
        if (view[offset][7:4] != 4'd4 || ihl < 5) return result;
        if (get16(view, offset + 6) & 16'h1FFF) return result;
        if (view[offset+9] != 8'd17) return result;
        if (view.size() < offset + 4 * ihl + 4) return result;
        if (!(get16(view, offset + 4 * ihl + 2) inside {16'd319, 16'd320})) return result;
        result.encap = ENCAP_IPV4;
        result.ip_off = offset;
        result.udp_off = offset + 4 * ihl;
        result.ptp_off = result.udp_off + 8;
        ipv4_options = ihl > 5;
        ipv4_more = view[offset+6][5];
        ip_payload = get16(view, offset + 2) - 4 * ihl;
        ip_end = offset + get16(view, offset + 2);
      end else if (type_word == 16'h86DD && use_ipv6) begin
        int next;
        int header = offset + 40;
        if (view.size() < offset + 40) return result;
        if (view[offset][7:4] != 4'd6) return result;
        next = view[offset+6];
        while (next inside {0, 43, 44, 60}) begin
          if (view.size() < header + 2) return result;
          ext_headers = 1;
          next = view[header];
          header += 8 * (view[header+1] + 1);
        end
        if (next != 17) return result;
        if (view.size() < header + 4) return result;
        if (!(get16(view, header + 2) inside {16'd319, 16'd320})) return result;
        result.encap = ENCAP_IPV6;
        result.ip_off = offset;
        result.udp_off = header;
        result.ptp_off = header + 8;
        ip_payload = get16(view, offset + 4);
        ip_end = offset + 40 + get16(view, offset + 4);
      end else begin
        return result;
      end
      result.is_ptp = 1;

      // header fields as far as the walker reads them
      result.ptp = new();
      result.ptp_seen = view.size() - result.ptp_off;
      void'(result.ptp.unpack(view, result.ptp_off, result.ptp_seen));
      if (result.ptp_seen < 34) header_part(result.ptp, view, result.ptp_off, result.ptp_seen);
      msg_len = (result.ptp_seen >= 4) ? get16(view, result.ptp_off + 2) : 0;
      udp_len = (result.udp_off >= 0 && view.size() >= result.udp_off + 6) ? get16(view, result.udp_off + 4) : 0;
      result.event_msg = result.ptp_seen >= 4 && fz_is_event(result.ptp.msg_type) &&
          (result.encap == ENCAP_L2 || get16(view, result.udp_off + 2) == 16'd319);

      // checks, first failure decides
      if (error_char) result.drop = DROP_XGMII;
      else if (!fcs_ok(data)) result.drop = DROP_FCS;
      else if (ipv4_options) result.drop = DROP_IPV4_OPT;
      else if (ipv4_more) result.drop = DROP_IPV4_FRAG;
      else if (ext_headers) result.drop = DROP_IPV6_EXT;
      else if (frame_len < result.ptp_off + 38) result.drop = DROP_LEN_FRAME;
      else if (result.encap != ENCAP_L2 && (udp_len != ip_payload || ip_end > frame_len - 4))
        result.drop = DROP_UDP_LEN;
      else if (result.ptp.version != 4'd2) result.drop = DROP_VERSION;
      else if (msg_len < fz_min_msg_len(result.ptp.msg_type)) result.drop = DROP_LEN_TYPE;
      else if (result.encap != ENCAP_L2 && msg_len + 8 > udp_len) result.drop = DROP_LEN_FRAME;
      else if (result.encap == ENCAP_L2 && result.ptp_off + msg_len + 4 > frame_len) result.drop = DROP_LEN_FRAME;
      else if (map_domain(cfg, result.ptp.domain) < 0) result.drop = DROP_DOMAIN;

      result.early_ok = !ipv4_options && !ipv4_more && !ext_headers &&
          !(result.encap != ENCAP_L2 && udp_len != ip_payload) && result.ptp.version == 4'd2 &&
          msg_len >= fz_min_msg_len(result.ptp.msg_type) && !(result.encap != ENCAP_L2 && msg_len + 8 > udp_len);
      result.tb = (result.ptp_seen >= 8) ? map_domain(cfg, result.ptp.domain) : -1;
      return result;
    endfunction

    // full receive prediction: capture is the port's registered bus value, C(n - 1) and D(n - 1)
    function fz_rx_result predict(int port, const ref fz_bytes_t data, input bit error_char, const ref fz_cfg_t cfg,
                                  input fz_time_bus_t capture, input fz_link_delay_t link_delay);
      fz_rx_result result = parse(data, error_char, cfg);
      fz_port_cfg_t port_cfg = cfg.port[port];
      fz_corr_t count_now;
      fz_corr_t latency;
      if (!result.is_ptp || !result.event_msg || result.tb < 0) return result;
      latency   = {32'd0, port_cfg.rx_latency};
      count_now = count_units(capture.count) - latency;

      // transparent edit
      if (use_tc && result.early_ok && result.ptp_seen >= 20 && cfg.tb[result.tb].tc_mode inside {TC_E2E, TC_P2P} &&
          (result.ptp.msg_type == MSG_SYNC ||
           (result.ptp.msg_type == MSG_DELAY_REQ && cfg.tb[result.tb].tc_mode == TC_E2E))) begin
        fz_corr_t net = count_now;
        if (result.ptp.msg_type == MSG_SYNC) begin
          net -= fz_corr_t'(signed'(port_cfg.asymmetry));
          if (cfg.tb[result.tb].tc_mode == TC_P2P) net -= fz_corr_t'(link_delay);
        end
        result.edited = 1;
        result.net = net;
        result.out = edit_correction(data, result, -net);
      end

      // insertion
      if (result.drop == DROP_NONE && port_cfg.enable) begin
        fz_role_e role = cfg.ctx[port][result.tb].role;
        case (result.ptp.msg_type)
          MSG_SYNC: result.insert = role == ROLE_SLAVE || port_cfg.sw_timestamps;
          MSG_DELAY_REQ: result.insert = role == ROLE_MASTER || port_cfg.sw_timestamps;
          default: result.insert = (use_p2p && port_cfg.peer_enable) || port_cfg.sw_timestamps;
        endcase
      end
      if (result.insert) begin
        s128_t stamp = time_units(capture.dom[result.tb]) - s128_t'(port_cfg.rx_latency);
        result.key.tx = 0;
        result.key.event_type = fz_event_e'(result.ptp.msg_type[1:0]);
        result.key.tb = fz_tb_t'(result.tb);
        result.key.sequence_id = result.ptp.sequence_id;
        result.key.source = {result.ptp.clock_id, result.ptp.port_num};
        result.entry.ts = ts_from_units(stamp);
        result.entry.epoch = capture.epoch[result.tb];
        result.entry.tc_edit = result.edited;
        result.entry.count = result.edited ? result.net : count_now;
      end
      return result;
    endfunction
  endclass

  // transmit shim: own and transparent edits, insertion and drain

  class fz_tx_result;
    fz_rx_result parsed;
    bit own;
    bit transparent;
    bit one_step_sync;
    bit spoiled;
    bit insert;
    fz_consumer_e consumer;
    fz_ts_key_t key;
    fz_ts_entry_t entry;
    fz_ts_t egress;
    fz_corr_t egress_count;
    bit no_trailer;
    fz_bytes_t out;
  endclass

  function automatic void spoil_fcs(fz_tx_result result);
    fz_bytes_t spoiled = result.out;
    for (int i = 0; i < 4; i++) spoiled[spoiled.size()-4+i] ^= 8'hFF;
    result.out = spoiled;
    result.spoiled = 1;
  endfunction

  class fz_tx_model;
    bit use_tc = fz_build::use_tc;
    bit use_p2p = fz_build::use_p2p;
    fz_rx_model parser;

    function new();
      parser = new();
    endfunction

    // capture is the bus value of the cycle before the start character leaves; drain as sampled
    function fz_tx_result predict(int port, const ref fz_bytes_t data, input bit error_char, const ref fz_cfg_t cfg,
                                  input fz_time_bus_t capture, input fz_drain_t drain);
      fz_tx_result result = new();
      fz_rx_result parsed = parser.parse(data, error_char, cfg);
      fz_port_cfg_t port_cfg = cfg.port[port];
      int tb;
      fz_role_e role;
      fz_port_id_t own_id = {cfg.global_cfg.clock_id, 16'(port + 1)};
      fz_corr_t latency = {32'd0, port_cfg.tx_latency};
      result.parsed = parsed;
      result.out = data;
      if (!parsed.is_ptp || !parsed.event_msg) return result;
      // the post-reset window spoils event messages of unmapped domains too
      if (parsed.tb < 0) begin
        if (drain.all) spoil_fcs(result);
        return result;
      end
      tb = parsed.tb;
      role = cfg.ctx[port][tb].role;
      result.egress = ts_from_units(time_units(capture.dom[tb]) + s128_t'(port_cfg.tx_latency));
      result.egress_count = count_units(capture.count) + latency;
      if ({parsed.ptp.clock_id, parsed.ptp.port_num} == own_id) begin
        if (parsed.ptp.msg_type inside {MSG_SYNC, MSG_DELAY_REQ}) result.own = role inside {ROLE_MASTER, ROLE_SLAVE};
        else result.own = use_p2p && port_cfg.peer_enable;
      end
      result.transparent = !result.own && use_tc &&
          ((cfg.tb[tb].tc_mode == TC_E2E && parsed.ptp.msg_type inside {MSG_SYNC, MSG_DELAY_REQ}) ||
           (cfg.tb[tb].tc_mode == TC_P2P && parsed.ptp.msg_type == MSG_SYNC));

      // edits, whose correction apply waits for the whole common header to be read (o_hdr_valid)
      if (parsed.early_ok && parsed.ptp_seen >= 36) begin
        if (result.own && parsed.ptp.msg_type == MSG_SYNC && !parsed.ptp.two_step()) begin
          result.one_step_sync = 1;
          result.out = edit_one_step(data, parsed, result.egress, result.no_trailer);
        end else if (result.own && parsed.ptp.msg_type == MSG_PDELAY_RESP && !parsed.ptp.two_step()) begin
          result.out = edit_correction(data, parsed, result.egress_count);
        end else if (result.transparent && parsed.ptp.msg_type == MSG_SYNC) begin
          result.out = edit_correction(data, parsed, result.egress_count);
        end else if (result.transparent) begin
          result.out = edit_correction(data, parsed, result.egress_count - fz_corr_t'(signed'(port_cfg.asymmetry)));
        end
      end

      // drain spoils the fcs whatever the header checks say
      if (drain.all || drain.tb[tb]) spoil_fcs(result);

      // insertion
      if (parsed.drop == DROP_NONE && port_cfg.enable) begin
        if (result.own && ((parsed.ptp.msg_type == MSG_SYNC && parsed.ptp.two_step()) ||
                           parsed.ptp.msg_type == MSG_DELAY_REQ)) begin
          result.insert   = 1;
          result.consumer = CONS_XCHG;
        end else if (result.own && (parsed.ptp.msg_type == MSG_PDELAY_REQ ||
                                    (parsed.ptp.msg_type == MSG_PDELAY_RESP && parsed.ptp.two_step()))) begin
          result.insert   = 1;
          result.consumer = CONS_P2P;
        end else if (!result.own && port_cfg.sw_timestamps) begin
          result.insert   = 1;
          result.consumer = CONS_SW;
        end
      end
      if (result.insert) begin
        result.key.tx = 1;
        result.key.event_type = fz_event_e'(parsed.ptp.msg_type[1:0]);
        result.key.tb = fz_tb_t'(tb);
        result.key.sequence_id = parsed.ptp.sequence_id;
        result.key.source = {parsed.ptp.clock_id, parsed.ptp.port_num};
        result.entry.ts = result.egress;
        result.entry.epoch = capture.epoch[tb];
        result.entry.tc_edit = 0;
        result.entry.count = result.egress_count;
      end
      return result;
    endfunction
  endclass

  // one-step sync: originTimestamp and the fraction into correctionField
  function automatic fz_bytes_t edit_one_step(const ref fz_bytes_t data, input fz_rx_result where, input fz_ts_t egress,
                                              output bit no_trailer);
    fz_bytes_t out = data;
    int ts_off = where.ptp_off + 34;
    int corr_off = where.ptp_off + 8;
    fz_corr_t old_value = get64(data, corr_off);
    fz_corr_t new_value = old_value + {48'd0, egress.frac};
    logic [79:0] stamp = {egress.sec, 2'b00, egress.ns};
    no_trailer = 0;
    for (int i = 0; i < 8; i++) out[corr_off+i] = new_value[63-8*i-:8];
    for (int i = 0; i < 10; i++) out[ts_off+i] = stamp[79-8*i-:8];
    if (where.encap == ENCAP_IPV4) begin
      put16(out, where.udp_off + 6, 16'h0000);
    end else if (where.encap == ENCAP_IPV6) begin
      int msg_len = get16(data, where.ptp_off + 2);
      int udp_len = get16(data, where.udp_off + 4);
      if (udp_len >= msg_len + 10) begin
        // the trailer absorbs the change so the udp sum keeps its value
        int trailer_off = where.ptp_off + msg_len;
        logic [31:0] sum_in = sum16(data, where.udp_off, udp_len) % 32'd65535;
        logic [31:0] sum_kept = sum16(out, where.udp_off, udp_len) % 32'd65535;
        logic [31:0] sum_zero;
        logic [31:0] need;
        logic [15:0] value;
        if (sum_kept != sum_in) begin
          put16(out, trailer_off, 16'h0000);
          sum_zero = sum16(out, where.udp_off, udp_len) % 32'd65535;
          need = (sum_in + 32'd65535 - sum_zero) % 32'd65535;
          value = need[15:0];
          if (trailer_off % 2 == 1) value = {value[7:0], value[15:8]};
          if (value == 16'h0000) value = 16'hFFFF;
          put16(out, trailer_off, value);
        end
      end else begin
        no_trailer = 1;
      end
    end
    fix_fcs(data, out);
    return out;
  endfunction

  // the edit engine's correction rule, checksum and fcs upkeep

  function automatic fz_bytes_t edit_correction(const ref fz_bytes_t data, input fz_rx_result where,
                                                input fz_corr_t addend);
    fz_bytes_t out = data;
    int corr_off = where.ptp_off + 8;
    logic [64:0] sum;
    fz_corr_t old_value = get64(data, corr_off);
    logic [63:0] new_value;
    sum = {1'b0, old_value} + {1'b0, addend};
    new_value = sum[63:0];
    for (int i = 0; i < 8; i++) out[corr_off+i] = new_value[63-8*i-:8];

    // udp checksum
    if (where.encap == ENCAP_IPV4 || where.encap == ENCAP_IPV6) begin
      logic [15:0] old_csum = get16(data, where.udp_off + 6);
      if (!(where.encap == ENCAP_IPV4 && old_csum == 16'h0000)) begin
        logic [15:0] old_sum = ~old_csum;
        logic [31:0] delta = ones_mod(addend) + 32'd65535 - 32'(sum[64]);
        logic [31:0] r = ({16'd0, old_sum} + delta) % 32'd65535;
        logic [15:0] new_csum = (r == 0) ? 16'hFFFF : ~r[15:0];
        put16(out, where.udp_off + 6, new_csum);
      end
    end
    fix_fcs(data, out);
    return out;
  endfunction

  // value modulo 65535 of a 64-bit word in ones' complement terms
  function automatic logic [31:0] ones_mod(logic [63:0] value);
    logic [31:0] acc = 0;
    for (int i = 0; i < 4; i++) acc += {16'd0, value[16*i+:16]};
    return acc % 32'd65535;
  endfunction

  // fcs exclusive-or of the crc over the change, so a wrong fcs stays wrong
  function automatic void fix_fcs(const ref fz_bytes_t original, ref fz_bytes_t after);
    logic [31:0] crc = 0;
    int data_len = original.size() - 4;
    for (int i = 0; i < data_len; i++) begin
      crc ^= {24'd0, original[i] ^ after[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    for (int i = 0; i < 4; i++) after[data_len+i] = original[data_len+i] ^ crc[8*i+:8];
  endfunction

  // a frame on an XGMII word stream: its bytes from word 2 on, where each lies, and how it ended
  class fz_line_frame;
    int start;
    fz_bytes_t data;
    bit ctrl[$];
    int word_of[$];
    int lane_of[$];
    bit terminated;
    bit error_char;
    int last_word;
    int term_word = -1;
  endclass

  function automatic bit is_start(fz_xgmii_t word);
    return word.ctrl[0] && word.data[7:0] == 8'hFB;
  endfunction

  // frames as Receive parsing sees them: from a start character in lane 0 up to the first control
  // character after the start word, data lanes only; a start character in lane 0 always begins one
  function automatic void parser_frames(const ref fz_xgmii_t words[$], input int first, ref fz_line_frame frames[$]);
    fz_line_frame frame;
    frames.delete();
    for (int w = first; w < words.size(); w++) begin
      for (int lane = 0; lane < 4; lane++) begin
        logic [7:0] octet = words[w].data[8*lane+:8];
        bit control = words[w].ctrl[lane];
        if (frame == null) begin
          if (lane == 0 && is_start(words[w])) begin
            frame = new();
            frame.start = w;
          end
        end else if (w > frame.start && control) begin
          frame.terminated = octet == 8'hFD;
          frame.error_char = !frame.terminated;
          frame.last_word = w;
          frames.push_back(frame);
          frame = null;
          // a start character that ends a frame also begins the next one
          if (lane == 0 && is_start(words[w])) begin
            frame = new();
            frame.start = w;
          end
        end else if (w > frame.start + 1) begin
          frame.data.push_back(octet);
          frame.ctrl.push_back(1'b0);
          frame.word_of.push_back(w);
          frame.lane_of.push_back(lane);
        end
      end
    end
  endfunction

  // frames as the edit engine's request sets see them: from a start character in lane 0 through the
  // first word with a terminate, or up to the word before the next start; bytes of word 2 on up to
  // the terminate, control lanes included
  function automatic void engine_frames(const ref fz_xgmii_t words[$], input int first, ref fz_line_frame frames[$]);
    fz_line_frame frame;
    frames.delete();
    for (int w = first; w < words.size(); w++) begin
      if (is_start(words[w])) begin
        if (frame != null && frame.term_word < 0) begin
          frame.last_word = w - 1;
          frames.push_back(frame);
        end
        frame = new();
        frame.start = w;
      end
      if (frame == null || frame.term_word >= 0) continue;
      for (int lane = 0; lane < 4; lane++) begin
        logic [7:0] octet = words[w].data[8*lane+:8];
        bit control = words[w].ctrl[lane];
        if (frame.term_word >= 0) break;
        if (control && octet == 8'hFD && !(w == frame.start && lane == 0)) begin
          frame.term_word = w;
          frame.terminated = 1;
          frame.last_word = w;
          frames.push_back(frame);
        end else if (w >= frame.start + 2) begin
          frame.data.push_back(octet);
          frame.ctrl.push_back(control);
          frame.word_of.push_back(w);
          frame.lane_of.push_back(lane);
          if (control) frame.error_char = 1;
        end
      end
    end
  endfunction

  // the requests that a shim makes for one frame, each with the cycle of the word stream in which
  // it is made; the addend and the layout are no edit requests and carry no cycle
  class fz_edit_requests;
    bit corr;
    int corr_cycle;
    fz_corr_t addend;
    bit ovr;
    int ovr_cycle;
    fz_ts_t stamp;
    bit spoil;
    int spoil_cycle;
    fz_rx_result where;

    // a request in the cycle of the next start character or later is never made for this frame
    function void drop_from(int next_start);
      if (corr_cycle >= next_start) corr = 0;
      if (ovr_cycle >= next_start) ovr = 0;
      if (spoil_cycle >= next_start) spoil = 0;
    endfunction

    function bit any();
      return corr || ovr || spoil;
    endfunction
  endclass

  // the edits of one frame that holds a request set (Edit engine: corrections, overwrite, UDP
  // checksum, FCS, short frames); control lanes keep their characters
  function automatic void apply_requests(fz_line_frame frame, fz_edit_requests requests, output bit no_trailer,
                                         output bit spoiled_fcs);
    fz_bytes_t arrived = frame.data;
    fz_bytes_t result = frame.data;
    // a frame that the next start ends has no FCS, and its data bytes run to its last word
    int data_end = frame.terminated ? frame.data.size() - 4 : frame.data.size();
    fz_rx_result where = requests.where;
    int corr_off = where.ptp_off + 8;
    int ovr_off = where.ptp_off + 34;
    int csum_off = where.udp_off + 6;
    bit corr_fits = requests.corr && corr_off + 8 <= data_end;
    bit ovr_fits = requests.ovr && ovr_off + 10 <= data_end;
    logic [31:0] crc = 0;
    no_trailer  = 0;
    spoiled_fcs = 0;
    // the model's frame edits write an FCS, which a frame without one takes in four spare bytes
    if (!frame.terminated) begin
      repeat (4) arrived.push_back(8'h00);
      result = arrived;
    end
    if (requests.ovr && ovr_fits) begin
      result = edit_one_step(arrived, where, requests.stamp, no_trailer);
      if (!corr_fits) for (int i = 0; i < 8; i++) result[corr_off+i] = arrived[corr_off+i];
    end else if (requests.ovr) begin
      if (corr_fits) begin
        fz_corr_t value = get64(arrived, corr_off) + requests.addend;
        for (int i = 0; i < 8; i++) result[corr_off+i] = value[63-8*i-:8];
      end
      if (where.encap == ENCAP_IPV4 && csum_off + 2 <= data_end) put16(result, csum_off, 16'h0000);
    end else if (corr_fits) begin
      result = edit_correction(arrived, where, requests.addend);
    end

    if (!frame.terminated) begin
      repeat (4) begin
        void'(arrived.pop_back());
        void'(result.pop_back());
      end
    end

    // only data lanes change, and the FCS follows the change of the data bytes
    for (int i = 0; i < data_end; i++) if (frame.ctrl[i]) result[i] = arrived[i];
    for (int i = 0; i < data_end && i >= 0; i++) begin
      crc ^= {24'd0, arrived[i] ^ result[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    if (requests.spoil) crc = ~crc;
    for (int i = 0; i < 4 && frame.terminated; i++) begin
      int k = data_end + i;
      if (k < 0) continue;
      result[k] = frame.ctrl[k] ? arrived[k] : arrived[k] ^ crc[8*i+:8];
    end
    spoiled_fcs = requests.spoil && frame.terminated;
    frame.data = result;
  endfunction

  // the edit engine over one word stream: frames take one of two request sets at their start
  // character, a frame without an edit request gives its set back at the next start, one with an
  // edit request holds it through ten cycles result its last word, and a frame left without a set
  // that has an edit request leaves with its FCS inverted (Edit engine, Request sets)
  class fz_line_model;
    int refused;
    int spoiled;
    int no_trailer;
    int edited;
    int dropped_requests;
    int refused_starts[$];
    // each frame's words, set and requests, for the report of a difference
    int frame_first[$];
    int frame_last[$];
    string frame_text[$];

    // requests are keyed by the word of their frame's start character; out holds the words as they
    // leave, at the same indexes as the words that entered
    function void run(const ref fz_xgmii_t words[$], input int first, fz_edit_requests requests[int],
                      ref fz_xgmii_t out[$]);
      fz_line_frame frames[$];
      int holder_last[2];
      bit holder_request[2];
      int holder_frame[2];
      int previous = -1;
      int set_of[$];
      out = words;
      engine_frames(words, first, frames);
      for (int i = 0; i < 2; i++) holder_frame[i] = -1;
      foreach (frames[f]) begin
        fz_line_frame frame = frames[f];
        fz_edit_requests own;
        int m = frame.start;
        int set = -1;
        bit has_request = 0;
        if (requests.exists(m)) begin
          own = requests[m];
          if (f + 1 < frames.size()) begin
            bit before_next = own.any();
            own.drop_from(frames[f+1].start);
            if (before_next && !own.any()) dropped_requests++;
          end
          has_request = own.any();
        end

        // sets given back in this cycle
        for (int i = 0; i < 2; i++) begin
          if (holder_frame[i] < 0) continue;
          if (!holder_request[i] && holder_frame[i] == previous) holder_frame[i] = -1;
          else if (holder_request[i] && holder_last[i] + 10 < m) holder_frame[i] = -1;
        end
        for (int i = 0; i < 2 && set < 0; i++) if (holder_frame[i] < 0) set = i;
        if (set >= 0) begin
          holder_frame[set] = f;
          holder_request[set] = has_request;
          holder_last[set] = frame.last_word;
        end
        previous = f;
        frame_first.push_back(m);
        frame_last.push_back(frame.last_word);
        frame_text.push_back($sformatf(
                             "frame of words %0d to %0d, terminate %0d, set %0d, requests %s",
                             m,
                             frame.last_word,
                             frame.term_word,
                             set,
                             own == null ? "none" : $sformatf(
                             "corr %0d at %0d, ovr %0d at %0d, spoil %0d at %0d, ptp_off %0d seen %0d",
                             own.corr,
                             own.corr_cycle,
                             own.ovr,
                             own.ovr_cycle,
                             own.spoil,
                             own.spoil_cycle,
                             own.where.ptp_off,
                             own.where.ptp_seen
                             )
                             ));
        if (!has_request) continue;

        if (set >= 0) begin
          bit trailer_missing;
          bit spoiled_fcs;
          apply_requests(frame, own, trailer_missing, spoiled_fcs);
          if (frame.terminated && frame.term_word > frame.start + 2) begin
            if (spoiled_fcs) spoiled++;
            if (trailer_missing) no_trailer++;
          end
          edited++;
        end else begin
          // refused: the FCS bytes are inverted where a spoil would invert them
          if (frame.terminated) begin
            int data_end = frame.data.size() - 4;
            for (int k = data_end; k < frame.data.size(); k++)
            if (k >= 0 && !frame.ctrl[k]) frame.data[k] ^= 8'hFF;
            if (frame.term_word > frame.start + 2) refused++;
            refused_starts.push_back(m);
          end
        end
        foreach (frame.data[k]) out[frame.word_of[k]].data[8*frame.lane_of[k]+:8] = frame.data[k];
      end
    endfunction

    function string describe(int word);
      foreach (frame_first[i]) if (frame_first[i] <= word && word <= frame_last[i]) return frame_text[i];
      return "no frame";
    endfunction
  endclass

  // exchange arithmetic, 2^-16 ns in and 2^-17 ns out

  localparam s128_t ONE_WAY_LIMIT = (s128_t'(1) <<< 61) - 1;

  function automatic s128_t ts_diff(fz_ts_t a, fz_ts_t b, output bit saturated);
    s128_t seconds = s128_t'(a.sec) - s128_t'(b.sec);
    s128_t value;
    saturated = 0;
    if (seconds >= 32768 || seconds <= -32768) begin
      saturated = 1;
      return seconds > 0 ? ONE_WAY_LIMIT : -ONE_WAY_LIMIT;
    end
    value = (seconds * 1_000_000_000 + (s128_t'(a.ns) - s128_t'(b.ns))) * 65536 + (s128_t'(a.frac) - s128_t'(b.frac));
    return value;
  endfunction

  function automatic s128_t clamp_one_way(s128_t value, ref bit saturated);
    if (value > ONE_WAY_LIMIT) begin
      saturated = 1;
      return ONE_WAY_LIMIT;
    end
    if (value < -ONE_WAY_LIMIT) begin
      saturated = 1;
      return -ONE_WAY_LIMIT;
    end
    return value;
  endfunction

  class fz_exchange;
    fz_ts_t t1;
    fz_ts_t t2;
    fz_ts_t t3;
    fz_ts_t t4;
    logic signed [63:0] c_sync;
    logic signed [63:0] c_follow_up;
    logic signed [63:0] c_delay_resp;
    logic signed [31:0] asymmetry;
    fz_epoch_t epoch;
    fz_tb_t tb;

    // measurement as the exchange unit forms it for the servo
    function fz_meas_t e2e();
      fz_meas_t meas;
      bit sat_a;
      bit sat_b;
      s128_t ms = ts_diff(t2, t1, sat_a);
      s128_t sm = ts_diff(t4, t3, sat_b);
      if (!sat_a) ms = clamp_one_way(ms - c_sync - c_follow_up - asymmetry, sat_a);
      if (!sat_b) sm = clamp_one_way(sm - c_delay_resp + asymmetry, sat_b);
      meas = '0;
      meas.tb = tb;
      meas.kind = MEAS_E2E;
      meas.epoch = epoch;
      meas.saturated = sat_a || sat_b;
      meas.master_to_slave = 64'(2 * ms);
      meas.slave_to_master = 64'(2 * sm);
      meas.delay = 64'(ms + sm);
      meas.offset = 64'(ms - sm);
      return meas;
    endfunction

    // measurement of a slave context on a peer-delay port, with the port's link delay in place of t3 and t4
    function fz_meas_t p2p(fz_link_delay_t link_delay);
      fz_meas_t meas;
      bit sat;
      s128_t ms = ts_diff(t2, t1, sat);
      s128_t delay = s128_t'(link_delay);
      if (!sat) ms = clamp_one_way(ms - c_sync - c_follow_up - asymmetry, sat);
      meas = '0;
      meas.tb = tb;
      meas.kind = MEAS_P2P;
      meas.epoch = epoch;
      meas.saturated = sat;
      meas.master_to_slave = 64'(2 * ms);
      meas.slave_to_master = 64'(2 * (2 * delay - ms));
      meas.delay = 64'(2 * delay);
      meas.offset = 64'(2 * (ms - delay));
      return meas;
    endfunction
  endclass

  // frame generator: a descriptor built from the egress port's template
  function automatic fz_bytes_t gen_frame(const ref fz_cfg_t cfg, input fz_gen_desc_t desc);
    fz_template_t tpl = cfg.port[desc.port].template_hdr;
    fz_frame frame = new();
    logic [3:0] msg_type;
    bit peer;
    case (desc.kind)
      GEN_SYNC: msg_type = 4'h0;
      GEN_DELAY_REQ: msg_type = 4'h1;
      GEN_PDELAY_REQ: msg_type = 4'h2;
      GEN_PDELAY_RESP: msg_type = 4'h3;
      GEN_FOLLOW_UP: msg_type = 4'h8;
      GEN_DELAY_RESP: msg_type = 4'h9;
      default: msg_type = 4'hA;
    endcase
    peer = msg_type inside {4'h2, 4'h3, 4'hA};
    frame.enc = tpl.encap == ENCAP_IPV4 ? ENC_IPV4 :
        ((tpl.encap == ENCAP_IPV6 && fz_build::use_ipv6) ? ENC_IPV6 : ENC_L2);
    frame.vlans = tpl.vlans > 2 ? 2 : tpl.vlans;
    frame.tpid[0] = tpl.outer_tpid;
    frame.tpid[1] = 16'h8100;
    frame.tci[0] = tpl.outer_tci;
    frame.tci[1] = tpl.inner_tci;
    frame.dst_mac = peer ? tpl.dst_mac_peer : tpl.dst_mac;
    frame.src_mac = tpl.src_mac;
    frame.dscp = tpl.dscp;
    frame.ttl = tpl.ttl;
    frame.ipv4_src = tpl.ipv4_src;
    frame.ipv4_dst = peer ? tpl.ipv4_dst_peer : tpl.ipv4_dst;
    frame.ipv6_src = tpl.ipv6_src;
    frame.ipv6_dst = peer ? tpl.ipv6_dst_peer : tpl.ipv6_dst;
    frame.udp_dst = fz_is_event(msg_type) ? 16'd319 : 16'd320;
    frame.udp_src = frame.udp_dst;
    frame.udp_csum_zero = 1;
    frame.ipv6_trailer = fz_is_event(msg_type);
    frame.ptp = new(msg_type);
    frame.ptp.transport_specific = frame.enc == ENC_IPV4 ? 4'd1 : 4'd0;
    frame.ptp.domain = cfg.tb[desc.tb].domain;
    frame.ptp.clock_id = cfg.global_cfg.clock_id;
    frame.ptp.port_num = 16'(desc.port + 1);
    frame.ptp.sequence_id = desc.sequence_id;
    frame.ptp.log_interval = desc.log_interval;
    if (msg_type inside {4'h0, 4'h3}) frame.ptp.set_two_step(desc.two_step);
    case (msg_type)
      4'h8: frame.ptp.correction = desc.correction + {48'd0, desc.timestamp.frac};
      4'h9: frame.ptp.correction = desc.correction - {48'd0, desc.timestamp.frac};
      4'h3, 4'hA: frame.ptp.correction = desc.correction - desc.count;
      default: frame.ptp.correction = desc.correction;
    endcase
    if (msg_type inside {4'h8, 4'h9}) begin
      frame.ptp.ts_sec = desc.timestamp.sec;
      frame.ptp.ts_ns  = {2'b00, desc.timestamp.ns};
    end
    if (msg_type inside {4'h3, 4'h9, 4'hA}) begin
      frame.ptp.req_clock_id = desc.requesting.clock_id;
      frame.ptp.req_port_num = desc.requesting.port_num;
    end
    return frame.build();
  endfunction

  // frame generator arbitration
  // the model keeps the descriptors offered on each input and picks the next one to take. A software
  // request that is pending while 64 frames of other classes are taken goes ahead of every class but
  // Follow_Up, and the count restarts when a software frame is taken.
  localparam int GEN_INPUTS = 8;
  localparam int GEN_SOFTWARE = 7;
  localparam int GEN_SOFTWARE_WAIT = 64;

  class fz_gen_order_model;
    string waiting[GEN_INPUTS][$];
    int last_served[5] = '{default: -1};
    int others_taken;

    static function int class_of(int kind);
      case (kind)
        GEN_FOLLOW_UP: return 1;
        GEN_PDELAY_RESP_FU, GEN_DELAY_RESP, GEN_PDELAY_RESP: return 2;
        GEN_SYNC, GEN_DELAY_REQ, GEN_PDELAY_REQ: return 3;
        default: return 4;
      endcase
    endfunction

    // round-robin order of the kinds inside the second and third classes
    static function int rank(int kind, int position);
      int second[3] = '{GEN_PDELAY_RESP_FU, GEN_DELAY_RESP, GEN_PDELAY_RESP};
      int third [3] = '{GEN_SYNC, GEN_DELAY_REQ, GEN_PDELAY_REQ};
      return class_of(kind) == 2 ? second[position] : third[position];
    endfunction

    function void offer(int kind, string name);
      waiting[kind].push_back(name);
    endfunction

    // a take the model did not pick itself, such as one before it started
    function void served(int kind);
      last_served[class_of(kind)] = kind;
      if (kind == GEN_SOFTWARE) others_taken = 0;
      else if (waiting[GEN_SOFTWARE].size() != 0) others_taken++;
    endfunction

    // the next kind taken and the name of its descriptor, -1 when nothing is offered
    function int pick(output string name);
      int kind = -1;
      name = "";
      if (waiting[GEN_FOLLOW_UP].size() != 0) kind = GEN_FOLLOW_UP;
      else if (waiting[GEN_SOFTWARE].size() != 0 && others_taken >= GEN_SOFTWARE_WAIT) kind = GEN_SOFTWARE;
      for (int level = 2; level <= 3 && kind < 0; level++) begin
        int any = level == 2 ? GEN_DELAY_RESP : GEN_SYNC;
        int start = 0;
        for (int position = 0; position < 3; position++)
        if (rank(any, position) == last_served[level]) start = (position + 1) % 3;
        for (int step = 0; step < 3 && kind < 0; step++)
        if (waiting[rank(any, (start+step)%3)].size() != 0) kind = rank(any, (start + step) % 3);
      end
      if (kind < 0 && waiting[GEN_SOFTWARE].size() != 0) kind = GEN_SOFTWARE;
      if (kind < 0) return -1;
      name = waiting[kind].pop_front();
      served(kind);
      return kind;
    endfunction
  endclass

  // slave context of the exchange unit: Sync and Follow_Up matching, the Delay_Req half and
  // exchange formation, fed with messages in the order they reach the context

  function automatic bit seq_ahead(logic [15:0] a, logic [15:0] b);
    logic [15:0] difference = a - b;
    return difference >= 16'd1 && difference <= 16'd32767;
  endfunction

  class fz_slave_model;
    fz_port_id_t parent;
    fz_port_id_t own;
    logic signed [31:0] asymmetry;
    fz_tb_t tb;

    bit last_valid;
    logic [15:0] last_seq;
    int sync_state;
    bit sync_used;
    logic [15:0] sync_seq;
    fz_ts_t t1;
    fz_ts_t t2;
    fz_epoch_t t2_epoch;
    logic signed [63:0] c_sync;
    logic signed [63:0] c_follow_up;
    bit early_valid;
    logic [15:0] early_seq;
    fz_ts_t early_t1;
    logic signed [63:0] early_c;

    bit request_valid;
    logic [15:0] request_seq;
    bit t3_valid;
    fz_ts_t t3;
    fz_epoch_t t3_epoch;
    bit response_valid;
    fz_ts_t t4;
    logic signed [63:0] c_delay_resp;
    bit request_used;

    int identity_discards;
    int range_discards;
    int epoch_discards;
    fz_meas_t measurements[$];

    localparam int SYNC_EMPTY = 0;
    localparam int SYNC_WAITING = 1;
    localparam int SYNC_COMPLETE = 2;

    function void clear_pending();
      sync_state  = SYNC_EMPTY;
      early_valid = 0;
      last_valid  = 0;
    endfunction

    local function void try_form();
      fz_exchange exchange;
      if (!(sync_state == SYNC_COMPLETE && !sync_used && request_valid && t3_valid && response_valid && !request_used))
        return;
      if (t2_epoch != t3_epoch) begin
        epoch_discards++;
        return;
      end
      exchange = new();
      exchange.t1 = t1;
      exchange.t2 = t2;
      exchange.t3 = t3;
      exchange.t4 = t4;
      exchange.c_sync = c_sync;
      exchange.c_follow_up = c_follow_up;
      exchange.c_delay_resp = c_delay_resp;
      exchange.asymmetry = asymmetry;
      exchange.epoch = t2_epoch;
      exchange.tb = tb;
      measurements.push_back(exchange.e2e());
      sync_used = 1;
      request_used = 1;
    endfunction

    function void on_sync(fz_ptp_msg msg, bit rx_valid, fz_ts_entry_t rx);
      fz_ts_t body = '{sec: msg.ts_sec, ns: msg.ts_ns[29:0], frac: 16'd0};
      if ({msg.clock_id, msg.port_num} != parent) begin
        identity_discards++;
        return;
      end
      if (!msg.two_step() && msg.ts_ns >= 32'd1_000_000_000) begin
        range_discards++;
        return;
      end
      if (!rx_valid) return;
      if (last_valid && !seq_ahead(msg.sequence_id, last_seq)) return;
      last_valid = 1;
      last_seq = msg.sequence_id;
      sync_seq = msg.sequence_id;
      sync_used = 0;
      t2 = rx.ts;
      t2_epoch = rx.epoch;
      c_sync = msg.correction;
      if (!msg.two_step()) begin
        sync_state = SYNC_COMPLETE;
        t1 = body;
        c_follow_up = 0;
        if (early_valid && !seq_ahead(early_seq, msg.sequence_id)) early_valid = 0;
      end else if (early_valid && early_seq == msg.sequence_id) begin
        sync_state = SYNC_COMPLETE;
        t1 = early_t1;
        c_follow_up = early_c;
        early_valid = 0;
      end else begin
        sync_state = SYNC_WAITING;
        if (early_valid && !seq_ahead(early_seq, msg.sequence_id)) early_valid = 0;
      end
      try_form();
    endfunction

    function void on_follow_up(fz_ptp_msg msg);
      fz_ts_t body = '{sec: msg.ts_sec, ns: msg.ts_ns[29:0], frac: 16'd0};
      if ({msg.clock_id, msg.port_num} != parent) begin
        identity_discards++;
        return;
      end
      if (msg.ts_ns >= 32'd1_000_000_000) begin
        range_discards++;
        return;
      end
      if (sync_state == SYNC_WAITING && msg.sequence_id == sync_seq) begin
        sync_state = SYNC_COMPLETE;
        t1 = body;
        c_follow_up = msg.correction;
        try_form();
      end else if (!last_valid || seq_ahead(msg.sequence_id, last_seq)) begin
        early_valid = 1;
        early_seq = msg.sequence_id;
        early_t1 = body;
        early_c = msg.correction;
      end
    endfunction

    function void on_launch(logic [15:0] seq_number);
      request_valid = 1;
      request_seq = seq_number;
      t3_valid = 0;
      response_valid = 0;
      request_used = 0;
    endfunction

    // a result for another request, or a second one for this request, is ignored
    function void on_t3(logic [15:0] seq_number, bit hit, fz_ts_t value, fz_epoch_t epoch);
      if (!request_valid || seq_number != request_seq || t3_valid) return;
      if (!hit) begin
        request_valid = 0;
        return;
      end
      t3_valid = 1;
      t3 = value;
      t3_epoch = epoch;
      try_form();
    endfunction

    function void on_delay_resp(fz_ptp_msg msg);
      if ({msg.clock_id, msg.port_num} != parent) begin
        identity_discards++;
        return;
      end
      if (msg.ts_ns >= 32'd1_000_000_000) begin
        range_discards++;
        return;
      end
      if (!request_valid || msg.sequence_id != request_seq || {msg.req_clock_id, msg.req_port_num} != own ||
          response_valid) begin
        identity_discards++;
        return;
      end
      response_valid = 1;
      t4 = '{sec: msg.ts_sec, ns: msg.ts_ns[29:0], frac: 16'd0};
      c_delay_resp = msg.correction;
      try_form();
    endfunction
  endclass

  // record sizes of the Registers and CPU path chapters
  localparam int SW_TS_WORDS = 11;
  localparam int INPUT_TS_WORDS = 21;
  localparam int SWQ_META_WORDS = 8;

  // software transmit timestamp record of the Registers chapter (SW_TS_0 to SW_TS_10)
  function automatic void sw_ts_record(input int port, input fz_tx_result tx,
                                       output logic [31:0] words[SW_TS_WORDS]);
    words[0] = {
      1'b1,
      3'(port),
      tx.key.tx,
      tx.key.event_type,
      tx.key.tb,
      tx.entry.epoch[1:0],
      tx.entry.tc_edit,
      4'd0,
      tx.key.sequence_id
    };
    words[1] = tx.key.source[79:48];
    words[2] = tx.key.source[47:16];
    words[3] = {tx.key.source[15:0], tx.entry.ts.sec[47:32]};
    words[4] = tx.entry.ts.sec[31:0];
    words[5] = {2'd0, tx.entry.ts.ns};
    words[6] = {16'd0, tx.entry.ts.frac};
    words[7] = tx.entry.epoch[63:32];
    words[8] = tx.entry.epoch[31:0];
    words[9] = tx.entry.count[63:32];
    words[10] = tx.entry.count[31:0];
  endfunction

  // 1PPS and event timestamp record of the Registers chapter (INPUT_TS_0 to INPUT_TS_20)
  function automatic void input_ts_record(input int source, input fz_ts_t [NUM_DOMAINS-1:0] stamps,
                                          input fz_epoch_t [NUM_DOMAINS-1:0] epochs,
                                          output logic [31:0] words[INPUT_TS_WORDS]);
    words[0] = {1'b1, 29'd0, 2'(source)};
    for (int t = 0; t < NUM_DOMAINS; t++) begin
      words[1+3*t] = {stamps[t].frac, stamps[t].sec[47:32]};
      words[2+3*t] = stamps[t].sec[31:0];
      words[3+3*t] = {2'd0, stamps[t].ns};
      words[13+2*t] = epochs[t][63:32];
      words[14+2*t] = epochs[t][31:0];
    end
  endfunction

  // software receive queue: record metadata and the token bucket (CPU path)

  // the record the CPU path chapter gives for a trapped frame and its store entry
  function automatic void swq_meta(const ref fz_bytes_t data, input int port, input bit ptp, input int tb,
                                   input logic [3:0] msg_type, input bit hit, input fz_ts_entry_t entry,
                                   output logic [31:0] meta[SWQ_META_WORDS]);
    meta[0] = 32'(data.size());
    meta[0][18:16] = 3'(port);
    meta[0][20] = ptp;
    meta[0][21] = tb >= 0;
    meta[0][23:22] = tb >= 0 ? 2'(tb) : 2'd0;
    meta[0][24] = hit;
    meta[0][31:28] = ptp ? msg_type : 4'd0;
    for (int i = 1; i < SWQ_META_WORDS; i++) meta[i] = 0;
    if (hit) begin
      meta[0][25] = entry.tc_edit;
      meta[0][27:26] = entry.epoch[1:0];
      meta[1] = {entry.ts.frac, entry.ts.sec[47:32]};
      meta[2] = entry.ts.sec[31:0];
      meta[3] = {2'd0, entry.ts.ns};
      meta[4] = entry.count[63:32];
      meta[5] = entry.count[31:0];
      meta[6] = entry.epoch[63:32];
      meta[7] = entry.epoch[31:0];
    end
  endfunction

  // token bucket of the CPU path chapter: tokens arrive in cycles k x period - 1 unless the bucket
  // is full, and a frame reads the bucket in its decision cycle before that cycle's token
  function automatic int bucket_admits(const ref longint decide[$], input int burst, input int period,
                                       output bit admitted[$]);
    int tokens = burst;
    int passed = 0;
    longint next_gain = period - 1;
    admitted.delete();
    foreach (decide[i]) begin
      bit full_before;
      bit pass;
      while (next_gain < decide[i]) begin
        if (tokens < burst) tokens++;
        next_gain += period;
      end
      full_before = tokens == burst;
      pass = tokens > 0;
      if (pass) tokens--;
      if (next_gain == decide[i]) begin
        if (!full_before) tokens++;
        next_gain += period;
      end
      admitted.push_back(pass);
      passed += pass;
    end
    return passed;
  endfunction

  // peer-delay requester of one port: matching with the discard counters, turnaround and the mean link
  // delay limited to 1 ms, all in 2^-16 ns

  typedef enum int {
    PEER_ACCEPTED,
    PEER_FOREIGN,
    PEER_RESP_LATE,
    PEER_RESP_DUPLICATE,
    PEER_RESP_LOST,
    PEER_FU_LATE,
    PEER_FU_DUPLICATE
  } fz_peer_verdict_e;

  class fz_peer_requester_model;
    fz_port_id_t own_id;
    bit active;
    bit done;
    logic [15:0] sequence_id;
    bit have_t1;
    fz_corr_t t1;
    bit have_resp;
    bit two_step;
    fz_port_id_t responder;
    fz_corr_t t4;
    fz_corr_t c_resp;
    logic [47:0] sec2;
    logic [31:0] ns2;
    bit have_follow_up;
    fz_corr_t c_follow_up;
    logic [47:0] sec3;
    logic [31:0] ns3;

    bit link_valid;
    bit link_saturated;
    fz_link_delay_t link_delay;
    int results;
    int computed;
    int saturated;
    int body_discards;
    longint last_doubled;

    // counters 19 to 25 of the port
    int resp_lost;
    int resp_late;
    int resp_duplicate;
    int fu_lost;
    int fu_late;
    int fu_duplicate;
    int foreign;

    function new(fz_port_id_t own_id);
      this.own_id = own_id;
    endfunction

    function void disable_port();
      active = 0;
      link_valid = 0;
      link_saturated = 0;
      link_delay = 0;
      results = 0;
    endfunction

    // a launch replaces the request, which is counted lost when it got no further than its response
    function void on_launch(logic [15:0] seq_number);
      if (active && !done) begin
        if (!have_resp) resp_lost++;
        else if (two_step && !have_follow_up) fu_lost++;
      end
      active = 1;
      done = 0;
      sequence_id = seq_number;
      have_t1 = 0;
      have_resp = 0;
      have_follow_up = 0;
    endfunction

    function void on_t1(logic [15:0] seq_number, bit hit, fz_corr_t count);
      if (!active || done || seq_number != sequence_id || have_t1) return;
      if (!hit) begin
        active = 0;
        return;
      end
      have_t1 = 1;
      t1 = count;
      try_complete();
    endfunction

    function fz_peer_verdict_e on_resp(fz_ptp_msg msg, int tb, bit rx_valid, fz_corr_t count);
      if (tb != 0 || {msg.req_clock_id, msg.req_port_num} != own_id) begin
        foreign++;
        return PEER_FOREIGN;
      end
      if (!active || msg.sequence_id != sequence_id) begin
        resp_late++;
        return PEER_RESP_LATE;
      end
      if (have_resp) begin
        resp_duplicate++;
        return PEER_RESP_DUPLICATE;
      end
      if (!rx_valid) begin
        active = 0;
        resp_lost++;
        return PEER_RESP_LOST;
      end
      have_resp = 1;
      t4 = count;
      c_resp = fz_corr_t'(msg.correction);
      two_step = msg.two_step();
      responder = {msg.clock_id, msg.port_num};
      sec2 = msg.ts_sec;
      ns2 = msg.ts_ns;
      try_complete();
      return PEER_ACCEPTED;
    endfunction

    function fz_peer_verdict_e on_follow_up(fz_ptp_msg msg, int tb);
      if (tb != 0 || {msg.req_clock_id, msg.req_port_num} != own_id) begin
        foreign++;
        return PEER_FOREIGN;
      end
      if (!active || msg.sequence_id != sequence_id || !have_resp || !two_step) begin
        fu_late++;
        return PEER_FU_LATE;
      end
      if ({msg.clock_id, msg.port_num} != responder) begin
        foreign++;
        return PEER_FOREIGN;
      end
      if (have_follow_up) begin
        fu_duplicate++;
        return PEER_FU_DUPLICATE;
      end
      have_follow_up = 1;
      c_follow_up = fz_corr_t'(msg.correction);
      sec3 = msg.ts_sec;
      ns3 = msg.ts_ns;
      try_complete();
      return PEER_ACCEPTED;
    endfunction

    // a complete request stays outstanding as computed, so later answers count as duplicates
    local function void try_complete();
      fz_corr_t turnaround;
      logic signed [63:0] doubled;
      longint mean;
      if (!active || done || !have_t1 || !have_resp || (two_step && !have_follow_up)) return;
      done = 1;
      computed++;
      turnaround = c_resp;
      if (two_step) begin
        logic [47:0] seconds = sec3 - sec2;
        if (ns2 >= 1_000_000_000 || ns3 >= 1_000_000_000 || !(seconds inside {48'd0, 48'd1})) begin
          body_discards++;
          return;
        end
        turnaround = c_resp + c_follow_up +
            fz_corr_t'((longint'(seconds) * 1_000_000_000 + (longint'(ns3) - longint'(ns2))) * 65536);
      end
      doubled = signed'(t4 - t1 - turnaround);
      last_doubled = doubled;
      mean = doubled >>> 1;
      link_saturated = mean > longint'(LINK_DELAY_LIMIT) || mean < -longint'(LINK_DELAY_LIMIT);
      if (link_saturated) begin
        saturated++;
        mean = mean > 0 ? longint'(LINK_DELAY_LIMIT) : -longint'(LINK_DELAY_LIMIT);
      end
      results++;
      link_valid = 1;
      link_delay = fz_link_delay_t'(mean);
    endfunction
  endclass

  // 1PPS outputs and inputs

  // crossing of the threshold of time base i between two bus cycles: 0 none, 1 a crossing, 2 a forward
  // jump of two seconds or more. Either pulse starts in the next cycle.
  function automatic int pps_crossing(fz_time_t earlier, fz_time_t later, logic [29:0] compensation);
    longint threshold;
    longint c = compensation >= 30'd1_000_000_000 ? 64'd999_999_999 : longint'(compensation);
    threshold = c > 0 ? 1_000_000_000 - c : 0;
    if (later.sec == earlier.sec) return int'(longint'(earlier.ns) < threshold && threshold <= longint'(later.ns));
    if (later.sec == earlier.sec + 48'd1)
      return int'(longint'(earlier.ns) < threshold || longint'(later.ns) >= threshold);
    if (later.sec > earlier.sec + 48'd1) return 2;
    return 0;
  endfunction

  // mean delay of the two-flop synchronizer, 4.8 ns rounded to 2^-16 ns
  localparam longint INPUT_SYNC_DELAY = 314_573;

  // input timestamp: the time base in the edge's cycle, truncated to 2^-16 ns, less the input delay
  function automatic fz_ts_t input_timestamp(fz_time_t value, logic [31:0] delay);
    return ts_from_units(time_units(value) - s128_t'(INPUT_SYNC_DELAY) - s128_t'(delay));
  endfunction

  // servo measurement of a 1PPS edge for a time base that takes its time from the input
  function automatic fz_meas_t pps_measurement(fz_ts_t stamp, fz_epoch_t epoch, fz_tb_t tb);
    fz_meas_t meas = '0;
    s128_t theta = stamp.ns < 500_000_000 ? s128_t'(stamp.ns) * 65536 + s128_t'(stamp.frac) :
        (s128_t'(stamp.ns) - 1_000_000_000) * 65536 + s128_t'(stamp.frac);
    meas.tb = tb;
    meas.kind = MEAS_PPS;
    meas.epoch = epoch;
    meas.master_to_slave = 64'(2 * theta);
    meas.slave_to_master = 64'(-2 * theta);
    meas.offset = 64'(2 * theta);
    return meas;
  endfunction

endpackage
