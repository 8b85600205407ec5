module tb_cpu_rules;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  import fz_partner_pkg::*;

  fz_cfg_t cfg;
  fz_config_writer writer;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  fz_master master;
  fz_meas_t seen_meas[$];
  fz_meas_t expected_meas[$];

  // trapped frames before the first stall
  bit watch_ready;
  int ready_base;
  int taken_at_stall = -1;

  always @(posedge clk) begin
    if (env_running && watch_ready && rst_n && !cpu_in_tready && taken_at_stall < 0)
      taken_at_stall = env.cpu_in.sent.size() - ready_base;
  end

`ifndef FZ_NO_SERVO_PROBE
  always @(posedge clk) begin
    if (env_running && dut.u_servo.i_meas_valid && dut.u_servo.o_meas_ready) seen_meas.push_back(dut.u_servo.i_meas);
  end
`endif

  `include "fz_tb_tasks.svh"
  `include "fz_tb_exchange.svh"
  `include "tb_swq_host.svh"

  localparam logic [15:0] REG_SWTX_SEND = 16'h0100;
  localparam logic [15:0] REG_SWTX_STATUS = 16'h0104;
  localparam logic [15:0] REG_SWTX_BUFFER = 16'h8000;
  localparam logic [7:0] DOMAIN = 8'd24;
  localparam logic [7:0] SHARED_DOMAIN = 8'd51;
  localparam logic [7:0] UNMAPPED_DOMAIN = 8'd77;
  localparam logic [7:0] REMAPPED_DOMAIN = 8'd90;
  localparam int ODD_ROLE_PORT = 1;
  localparam int ENABLE_PORT = 0;
  localparam int PEER_PORT = 1;
  localparam int PEER_INTERVAL = 300;
  localparam int PEER_FLOOR = 1_024;
  localparam int SOFTWARE_LENGTH = 64;
  localparam int INSERT_PORT = 0;
  localparam int OWN_PORT = 1;
  localparam int SLAVE_PORT = 0;
  localparam int SLAVE_TB = 3;
  localparam logic [7:0] SLAVE_DOMAIN = 8'd60;
  localparam int FIRST_DELAY_REQ = 1_500;
  localparam int DELAY_REQ_INTERVAL = 3_000;
  localparam int EXCHANGES = 4;
  localparam int FOREIGN_EXCHANGES = 2;
  localparam int HELD_REQUESTS = 14;

  typedef enum {
    FATE_NOWHERE,
    FATE_MALFORMED,
    FATE_SOFTWARE,
    FATE_HARDWARE
  } fate_e;

  // receive unit verdict
  class cpu_verdict;
    fate_e fate = FATE_SOFTWARE;
    bit ptp;
    int tb = -1;
    logic [3:0] msg_type;
    string reason = "not PTP";
  endclass

  class sent_frame;
    fz_stream_frame frame;
    cpu_verdict verdict;
    string name;
  endclass

  sent_frame sent[$];
  int expected_malformed[NUM_PORTS];

  function automatic int be16(const ref fz_bytes_t data, input int at);
    return int'({data[at], data[at+1]});
  endfunction

  function automatic int min_length(logic [3:0] msg_type);
    case (msg_type)
      4'h0, 4'h1, 4'h8, 4'hC: return 44;
      4'h2, 4'h3, 4'h9, 4'hA: return 54;
      4'hB: return 64;
      4'hD: return 48;
      default: return 34;
    endcase
  endfunction

  function automatic cpu_verdict malformed(cpu_verdict verdict, string reason);
    verdict.fate = FATE_MALFORMED;
    verdict.reason = reason;
    return verdict;
  endfunction

  // receive unit framing, parsing and classification, on the configuration in force at sending
  function automatic cpu_verdict cpu_expect(fz_stream_frame frame);
    cpu_verdict verdict = new();
    fz_bytes_t data = frame.data;
    int beats = (data.size() + 7) / 8;
    int length = 0;
    int offset = 12;
    int ip;
    int udp = -1;
    int udp_length;
    int ptp;
    int message_length;
    bit bad_keep = 0;

    // framing
    for (int b = 0; b < beats; b++) begin
      int count = (b + 1 < beats) ? 8 : data.size() - 8 * b;
      int keep = (1 << count) - 1;
      if (frame.keep_override.exists(b)) keep = frame.keep_override[b];
      if (b + 1 < beats) begin
        if (keep != 8'hFF) bad_keep = 1;
        length += 8;
      end else begin
        if (keep == 0 || (keep & (keep + 1)) != 0) bad_keep = 1;
        length += $countones(keep);
      end
    end
    if (frame.port >= NUM_PORTS) begin
      verdict.fate = FATE_NOWHERE;
      verdict.reason = "ingress port absent";
      return verdict;
    end
    if (bad_keep) return malformed(verdict, "tkeep");
    if (length < 14 || length > 2_048) return malformed(verdict, "frame length");

    // encapsulation
    if (length >= offset + 2 && be16(data, offset) inside {16'h8100, 16'h88A8}) begin
      offset += 4;
      if (length >= offset + 2 && be16(data, offset) == 16'h8100) offset += 4;
    end
    if (length < offset + 2) return verdict;
    ip = offset + 2;
    case (be16(data, offset))
      16'h88F7: ptp = ip;
      16'h0800: begin
        if (length < ip + 20) return verdict;
        if (data[ip][7:4] != 4'd4 || data[ip][3:0] < 4'd5 || data[ip+9] != 8'd17 ||
            (be16(data, ip + 6) & 16'h1FFF) != 0)
          return verdict;
        if (data[ip][3:0] > 4'd5) return malformed(verdict, "IPv4 IHL above 5");
        udp = ip + 20;
        if (length < udp + 4 || !(be16(data, udp + 2) inside {319, 320})) return verdict;
        if (be16(data, ip + 6) & 16'h2000) return malformed(verdict, "IPv4 more fragments");
        if (length < udp + 8) return malformed(verdict, "ends in the UDP header");
        udp_length = be16(data, udp + 4);
        if (udp_length != be16(data, ip + 2) - 20) return malformed(verdict, "UDP length");
        if (ip + be16(data, ip + 2) > length) return malformed(verdict, "IP packet past the frame");
        ptp = udp + 8;
      end
      16'h86DD: begin
        if (!USE_IPV6 || length < ip + 40 || data[ip][7:4] != 4'd6) return verdict;
        if (data[ip+6] inside {8'd0, 8'd43, 8'd44, 8'd60}) return malformed(verdict, "IPv6 extension header");
        if (data[ip+6] != 8'd17) return verdict;
        udp = ip + 40;
        if (length < udp + 4 || !(be16(data, udp + 2) inside {319, 320})) return verdict;
        if (length < udp + 8) return malformed(verdict, "ends in the UDP header");
        udp_length = be16(data, udp + 4);
        if (udp_length != be16(data, ip + 4)) return malformed(verdict, "UDP length");
        if (ip + 40 + be16(data, ip + 4) > length) return malformed(verdict, "IP packet past the frame");
        ptp = udp + 8;
      end
      default: return verdict;
    endcase

    // PTP header
    if (length < ptp + 34) return malformed(verdict, "ends in the PTP header");
    verdict.msg_type = data[ptp][3:0];
    if (data[ptp+1][3:0] != 4'd2) return malformed(verdict, "versionPTP");
    message_length = be16(data, ptp + 2);
    if (message_length < min_length(verdict.msg_type)) return malformed(verdict, "messageLength below its type");
    if (udp >= 0 ? message_length + 8 > udp_length : ptp + message_length > length)
      return malformed(verdict, "messageLength past the frame");
    verdict.ptp = 1;
    verdict.reason = "PTP";
    for (int t = 0; t < NUM_DOMAINS; t++)
    if (cfg.tb[t].map_valid && cfg.tb[t].domain == data[ptp+4]) begin
      verdict.tb = t;
      break;
    end

    // destination
    if (!cfg.port[frame.port].enable || verdict.tb < 0) return verdict;
    if ((verdict.msg_type inside {4'h0, 4'h8, 4'h9} && cfg.ctx[frame.port][verdict.tb].role == ROLE_SLAVE) ||
        (verdict.msg_type == 4'h1 && cfg.ctx[frame.port][verdict.tb].role == ROLE_MASTER) ||
        (verdict.msg_type inside {4'h2, 4'h3, 4'hA} && USE_P2P && cfg.port[frame.port].peer_enable))
      verdict.fate = FATE_HARDWARE;
    return verdict;
  endfunction

  // frames

  function automatic fz_frame ptp_frame(logic [3:0] msg_type, fz_enc_e enc, logic [7:0] domain, int number);
    fz_frame frame = new();
    frame.enc = enc;
    frame.src_mac = 48'h0200_0066_0000 | number;
    frame.ptp = new(msg_type);
    frame.ptp.domain = domain;
    frame.ptp.clock_id = 64'h0011_22FF_FE66_0000;
    frame.ptp.port_num = 16'd1;
    frame.ptp.sequence_id = 16'(number);
    frame.ptp.transport_specific = (enc == ENC_IPV4) ? 4'd1 : 4'd0;
    frame.ipv6_trailer = (enc == ENC_IPV6) && msg_type < 4'h4;
    frame.udp_dst = (msg_type < 4'h4) ? 16'd319 : 16'd320;
    frame.udp_src = frame.udp_dst;
    return frame;
  endfunction

  function automatic fz_frame plain_frame(int payload, int number);
    fz_frame frame = new();
    frame.enc = ENC_L2;
    frame.ethertype = 16'h88B5;
    frame.src_mac = 48'h0200_0066_0000 | number;
    repeat (payload) frame.payload.push_back(8'($urandom));
    return frame;
  endfunction

  function automatic fz_stream_frame send(string name, int port, fz_bytes_t data, int keep_beat = -1,
                                          bit [7:0] keep = 0);
    sent_frame entry = new();
    entry.frame = new();
    entry.frame.data = data;
    entry.frame.port = port;
    if (keep_beat >= 0) entry.frame.keep_override[keep_beat] = keep;
    entry.verdict = cpu_expect(entry.frame);
    entry.name = name;
    if (entry.verdict.fate == FATE_MALFORMED) expected_malformed[port]++;
    sent.push_back(entry);
    env.cpu_in.push(entry.frame);
    return entry.frame;
  endfunction

  function automatic fz_bytes_t cut(fz_frame frame, int length);
    fz_bytes_t data;
    frame.no_pad = 1;
    data = frame.build();
    while (data.size() > length) void'(data.pop_back());
    return data;
  endfunction

  // one trapped frame per rule
  task automatic trapped_frames();
    fz_frame frame;
    int last;

    // stream framing
    void'(send("2,048 octets", 0, plain_frame(2_034, 1).build()));
    void'(send("2,049 octets", 1, plain_frame(2_035, 2).build()));
    frame = ptp_frame(4'hB, ENC_L2, DOMAIN, 3);
    void'(send("middle beat with tkeep 0x7F", 0, frame.build(), 2, 8'h7F));
    last = (frame.build().size() + 7) / 8 - 1;
    void'(send("last beat with tkeep 0", 1, frame.build(), last, 8'h00));
    void'(send("last beat with tkeep 0x2F", 0, frame.build(), last, 8'h2F));
    void'(send("Announce from port 3", 3, frame.build()));
    void'(send("10 octets from port 5", 5, cut(plain_frame(40, 4), 10)));
    void'(send("2,049 octets from port 6", 6, plain_frame(2_035, 5).build()));

    // IPv4 and IPv6 headers
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 10);
    frame.ipv4_options = 1;
    void'(send("IPv4 Sync with IHL 6", 0, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 11);
    frame.ipv4_options = 1;
    frame.udp_dst = 16'd5000;
    void'(send("IPv4 IHL 6 to UDP port 5000", 1, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 12);
    frame.ipv4_options = 1;
    frame.ipv4_proto = 8'd6;
    void'(send("IPv4 IHL 6 with protocol 6", 0, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 13);
    frame.ip_frag = 16'h2000;
    void'(send("IPv4 first fragment", 1, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 14);
    frame.ip_frag = 16'h0010;
    void'(send("IPv4 later fragment", 0, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV6, DOMAIN, 15);
    frame.ipv6_ext_headers = 1;
    void'(send("IPv6 hop-by-hop header", 1, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV6, DOMAIN, 16);
    frame.ipv6_next = 8'd6;
    void'(send("IPv6 next header 6", 0, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 17);
    frame.udp_len_adjust = 2;
    void'(send("IPv4 UDP length above the IP payload", 1, frame.build()));
    frame = ptp_frame(4'h1, ENC_IPV6, DOMAIN, 18);
    frame.udp_len_adjust = -2;
    void'(send("IPv6 UDP length below the IP payload", 0, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 19);
    frame.udp_len_adjust = 8;
    frame.ip_len_adjust = 8;
    void'(send("IPv4 packet past the frame", 1, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV6, DOMAIN, 20);
    frame.udp_len_adjust = 8;
    frame.ip_len_adjust = 8;
    void'(send("IPv6 packet past the frame", 0, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 21);
    void'(send("IPv4 cut in the UDP destination port", 1, cut(frame, 14 + 20 + 3)));
    void'(send("IPv4 cut in the UDP length", 0, cut(frame, 14 + 20 + 6)));
    frame = ptp_frame(4'h0, ENC_L2, DOMAIN, 22);
    void'(send("Ethernet cut in the PTP header", 1, cut(frame, 14 + 30)));

    // messageLength
    frame = ptp_frame(4'hB, ENC_L2, DOMAIN, 30);
    frame.ptp.length_override = 16'd63;
    void'(send("Announce of 63 octets", 0, frame.build()));
    frame.ptp.length_override = 16'd64;
    void'(send("Announce of 64 octets", 1, frame.build()));
    frame = ptp_frame(4'h2, ENC_L2, DOMAIN, 31);
    frame.ptp.length_override = 16'd53;
    void'(send("Pdelay_Req of 53 octets", 0, frame.build()));
    frame = ptp_frame(4'h9, ENC_IPV4, DOMAIN, 32);
    frame.ptp.length_override = 16'd53;
    void'(send("IPv4 Delay_Resp of 53 octets", 1, frame.build()));
    frame = ptp_frame(4'hD, ENC_L2, DOMAIN, 33);
    frame.ptp.length_override = 16'd47;
    void'(send("Management of 47 octets", 0, frame.build()));
    frame = ptp_frame(4'hD, ENC_L2, DOMAIN, 34);
    void'(send("Management of 48 octets", 1, frame.build()));
    frame = ptp_frame(4'hC, ENC_L2, DOMAIN, 35);
    frame.ptp.length_override = 16'd43;
    void'(send("Signaling of 43 octets", 0, frame.build()));
    frame = ptp_frame(4'h5, ENC_L2, DOMAIN, 36);
    frame.ptp.length_override = 16'd33;
    void'(send("reserved type of 33 octets", 1, frame.build()));
    frame = ptp_frame(4'h5, ENC_L2, DOMAIN, 37);
    void'(send("reserved type of 34 octets", 0, frame.build()));
    frame = ptp_frame(4'h0, ENC_L2, DOMAIN, 38);
    frame.ptp.length_override = 16'd46;
    void'(send("Ethernet Sync of 46 octets in the padding", 1, frame.build()));
    frame.ptp.length_override = 16'd47;
    void'(send("Ethernet Sync of 47 octets past the frame", 0, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 39);
    frame.ptp.length_override = 16'd45;
    void'(send("IPv4 Sync of 45 octets past the UDP length", 1, frame.build()));
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 40);
    void'(send("IPv4 Sync", 0, frame.build()));

    // domain table and roles
    frame = ptp_frame(4'hB, ENC_L2, SHARED_DOMAIN, 50);
    void'(send("Announce of a domain held by time bases 1 and 2", 0, frame.build()));
    frame = ptp_frame(4'hB, ENC_L2, UNMAPPED_DOMAIN, 51);
    void'(send("Announce of a domain held by an invalid entry", 1, frame.build()));
    frame = ptp_frame(4'h1, ENC_L2, DOMAIN, 52);
    void'(send("Delay_Req to a context of role 3", ODD_ROLE_PORT, frame.build()));
    frame = ptp_frame(4'h0, ENC_L2, DOMAIN, 53);
    void'(send("Sync to a context of role 3", ODD_ROLE_PORT, frame.build()));
    frame = ptp_frame(4'h2, ENC_L2, DOMAIN, 54);
    void'(send("Pdelay_Req with peer delay off", 0, frame.build()));
  endtask

  // software records in frame order
  task automatic check_records(int first);
    int record = 0;
    service_queue();
    for (int i = first; i < sent.size(); i++) begin
      logic [31:0] meta[SWQ_META_WORDS];
      fz_ts_entry_t none = '0;
      sent_frame entry = sent[i];
      if (entry.verdict.fate != FATE_SOFTWARE) continue;
      env.checks.check(record < records.size() && records[record].data == entry.frame.data, $sformatf(
                       "%s (%s) reached software byte for byte as record %0d", entry.name, entry.verdict.reason,
                       record));
      if (record < records.size()) begin
        fz_bytes_t data = entry.frame.data;
        swq_meta(data, entry.frame.port, entry.verdict.ptp, entry.verdict.tb, entry.verdict.msg_type, 0,
                 none, meta);
        foreach (meta[w])
        env.checks.check(records[record].meta[w] == meta[w], $sformatf(
                         "%s: record word %0d reads %08h, model %08h", entry.name, w, records[record].meta[w],
                         meta[w]));
      end
      record++;
    end
    env.checks.check(records.size() == record, $sformatf(
                     "%0d records in the software queue, %0d frames for software", records.size(), record));
    records.delete();
  endtask

  task automatic check_malformed_counts(string when);
    read_all_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.checks.check(counter_value(p, CNT_CPU_MALFORMED) == expected_malformed[p], $sformatf(
                       "%s: CPU_MALFORMED of port %0d reads %0d, model %0d", when, p,
                       counter_value(p, CNT_CPU_MALFORMED), expected_malformed[p]));
      env.checks.check(counter_value(p, CNT_SW_RATE_DROP) == 0 && counter_value(p, CNT_SW_QUEUE_DROP) == 0,
                       $sformatf("%s: no software drop on port %0d", when, p));
    end
  endtask

  function automatic int write_response(int first, logic [15:0] address);
    for (int i = first; i < env.host.done.size(); i++)
    if (env.host.done[i].op.write && env.host.done[i].op.addr == address) return env.host.done[i].resp;
    return -1;
  endfunction

  // send requests of illegal length
  task automatic software_lengths();
    int lengths[3] = '{0, 513, 1023};
    int frames_before = env.cpu_out.frames.size();
    fz_bytes_t written;
    for (int k = 0; k < SOFTWARE_LENGTH / 4; k++) begin
      logic [31:0] word = $urandom;
      if (k == 3) word[15:0] = 16'hB588;
      env.host.write(REG_SWTX_BUFFER + 16'(4 * k), word);
      for (int b = 0; b < 4; b++) written.push_back(word[8*b+:8]);
    end
    run_until_idle(5_000);
    foreach (lengths[i]) begin
      int first = env.host.done.size();
      logic [31:0] send_value;
      logic [31:0] status;
      env.host.write(REG_SWTX_SEND, {13'd0, 3'(PEER_PORT), 3'd0, 1'b0, 2'd0, 10'(lengths[i])});
      run_until_idle(5_000);
      read_register(REG_SWTX_SEND, send_value);
      read_register(REG_SWTX_STATUS, status);
      env.checks.check(write_response(first, REG_SWTX_SEND) == 0, $sformatf(
                       "send request of %0d octets answered OKAY (%0d)", lengths[i],
                       write_response(first, REG_SWTX_SEND)));
      env.checks.check(!send_value[31] && status[1:0] == 2'b00, $sformatf(
                       "send request of %0d octets neither pending nor busy (SWTX_SEND %08h, SWTX_STATUS %08h)",
                       lengths[i], send_value, status));
    end
    run_edges(300);
    env.checks.check(env.cpu_out.frames.size() == frames_before, $sformatf(
                     "no frame sent for the discarded requests (%0d)", env.cpu_out.frames.size() - frames_before));
    env.host.write(REG_SWTX_SEND, {13'd0, 3'(PEER_PORT), 3'd0, 1'b0, 2'd0, 10'(SOFTWARE_LENGTH)});
    run_until_idle(5_000);
    run_edges(300);
    env.checks.check(env.cpu_out.frames.size() == frames_before + 1 &&
                     env.cpu_out.frames[$].data == written && env.cpu_out.frames[$].port == PEER_PORT, $sformatf(
                     "the next request of %0d octets sent as written (%0d frames)", SOFTWARE_LENGTH,
                     env.cpu_out.frames.size() - frames_before));
  endtask

  // receive insertion by role and port bits

  function automatic bit rx_inserts(int port, logic [3:0] msg_type);
    fz_role_e role = cfg.ctx[port][0].role;
    bit software = cfg.port[port].sw_timestamps;
    if (!cfg.port[port].enable) return 0;
    case (msg_type)
      4'h0: return role == ROLE_SLAVE || software;
      4'h1: return role == ROLE_MASTER || software;
      4'h2, 4'h3: return (USE_P2P && cfg.port[port].peer_enable) || software;
      default: return 0;
    endcase
  endfunction

  task automatic rx_stage(string name, input int number, inout int expected);
    logic [3:0] kinds[5] = '{4'h0, 4'h1, 4'h2, 4'h3, 4'h8};
    logic [31:0] occupancy;
    writer.port(INSERT_PORT, cfg.port[INSERT_PORT]);
    writer.port_context(INSERT_PORT, 0, cfg.ctx[INSERT_PORT][0]);
    run_until_idle(5_000);
    foreach (kinds[k]) begin
      env.queue_rx(INSERT_PORT, ptp_frame(kinds[k], ENC_L2, DOMAIN, number + k).build_with_fcs(), 40);
      expected += rx_inserts(INSERT_PORT, kinds[k]);
    end
    run_until_idle(5_000);
    run_edges(100);
    read_register(store_occupancy(INSERT_PORT), occupancy);
    env.checks.check(occupancy[7:0] == expected, $sformatf(
                     "%s: STORE_OCCUPANCY of port %0d reads %0d after a Sync, Delay_Req, Pdelay_Req, Pdelay_Resp and Follow_Up, model %0d",
                     name, INSERT_PORT, occupancy[7:0], expected));
  endtask

  task automatic rx_insertion();
    int expected = 0;
    logic [31:0] occupancy;
    logic [31:0] duplicates;
    fz_frame frame;
    rx_stage("no role", 100, expected);
    cfg.ctx[INSERT_PORT][0].role = ROLE_MASTER;
    rx_stage("master", 110, expected);
    cfg.ctx[INSERT_PORT][0].role = ROLE_SLAVE;
    rx_stage("slave", 120, expected);
    cfg.ctx[INSERT_PORT][0].role = ROLE_DISABLED;
    cfg.port[INSERT_PORT].peer_enable = 1;
    rx_stage("peer delay", 130, expected);
    cfg.port[INSERT_PORT].peer_enable = 0;
    cfg.port[INSERT_PORT].sw_timestamps = 1;
    rx_stage("software timestamps", 140, expected);

    // port 320, unmapped domain, repeated key
    frame = ptp_frame(4'h0, ENC_IPV4, DOMAIN, 150);
    frame.udp_dst = 16'd320;
    frame.udp_src = 16'd320;
    env.queue_rx(INSERT_PORT, frame.build_with_fcs(), 40);
    env.queue_rx(INSERT_PORT, ptp_frame(4'h0, ENC_L2, UNMAPPED_DOMAIN, 151).build_with_fcs(), 40);
    env.queue_rx(INSERT_PORT, ptp_frame(4'h0, ENC_L2, DOMAIN, 140).build_with_fcs(), 40);
    run_until_idle(5_000);
    run_edges(100);
    read_register(store_occupancy(INSERT_PORT), occupancy);
    read_register(port_counter(INSERT_PORT, CNT_TS_DUPLICATE), duplicates);
    env.checks.check(occupancy[7:0] == expected && duplicates == 1, $sformatf(
                     "STORE_OCCUPANCY reads %0d and TS_DUPLICATE %0d after a Sync to port 320, a Sync of an unmapped domain and a repeated Sync, model %0d and 1",
                     occupancy[7:0], duplicates, expected));

    // disabled port
    cfg.port[INSERT_PORT].enable = 0;
    expected = 0;
    rx_stage("port disabled", 160, expected);
    cfg.port[INSERT_PORT].enable = 1;
    cfg.port[INSERT_PORT].sw_timestamps = 0;
    writer.port(INSERT_PORT, cfg.port[INSERT_PORT]);
    run_until_idle(5_000);
  endtask

  // own and transparent frames on transmit

  typedef enum {
    TX_OWN_SYNC,
    TX_OWN_PDELAY_RESP,
    TX_TRANSPARENT,
    TX_UNCHANGED
  } tx_kind_e;

  function automatic fz_bytes_t switch_frame(logic [3:0] msg_type, int number, logic [63:0] clock_id,
                                             logic [15:0] port_num, logic [7:0] domain = DOMAIN);
    fz_frame frame = ptp_frame(msg_type, ENC_L2, domain, number);
    frame.ptp.clock_id = clock_id;
    frame.ptp.port_num = port_num;
    frame.ptp.correction = 64'sd1_000_000 * number;
    return frame.build_with_fcs();
  endfunction

  task automatic tx_batch(string name, fz_bytes_t frames[$], tx_kind_e kinds[$]);
    int first_in = env.tx_in_mon[OWN_PORT].frames.size();
    int first_out = env.pcs_tx_mon[OWN_PORT].frames.size();
    foreach (frames[i]) env.queue_tx(OWN_PORT, frames[i], 40);
    run_until_idle(5_000);
    run_edges(100);
    env.checks.check(env.pcs_tx_mon[OWN_PORT].frames.size() - first_out == frames.size(), $sformatf(
                     "%s: %0d frames left port %0d, %0d sent", name, env.pcs_tx_mon[OWN_PORT].frames.size() - first_out,
                     OWN_PORT, frames.size()));
    foreach (frames[i]) begin
      fz_xgmii_frame in_frame;
      fz_xgmii_frame out_frame;
      fz_bytes_t data;
      fz_tx_result tx;
      bit own;
      bit transparent;
      bit origin_kept;
      if (first_out + i >= env.pcs_tx_mon[OWN_PORT].frames.size()) break;
      in_frame = env.tx_in_mon[OWN_PORT].frames[first_in+i];
      out_frame = env.pcs_tx_mon[OWN_PORT].frames[first_out+i];
      data = in_frame.data;
      tx = tx_model.predict(OWN_PORT, data, 0, cfg, out_frame.capture, '0);
      own = kinds[i] inside {TX_OWN_SYNC, TX_OWN_PDELAY_RESP};
      transparent = kinds[i] == TX_TRANSPARENT;
      origin_kept = out_frame.data.size() == data.size();
      for (int b = 14 + 34; b < 14 + 44 && origin_kept; b++) origin_kept = out_frame.data[b] == data[b];
      env.checks.check(tx.own == own && tx.transparent == transparent, $sformatf(
                       "%s: frame %0d taken as own %0d and transparent %0d by the model too (%0d, %0d)", name, i, own,
                       transparent, tx.own, tx.transparent));
      env.checks.check(out_frame.start_cycle == in_frame.start_cycle + SHIM_LATENCY && out_frame.data == tx.out,
                       $sformatf("%s: frame %0d leaves equal to the transmit model", name, i));
      case (kinds[i])
        TX_OWN_SYNC:
          env.checks.check(!origin_kept, $sformatf("%s: frame %0d has its originTimestamp written", name, i));
        TX_UNCHANGED:
          env.checks.check(out_frame.data == data, $sformatf("%s: frame %0d leaves unchanged", name, i));
        default:
          env.checks.check(origin_kept && out_frame.data != data, $sformatf(
                           "%s: frame %0d has only correctionField and the FCS changed", name, i));
      endcase
    end
  endtask

  task automatic tx_classification();
    logic [63:0] clock = cfg.global_cfg.clock_id;
    logic [15:0] own_number = 16'(OWN_PORT + 1);
    fz_bytes_t frames[$];
    tx_kind_e kinds[$];
    cfg.tb[0].tc_mode = TC_E2E;
    writer.time_base(0, cfg.tb[0]);
    cfg.port[OWN_PORT].tx_latency = 32'd5_000_000;
    cfg.port[OWN_PORT].asymmetry = -32'sd70_000;
    writer.port(OWN_PORT, cfg.port[OWN_PORT]);
    cfg.ctx[OWN_PORT][0].role = ROLE_MASTER;
    writer.port_context(OWN_PORT, 0, cfg.ctx[OWN_PORT][0]);
    run_until_idle(5_000);
    frames.push_back(switch_frame(4'h0, 1, clock, own_number));
    kinds.push_back(TX_OWN_SYNC);
    frames.push_back(switch_frame(4'h0, 2, clock, 16'(OWN_PORT)));
    kinds.push_back(TX_TRANSPARENT);
    frames.push_back(switch_frame(4'h0, 3, clock ^ 64'h100, own_number));
    kinds.push_back(TX_TRANSPARENT);
    frames.push_back(switch_frame(4'h1, 4, clock, 16'(OWN_PORT)));
    kinds.push_back(TX_TRANSPARENT);
    frames.push_back(switch_frame(4'h3, 5, clock, own_number));
    kinds.push_back(TX_UNCHANGED);
    frames.push_back(switch_frame(4'h2, 6, clock, own_number));
    kinds.push_back(TX_UNCHANGED);
    tx_batch("master context", frames, kinds);
    cfg.ctx[OWN_PORT][0].role = ROLE_DISABLED;
    writer.port_context(OWN_PORT, 0, cfg.ctx[OWN_PORT][0]);
    cfg.port[OWN_PORT].peer_enable = 1;
    writer.port(OWN_PORT, cfg.port[OWN_PORT]);
    run_until_idle(5_000);
    frames.delete();
    kinds.delete();
    frames.push_back(switch_frame(4'h0, 7, clock, own_number));
    kinds.push_back(TX_TRANSPARENT);
    frames.push_back(switch_frame(4'h1, 8, clock, own_number));
    kinds.push_back(TX_TRANSPARENT);
    frames.push_back(switch_frame(4'h3, 9, clock, own_number));
    kinds.push_back(TX_OWN_PDELAY_RESP);
    frames.push_back(switch_frame(4'h3, 10, clock, 16'(OWN_PORT)));
    kinds.push_back(TX_UNCHANGED);
    tx_batch("disabled context, peer delay on", frames, kinds);
    cfg.port[OWN_PORT].peer_enable = 0;
    writer.port(OWN_PORT, cfg.port[OWN_PORT]);
    cfg.tb[0].tc_mode = TC_OFF;
    writer.time_base(0, cfg.tb[0]);
    run_until_idle(5_000);
  endtask

  // Pdelay_Reqs from the generator
  function automatic void pdelay_reqs(int first, ref longint unsigned starts[$], ref int sequences[$]);
    fz_cfg_t two_tags = cfg;
    two_tags.port[PEER_PORT].template_hdr.vlans = 2'd2;
    for (int j = first; j < env.cpu_out.frames.size(); j++) begin
      fz_bytes_t out = env.cpu_out.frames[j].data;
      fz_parsed parsed = parse_frame(out);
      fz_gen_desc_t desc = '0;
      if (!parsed.is_ptp || parsed.ptp.msg_type != 4'h2) continue;
      desc.kind = GEN_PDELAY_REQ;
      desc.port = fz_port_t'(PEER_PORT);
      desc.tb = '0;
      desc.sequence_id = parsed.ptp.sequence_id;
      desc.log_interval = 8'h7F;
      env.checks.check(env.cpu_out.frames[j].port == PEER_PORT && env.cpu_out.frames[j].data == gen_frame(two_tags, desc),
                       $sformatf("Pdelay_Req %0d equals the generator's frame with two tags",
                                 parsed.ptp.sequence_id));
      starts.push_back(env.cpu_out.frames[j].first_cycle);
      sequences.push_back(parsed.ptp.sequence_id);
    end
  endfunction

  // requester launch timer
  task automatic peer_launches();
    longint unsigned starts[$];
    longint unsigned unmapped_from;
    longint unsigned unmapped_to;
    int sequences[$];
    int first = env.cpu_out.frames.size();
    int before_unmap;
    int before_disable;
    longint unsigned disabled_at;

    // the interval is written ahead of peer_enable, since the timer reads it when it starts
    cfg.port[PEER_PORT].pdelay_interval = PEER_INTERVAL;
    cfg.port[PEER_PORT].template_hdr.vlans = 2'd3;
    cfg.port[PEER_PORT].template_hdr.outer_tpid = 16'h88A8;
    cfg.port[PEER_PORT].template_hdr.outer_tci = 16'h2064;
    cfg.port[PEER_PORT].template_hdr.inner_tci = 16'h0123;
    writer.port(PEER_PORT, cfg.port[PEER_PORT]);
    run_until_idle(5_000);
    cfg.port[PEER_PORT].peer_enable = 1;
    writer.port(PEER_PORT, cfg.port[PEER_PORT]);
    run_until_idle(5_000);
    run_edges(4 * PEER_FLOOR + 200);
    pdelay_reqs(first, starts, sequences);
    before_unmap = starts.size();
    env.checks.check(before_unmap >= 3, $sformatf("%0d Pdelay_Reqs with time base 0 mapped", before_unmap));
    for (int i = 1; i < before_unmap; i++)
    env.checks.check(starts[i] - starts[i-1] == PEER_FLOOR, $sformatf(
                     "Pdelay_Req %0d leaves %0d cycles after the one before, interval %0d taken as %0d",
                     sequences[i], starts[i] - starts[i-1], PEER_INTERVAL, PEER_FLOOR));

    first = env.cpu_out.frames.size();
    cfg.tb[0].map_valid = 0;
    writer.time_base(0, cfg.tb[0]);
    run_until_idle(5_000);
    unmapped_from = env.edge_count;
    run_edges(3 * PEER_FLOOR + 100);
    cfg.tb[0].map_valid = 1;
    writer.time_base(0, cfg.tb[0]);
    run_until_idle(5_000);
    unmapped_to = env.edge_count;
    run_edges(2 * PEER_FLOOR + 200);
    pdelay_reqs(first, starts, sequences);
    foreach (starts[i])
    if (i >= before_unmap)
      env.checks.check(starts[i] < unmapped_from + 40 || starts[i] > unmapped_to, $sformatf(
                       "Pdelay_Req %0d leaves in cycle %0d, outside the unmapped span %0d to %0d", sequences[i],
                       starts[i], unmapped_from, unmapped_to));
    env.checks.check(starts.size() > before_unmap + 1, $sformatf(
                     "%0d Pdelay_Reqs once time base 0 is mapped again", starts.size() - before_unmap));
    if (starts.size() > before_unmap)
      env.checks.check((starts[before_unmap] - starts[before_unmap-1]) % PEER_FLOOR == 0, $sformatf(
                       "the timer ran on while unmapped (%0d cycles between Pdelay_Reqs %0d and %0d)",
                       starts[before_unmap] - starts[before_unmap-1], sequences[before_unmap-1],
                       sequences[before_unmap]));

    before_disable = starts.size();
    first = env.cpu_out.frames.size();
    cfg.port[PEER_PORT].peer_enable = 0;
    writer.port(PEER_PORT, cfg.port[PEER_PORT]);
    run_until_idle(5_000);
    disabled_at = env.edge_count;
    run_edges(500);
    cfg.port[PEER_PORT].peer_enable = 1;
    writer.port(PEER_PORT, cfg.port[PEER_PORT]);
    run_until_idle(5_000);
    run_edges(2 * PEER_FLOOR + 200);
    pdelay_reqs(first, starts, sequences);
    env.checks.check(starts.size() > before_disable, $sformatf(
                     "%0d Pdelay_Reqs after peer_enable was cleared and set", starts.size() - before_disable));
    foreach (sequences[i])
    env.checks.check(sequences[i] == i, $sformatf(
                     "Pdelay_Req %0d of the port carries sequenceId %0d", i, sequences[i]));
    peer_messages(starts, sequences, disabled_at);
  endtask

  function automatic fz_bytes_t peer_message(logic [3:0] msg_type, logic [7:0] domain, int number,
                                             logic [15:0] requesting_port);
    fz_frame frame = ptp_frame(msg_type, ENC_L2, domain, number);
    frame.ptp.clock_id = 64'h0011_22FF_FE55_0000;
    frame.ptp.req_clock_id = cfg.global_cfg.clock_id;
    frame.ptp.req_port_num = requesting_port;
    frame.ptp.log_interval = 8'h7F;
    return frame.build();
  endfunction

  task automatic read_peer_counters(int tag, output logic [31:0] counts[8]);
    for (int k = 0; k < 8; k++) env.host.read(port_counter(PEER_PORT, CNT_PDELAY_RESP_LOST + k), tag + k);
    run_until_idle(5_000);
    for (int k = 0; k < 8; k++) counts[k] = read_result(tag + k);
  endtask

  // Messages for the requester of the port come through the trapped-frame stream, so none has an RX
  // timestamp. They are sent a little after a launch, while its request is outstanding.
  task automatic peer_messages(input longint unsigned starts[$], input int sequences[$], input longint unsigned disabled_at);
    logic [31:0] baseline[8];
    logic [31:0] after[8];
    logic [31:0] expected[8];
    int seen = env.cpu_out.frames.size();
    int outstanding;
    int lost = 0;
    int first = sent.size();
    string names[8] = '{"PDELAY_RESP_LOST", "PDELAY_RESP_LATE", "PDELAY_RESP_DUPLICATE", "PDELAY_FU_LOST",
                        "PDELAY_FU_LATE", "PDELAY_FU_DUPLICATE", "PDELAY_FOREIGN", "PDELAY_BODY_DISCARD"};
    while (env.cpu_out.frames.size() == seen) run_edges(1);
    pdelay_reqs(seen, starts, sequences);
    outstanding = sequences[$];
    read_peer_counters(8000, baseline);
    void'(send("Pdelay_Resp mapped to time base 1", PEER_PORT,
               peer_message(4'h3, SHARED_DOMAIN, outstanding, 16'(PEER_PORT + 1))));
    void'(send("Pdelay_Resp for port 0's identity", PEER_PORT,
               peer_message(4'h3, DOMAIN, outstanding, 16'd1)));
    void'(send("Pdelay_Resp of another sequenceId", PEER_PORT,
               peer_message(4'h3, DOMAIN, outstanding + 5, 16'(PEER_PORT + 1))));
    void'(send("Pdelay_Resp without an RX timestamp", PEER_PORT,
               peer_message(4'h3, DOMAIN, outstanding, 16'(PEER_PORT + 1))));
    void'(send("Pdelay_Resp_Follow_Up of the ended request", PEER_PORT,
               peer_message(4'hA, DOMAIN, outstanding, 16'(PEER_PORT + 1))));
    void'(send("Pdelay_Req without an RX timestamp", PEER_PORT, peer_message(4'h2, DOMAIN, 900, 16'd0)));
    for (int i = first; i < sent.size(); i++)
    env.checks.check(sent[i].verdict.fate == FATE_HARDWARE, $sformatf("%s is for the peer-delay unit", sent[i].name));
    run_until_idle(5_000);
    run_edges(100);
    read_peer_counters(8100, after);
    expected = baseline;
    expected[0] += 1;
    expected[1] += 1;
    expected[4] += 1;
    expected[6] += 2;
    env.checks.check(env.cpu_out.frames.size() == seen + 1 && env.edge_count < starts[$] + PEER_FLOOR - 100, $sformatf(
                     "the messages were judged before the next launch (%0d frames, cycle %0d, launch %0d)",
                     env.cpu_out.frames.size() - seen, env.edge_count, starts[$]));
    foreach (after[k])
    env.checks.check(after[k] == expected[k], $sformatf(
                     "%s of port %0d gains %0d for the messages, model %0d", names[k], PEER_PORT,
                     after[k] - baseline[k], expected[k] - baseline[k]));

    // Every request replaced by a launch without a response is counted once, and the one that the
    // message ended is not counted again. Clearing peer_enable ends a request without a count.
    seen = env.cpu_out.frames.size();
    run_edges(2 * PEER_FLOOR);
    while (env.cpu_out.frames.size() == seen) run_edges(1);
    pdelay_reqs(seen, starts, sequences);
    run_edges(100);
    read_peer_counters(8200, after);
    for (int i = 1; i < starts.size(); i++)
    if (!(starts[i-1] < disabled_at && starts[i] > disabled_at)) lost++;
    env.checks.check(after[0] == lost, $sformatf(
                     "PDELAY_RESP_LOST reads %0d after %0d launches, model %0d", after[0], starts.size(), lost));
    foreach (env.cpu_out.frames[j]) begin
      fz_bytes_t out = env.cpu_out.frames[j].data;
      fz_parsed parsed = parse_frame(out);
      env.checks.check(!(parsed.is_ptp && parsed.ptp.msg_type == 4'h3), $sformatf(
                       "generated frame %0d is no Pdelay_Resp to a Pdelay_Req without an RX timestamp", j));
    end
  endtask

  // source port of the measurements
  task automatic source_port_rule();
    int requests = 0;
    int tx_seen = env.pcs_tx_mon[SLAVE_PORT].frames.size();
    int rx_first = env.rx_in_mon[SLAVE_PORT].frames.size();
    int before_source = -1;
    longint unsigned source_at = 0;
    longint unsigned deadline;
    fz_xgmii_frame syncs_rx[$];
    fz_xgmii_frame requests_tx[$];
    fz_xgmii_frame responses_rx[$];
    fz_xgmii_frame answered[$];

    master = new();
    master.domain = SLAVE_DOMAIN;
    master.clock.offset_ns = 2.3e9;
    env.use_switch = 1;
    cfg.tb[SLAVE_TB].map_valid = 1;
    cfg.tb[SLAVE_TB].domain = SLAVE_DOMAIN;
    cfg.tb[SLAVE_TB].source_port = fz_port_t'(OWN_PORT);
    writer.time_base(SLAVE_TB, cfg.tb[SLAVE_TB]);
    writer.servo(SLAVE_TB, cfg.tb[SLAVE_TB]);
    cfg.ctx[SLAVE_PORT][SLAVE_TB].role = ROLE_SLAVE;
    cfg.ctx[SLAVE_PORT][SLAVE_TB].sync_interval = 200_000;
    cfg.ctx[SLAVE_PORT][SLAVE_TB].sync_phase = FIRST_DELAY_REQ;
    cfg.ctx[SLAVE_PORT][SLAVE_TB].delay_req_interval = DELAY_REQ_INTERVAL;
    cfg.ctx[SLAVE_PORT][SLAVE_TB].parent = {master.clock_id, master.port_num};
    writer.port_context(SLAVE_PORT, SLAVE_TB, cfg.ctx[SLAVE_PORT][SLAVE_TB]);
    run_until_idle(5_000);
    master.send_sync(env.rx_gen[SLAVE_PORT], env.edge_count + 500);

    // the source moves to the slave port between the second and the third exchange
    deadline = env.edge_count + FIRST_DELAY_REQ + (EXCHANGES + 1) * DELAY_REQ_INTERVAL;
    while (requests < EXCHANGES && env.edge_count < deadline) begin
      run_edges(1);
      if (source_at != 0 && env.edge_count >= source_at) begin
        before_source = seen_meas.size();
        cfg.tb[SLAVE_TB].source_port = fz_port_t'(SLAVE_PORT);
        writer.servo(SLAVE_TB, cfg.tb[SLAVE_TB]);
        source_at = 0;
      end
      answered.delete();
      answer_requests(SLAVE_PORT, tx_seen, answered);
      foreach (answered[i]) begin
        requests_tx.push_back(answered[i]);
        requests++;
        if (requests == FOREIGN_EXCHANGES) source_at = answered[i].start_cycle + 1_000;
        if (requests < EXCHANGES) master.send_sync(env.rx_gen[SLAVE_PORT], answered[i].start_cycle + 1_500);
      end
    end
    env.checks.check(requests == EXCHANGES, $sformatf("%0d Delay_Reqs answered of %0d", requests, EXCHANGES));
    run_edges(DELAY_REQ_INTERVAL / 2);
    env.host.write(ctx_reg(SLAVE_PORT, SLAVE_TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);

    for (int i = rx_first; i < env.rx_in_mon[SLAVE_PORT].frames.size(); i++) begin
      fz_parsed parsed = parse_with_fcs(env.rx_in_mon[SLAVE_PORT].frames[i].data);
      if (!parsed.is_ptp) continue;
      if (parsed.ptp.msg_type == 4'h0) syncs_rx.push_back(env.rx_in_mon[SLAVE_PORT].frames[i]);
      if (parsed.ptp.msg_type == 4'h9) responses_rx.push_back(env.rx_in_mon[SLAVE_PORT].frames[i]);
    end
    env.checks.check(syncs_rx.size() == EXCHANGES && responses_rx.size() == EXCHANGES, $sformatf(
                     "%0d Syncs and %0d Delay_Resps from the master, %0d each expected", syncs_rx.size(),
                     responses_rx.size(), EXCHANGES));
    env.checks.check(before_source == 0, $sformatf(
                     "no measurement from %0d exchanges while port %0d is the source (%0d)", FOREIGN_EXCHANGES,
                     OWN_PORT, before_source));

    // the model's measurements of the exchanges made with the slave port as the source
    repeat (FOREIGN_EXCHANGES) begin
      if (syncs_rx.size() != 0) void'(syncs_rx.pop_front());
      if (requests_tx.size() != 0) void'(requests_tx.pop_front());
      if (responses_rx.size() != 0) void'(responses_rx.pop_front());
      if (master.sent_syncs.size() != 0) void'(master.sent_syncs.pop_front());
      if (master.sent_delay_resps.size() != 0) void'(master.sent_delay_resps.pop_front());
    end
    void'(expect_exchanges(SLAVE_PORT, SLAVE_TB, syncs_rx, requests_tx, responses_rx, "slave port as source"));
    env.checks.check(seen_meas.size() == expected_meas.size() && expected_meas.size() == EXCHANGES - FOREIGN_EXCHANGES,
                     $sformatf("%0d measurements taken, model %0d", seen_meas.size(), expected_meas.size()));
    foreach (expected_meas[i])
    if (i < seen_meas.size())
      env.checks.check(seen_meas[i] == expected_meas[i], $sformatf(
                       "measurement %0d: seen %p model %p", i, seen_meas[i], expected_meas[i]));
    cfg.ctx[SLAVE_PORT][SLAVE_TB].role = ROLE_DISABLED;
  endtask

  // shared domain in the receive key
  task automatic shared_domain_key();
    fz_frame frame = ptp_frame(4'h0, ENC_L2, SHARED_DOMAIN, 170);
    fz_bytes_t data = frame.build_with_fcs();
    fz_bytes_t body = frame.build();
    int first = env.rx_in_mon[OWN_PORT].frames.size();
    int found = -1;
    cfg.port[OWN_PORT].sw_timestamps = 1;
    writer.port(OWN_PORT, cfg.port[OWN_PORT]);
    run_until_idle(5_000);
    env.queue_rx(OWN_PORT, data, 40);
    run_until_idle(5_000);
    run_edges(2_000);
    service_queue();
    foreach (records[i]) if (records[i].data == body) found = i;
    env.checks.check(found >= 0 && first < env.rx_in_mon[OWN_PORT].frames.size(), $sformatf(
                     "Sync of a domain held by time bases 1 and 2 trapped to software (%0d records)", records.size()));
    if (found >= 0 && first < env.rx_in_mon[OWN_PORT].frames.size()) begin
      fz_xgmii_frame arrived = env.rx_in_mon[OWN_PORT].frames[first];
      fz_rx_result rx = rx_model.predict(OWN_PORT, arrived.data, 0, cfg, arrived.capture, 0);
      logic [31:0] meta[SWQ_META_WORDS];
      swq_meta(body, OWN_PORT, 1, 1, 4'h0, 1, rx.entry, meta);
      env.checks.check(records[found].meta[0][24] && records[found].meta[0][23:22] == 2'd1, $sformatf(
                       "its record carries time base 1 and the receive timestamp (word 0 %08h)", records[found].meta[0]));
      foreach (meta[w])
      env.checks.check(records[found].meta[w] == meta[w], $sformatf(
                       "shared domain Sync: record word %0d reads %08h, model %08h", w, records[found].meta[w], meta[w]));
    end
    records.delete();
  endtask

  // generated Syncs of port 1
  function automatic void own_syncs(int first, ref longint unsigned starts[$], ref int sequences[$]);
    for (int j = first; j < env.cpu_out.frames.size(); j++) begin
      fz_bytes_t out = env.cpu_out.frames[j].data;
      fz_parsed parsed = parse_frame(out);
      fz_gen_desc_t desc = '0;
      if (!parsed.is_ptp || parsed.ptp.msg_type != 4'h0 || env.cpu_out.frames[j].port != ODD_ROLE_PORT) continue;
      desc.kind = GEN_SYNC;
      desc.port = fz_port_t'(ODD_ROLE_PORT);
      desc.tb = '0;
      desc.sequence_id = parsed.ptp.sequence_id;
      desc.log_interval = cfg.ctx[ODD_ROLE_PORT][0].log_sync_interval;
      env.checks.check(env.cpu_out.frames[j].data == gen_frame(cfg, desc), $sformatf(
                       "Sync %0d of the master context equals the generator's frame", parsed.ptp.sequence_id));
      starts.push_back(env.cpu_out.frames[j].first_cycle);
      sequences.push_back(parsed.ptp.sequence_id);
    end
  endfunction

  // Sync counter after a role change
  task automatic role_change_restart();
    longint unsigned starts[$];
    int sequences[$];
    int first = env.cpu_out.frames.size();
    int before_change;
    longint unsigned disabled_at;
    cfg.ctx[ODD_ROLE_PORT][0].role = ROLE_MASTER;
    env.host.write(ctx_reg(ODD_ROLE_PORT, 0, 16'h00), ROLE_MASTER);
    run_until_idle(5_000);
    run_edges(5 * 256 + 400);
    env.host.write(ctx_reg(ODD_ROLE_PORT, 0, 16'h00), ROLE_DISABLED);
    run_until_idle(5_000);
    disabled_at = env.edge_count;
    run_edges(500);
    env.host.write(ctx_reg(ODD_ROLE_PORT, 0, 16'h00), ROLE_MASTER);
    run_until_idle(5_000);
    run_edges(3 * 256 + 400);
    own_syncs(first, starts, sequences);

    // a Sync launched before the disable executed may still leave after it
    before_change = 0;
    foreach (starts[i]) if (starts[i] < disabled_at + 40) before_change++;
    env.checks.check(before_change >= 4 && sequences.size() >= before_change + 2, $sformatf(
                     "%0d Syncs before the role change and %0d after", before_change, sequences.size() - before_change));
    foreach (sequences[i]) begin
      int expected = i < before_change ? i : i - before_change;
      env.checks.check(sequences[i] == expected, $sformatf(
                       "Sync %0d of the context carries sequenceId %0d, model %0d", i, sequences[i], expected));
      if (i > 0 && i != before_change)
        env.checks.check(starts[i] - starts[i-1] == 256, $sformatf(
                         "Sync %0d leaves %0d cycles after the one before, interval 256", i, starts[i] - starts[i-1]));
    end
    cfg.ctx[ODD_ROLE_PORT][0].role = ROLE_DISABLED;
    env.host.write(ctx_reg(ODD_ROLE_PORT, 0, 16'h00), ROLE_DISABLED);
    run_until_idle(5_000);
  endtask

  // remap while a Delay_Resp waits
  task automatic remapped_response();
    fz_frame request = ptp_frame(4'h1, ENC_L2, SHARED_DOMAIN, 200);
    fz_bytes_t data = request.build_with_fcs();
    fz_bytes_t body = request.build();
    int rx_first = env.rx_in_mon[ENABLE_PORT].frames.size();
    int cpu_first = env.cpu_out.frames.size();
    longint unsigned released;
    fz_cfg_t arrival_cfg;
    bit trapped = 0;
    int found = 0;

    // three Syncs taken by the generator fill it while the stream is held
    env.cpu_out.ready_percent = 0;
    cfg.ctx[ODD_ROLE_PORT][0].role = ROLE_MASTER;
    env.host.write(ctx_reg(ODD_ROLE_PORT, 0, 16'h00), ROLE_MASTER);
    run_until_idle(5_000);
    run_edges(6 * 256);
    env.queue_rx(ENABLE_PORT, data, 40);
    while (!trapped && env.edge_count < watchdog_edges - 10_000) begin
      run_edges(1);
      foreach (env.cpu_in.sent[i]) if (env.cpu_in.sent[i].data == body) trapped = 1;
    end
    run_edges(200);
    arrival_cfg = cfg;
    cfg.tb[1].domain = REMAPPED_DOMAIN;
    writer.time_base(1, cfg.tb[1]);
    run_until_idle(5_000);
    cfg.ctx[ODD_ROLE_PORT][0].role = ROLE_DISABLED;
    env.host.write(ctx_reg(ODD_ROLE_PORT, 0, 16'h00), ROLE_DISABLED);
    run_until_idle(5_000);
    released = env.edge_count;
    env.cpu_out.ready_percent = 100;
    run_edges(2_000);

    if (rx_first < env.rx_in_mon[ENABLE_PORT].frames.size()) begin
      fz_xgmii_frame arrived = env.rx_in_mon[ENABLE_PORT].frames[rx_first];
      fz_rx_result rx = rx_model.predict(ENABLE_PORT, arrived.data, 0, arrival_cfg, arrived.capture, 0);
      fz_gen_desc_t desc = '0;
      desc.kind = GEN_DELAY_RESP;
      desc.port = fz_port_t'(ENABLE_PORT);
      desc.tb = fz_tb_t'(1);
      desc.sequence_id = rx.ptp.sequence_id;
      desc.log_interval = cfg.ctx[ENABLE_PORT][1].log_delay_req_interval;
      desc.correction = rx.ptp.correction;
      desc.timestamp = rx.entry.ts;
      desc.requesting = {rx.ptp.clock_id, rx.ptp.port_num};
      env.checks.check(trapped && rx.insert, "Delay_Req trapped before the remap, with its RX entry");
      for (int j = cpu_first; j < env.cpu_out.frames.size(); j++) begin
        fz_bytes_t out = env.cpu_out.frames[j].data;
      fz_parsed parsed = parse_frame(out);
        if (!parsed.is_ptp || parsed.ptp.msg_type != 4'h9) continue;
        found++;
        env.checks.check(env.cpu_out.frames[j].first_cycle > released, $sformatf(
                         "the Delay_Resp left after the release (cycle %0d, release %0d)",
                         env.cpu_out.frames[j].first_cycle, released));
        env.checks.check(parsed.ptp.domain == REMAPPED_DOMAIN && env.cpu_out.frames[j].data == gen_frame(cfg, desc),
                         $sformatf("the Delay_Resp carries domainNumber %0d, model %0d, and equals the model",
                                   parsed.ptp.domain, REMAPPED_DOMAIN));
      end
    end
    env.checks.check(found == 1, $sformatf("%0d Delay_Resp for the Delay_Req of the remapped time base", found));
  endtask

  // RX timestamp across a second
  task automatic borrowed_second();
    fz_frame frame = ptp_frame(4'h0, ENC_L2, SLAVE_DOMAIN, 210);
    fz_bytes_t body = frame.build();
    fz_time_t start = '0;
    int first = env.rx_in_mon[OWN_PORT].frames.size();
    int found = -1;
    cfg.port[OWN_PORT].rx_latency = 32'hFFFF_FFFF;
    writer.port(OWN_PORT, cfg.port[OWN_PORT]);
    start.sec = 48'd7;
    start.ns = 30'd999_990_000;
    env.time_checker.domains_follow_free = 0;
    set_time(SLAVE_TB, start);
    run_until_idle(5_000);
    run_edges(6_000);
    env.queue_rx(OWN_PORT, frame.build_with_fcs(), 40);
    run_until_idle(5_000);
    run_edges(2_000);
    service_queue();
    foreach (records[i]) if (records[i].data == body) found = i;
    env.checks.check(found >= 0 && first < env.rx_in_mon[OWN_PORT].frames.size(), $sformatf(
                     "Sync after the second boundary trapped to software (%0d records)", records.size()));
    if (found >= 0 && first < env.rx_in_mon[OWN_PORT].frames.size()) begin
      fz_xgmii_frame arrived = env.rx_in_mon[OWN_PORT].frames[first];
      fz_rx_result rx = rx_model.predict(OWN_PORT, arrived.data, 0, cfg, arrived.capture, 0);
      logic [31:0] meta[SWQ_META_WORDS];
      swq_meta(body, OWN_PORT, 1, SLAVE_TB, 4'h0, 1, rx.entry, meta);
      env.checks.check(arrived.capture.dom[SLAVE_TB].sec == 48'd8 && arrived.capture.dom[SLAVE_TB].ns < 30'd65_536,
                       $sformatf("the capture lies %0d ns past second 8 (%0d s)", arrived.capture.dom[SLAVE_TB].ns,
                                 arrived.capture.dom[SLAVE_TB].sec));
      env.checks.check(records[found].meta[2] == 32'd7 && records[found].meta[3] > 32'd999_900_000, $sformatf(
                       "the timestamp borrows from the seconds: %0d s %0d ns", records[found].meta[2],
                       records[found].meta[3]));
      foreach (meta[w])
      env.checks.check(records[found].meta[w] == meta[w], $sformatf(
                       "borrowed second: record word %0d reads %08h, model %08h", w, records[found].meta[w], meta[w]));
    end
    records.delete();
  endtask

  // shared domain and carry on transmit
  task automatic egress_rules();
    logic [63:0] clock = cfg.global_cfg.clock_id;
    logic [15:0] own_number = 16'(OWN_PORT + 1);
    fz_bytes_t frames[$];
    tx_kind_e kinds[$];
    fz_time_t start = '0;
    int first_out = env.pcs_tx_mon[OWN_PORT].frames.size();
    cfg.tb[2].domain = REMAPPED_DOMAIN;
    writer.time_base(2, cfg.tb[2]);
    cfg.ctx[OWN_PORT][1].role = ROLE_MASTER;
    writer.port_context(OWN_PORT, 1, cfg.ctx[OWN_PORT][1]);
    cfg.ctx[OWN_PORT][SLAVE_TB].role = ROLE_MASTER;
    writer.port_context(OWN_PORT, SLAVE_TB, cfg.ctx[OWN_PORT][SLAVE_TB]);
    cfg.port[OWN_PORT].tx_latency = 32'hFFFF_FFFF;
    writer.port(OWN_PORT, cfg.port[OWN_PORT]);
    start.sec = 48'd9;
    start.ns = 30'd999_990_000;
    set_time(SLAVE_TB, start);
    run_until_idle(5_000);
    run_edges(2_000);
    frames.push_back(switch_frame(4'h0, 11, clock, own_number, REMAPPED_DOMAIN));
    kinds.push_back(TX_OWN_SYNC);
    frames.push_back(switch_frame(4'h0, 12, clock, own_number, SLAVE_DOMAIN));
    kinds.push_back(TX_OWN_SYNC);
    tx_batch("shared domain and carried second", frames, kinds);
    if (first_out + 1 < env.pcs_tx_mon[OWN_PORT].frames.size()) begin
      fz_bytes_t out = env.pcs_tx_mon[OWN_PORT].frames[first_out+1].data;
      fz_time_t capture = env.pcs_tx_mon[OWN_PORT].frames[first_out+1].capture.dom[SLAVE_TB];
      logic [47:0] sec = {out[48], out[49], out[50], out[51], out[52], out[53]};
      logic [31:0] ns = {out[54], out[55], out[56], out[57]};
      env.checks.check(capture.sec == 48'd9 && capture.ns > 30'd999_934_464, $sformatf(
                       "the capture lies %0d ns before second 10 (%0d s)", 1_000_000_000 - capture.ns, capture.sec));
      env.checks.check(sec == 48'd10 && ns < 32'd65_536, $sformatf(
                       "the originTimestamp carries into the next second: %0d s %0d ns", sec, ns));
    end
  endtask

  // held Delay_Resp responder
  task automatic held_responder();
    int rx_first = env.rx_in_mon[ENABLE_PORT].frames.size();
    int cpu_first = env.cpu_out.frames.size();
    int answered = 0;
    env.cpu_out.ready_percent = 0;
    cfg.ctx[ODD_ROLE_PORT][0].role = ROLE_MASTER;
    env.host.write(ctx_reg(ODD_ROLE_PORT, 0, 16'h00), ROLE_MASTER);
    run_until_idle(5_000);
    run_edges(6 * 256);
    ready_base = env.cpu_in.sent.size();
    watch_ready = 1;
    for (int k = 0; k < HELD_REQUESTS; k++)
      env.queue_rx(ENABLE_PORT, ptp_frame(4'h1, ENC_L2, REMAPPED_DOMAIN, 300 + k).build_with_fcs(), 40);
    run_edges(HELD_REQUESTS * 80 + 2_000);
    watch_ready = 0;
    env.checks.note($sformatf("ready fell after %0d held Delay_Reqs", taken_at_stall));
    env.checks.check(taken_at_stall inside {11, 12}, $sformatf(
                     "the ready falls after %0d trapped Delay_Reqs behind a held responder, 11 or 12 expected",
                     taken_at_stall));
    cfg.ctx[ODD_ROLE_PORT][0].role = ROLE_DISABLED;
    env.host.write(ctx_reg(ODD_ROLE_PORT, 0, 16'h00), ROLE_DISABLED);
    env.cpu_out.ready_percent = 100;
    run_until_idle(20_000);
    run_edges(3_000);

    // every request answered once
    for (int i = rx_first; i < env.rx_in_mon[ENABLE_PORT].frames.size(); i++) begin
      fz_xgmii_frame arrived = env.rx_in_mon[ENABLE_PORT].frames[i];
      fz_rx_result rx = rx_model.predict(ENABLE_PORT, arrived.data, 0, cfg, arrived.capture, 0);
      fz_gen_desc_t desc = '0;
      int hits = 0;
      if (!rx.is_ptp || rx.ptp.msg_type != 4'h1) continue;
      desc.kind = GEN_DELAY_RESP;
      desc.port = fz_port_t'(ENABLE_PORT);
      desc.tb = fz_tb_t'(1);
      desc.sequence_id = rx.ptp.sequence_id;
      desc.log_interval = cfg.ctx[ENABLE_PORT][1].log_delay_req_interval;
      desc.correction = rx.ptp.correction;
      desc.timestamp = rx.entry.ts;
      desc.requesting = {rx.ptp.clock_id, rx.ptp.port_num};
      for (int j = cpu_first; j < env.cpu_out.frames.size(); j++)
      if (env.cpu_out.frames[j].data == gen_frame(cfg, desc)) hits++;
      env.checks.check(rx.insert && hits == 1, $sformatf(
                       "held Delay_Req %0d answered once by the model's Delay_Resp (%0d)", rx.ptp.sequence_id, hits));
      answered += hits;
    end
    env.checks.check(answered == HELD_REQUESTS, $sformatf(
                     "%0d of %0d held Delay_Reqs answered", answered, HELD_REQUESTS));
  endtask

  // one-way terms of a master 50,000 s away
  task automatic saturated_terms();
    int requests = 0;
    int tx_seen = env.pcs_tx_mon[SLAVE_PORT].frames.size();
    int rx_first = env.rx_in_mon[SLAVE_PORT].frames.size();
    int seen_first = seen_meas.size();
    int expected_first = expected_meas.size();
    longint unsigned deadline;
    fz_xgmii_frame syncs_rx[$];
    fz_xgmii_frame requests_tx[$];
    fz_xgmii_frame responses_rx[$];
    fz_xgmii_frame answered[$];

    master = new();
    master.domain = SLAVE_DOMAIN;
    master.clock.offset_ns = 5.0e13;
    cfg.ctx[SLAVE_PORT][SLAVE_TB].role = ROLE_SLAVE;
    env.host.write(ctx_reg(SLAVE_PORT, SLAVE_TB, 16'h00), ROLE_SLAVE);
    run_until_idle(5_000);
    master.send_sync(env.rx_gen[SLAVE_PORT], env.edge_count + 500);
    deadline = env.edge_count + FIRST_DELAY_REQ + (FOREIGN_EXCHANGES + 1) * DELAY_REQ_INTERVAL;
    while (requests < FOREIGN_EXCHANGES && env.edge_count < deadline) begin
      run_edges(1);
      answered.delete();
      answer_requests(SLAVE_PORT, tx_seen, answered);
      foreach (answered[i]) begin
        requests_tx.push_back(answered[i]);
        requests++;
        if (requests < FOREIGN_EXCHANGES) master.send_sync(env.rx_gen[SLAVE_PORT], answered[i].start_cycle + 1_500);
      end
    end
    run_edges(DELAY_REQ_INTERVAL / 2);
    env.host.write(ctx_reg(SLAVE_PORT, SLAVE_TB, 16'h00), ROLE_DISABLED);
    run_until_idle(20_000);

    for (int i = rx_first; i < env.rx_in_mon[SLAVE_PORT].frames.size(); i++) begin
      fz_parsed parsed = parse_with_fcs(env.rx_in_mon[SLAVE_PORT].frames[i].data);
      if (!parsed.is_ptp) continue;
      if (parsed.ptp.msg_type == 4'h0) syncs_rx.push_back(env.rx_in_mon[SLAVE_PORT].frames[i]);
      if (parsed.ptp.msg_type == 4'h9) responses_rx.push_back(env.rx_in_mon[SLAVE_PORT].frames[i]);
    end
    void'(expect_exchanges(SLAVE_PORT, SLAVE_TB, syncs_rx, requests_tx, responses_rx, "master 50,000 s away"));
    env.checks.check(requests == FOREIGN_EXCHANGES && seen_meas.size() - seen_first == FOREIGN_EXCHANGES &&
                     expected_meas.size() - expected_first == FOREIGN_EXCHANGES, $sformatf(
                     "%0d exchanges with the distant master, %0d measurements taken, model %0d", requests,
                     seen_meas.size() - seen_first, expected_meas.size() - expected_first));
    for (int i = 0; i < FOREIGN_EXCHANGES; i++)
    if (seen_first + i < seen_meas.size() && expected_first + i < expected_meas.size()) begin
      fz_meas_t seen = seen_meas[seen_first+i];
      env.checks.check(seen.saturated && seen.master_to_slave == -2 * ((64'sd1 <<< 61) - 1) &&
                       seen.slave_to_master == 2 * ((64'sd1 <<< 61) - 1), $sformatf(
                       "distant master, measurement %0d: both terms saturated (%0d, %0d, %0d)", i, seen.saturated,
                       seen.master_to_slave, seen.slave_to_master));
      env.checks.check(seen == expected_meas[expected_first+i], $sformatf(
                       "distant master, measurement %0d: seen %p model %p", i, seen, expected_meas[expected_first+i]));
    end
    cfg.ctx[SLAVE_PORT][SLAVE_TB].role = ROLE_DISABLED;
  endtask

  // software queue full of data
  task automatic queue_room();
    int first = sent.size();
    logic [31:0] drops;
    records.delete();
    for (int k = 0; k < 4; k++) void'(send("2,048 octets to fill the queue", ENABLE_PORT, plain_frame(2_034, 400 + k).build()));
    void'(send("frame past the queue's room", ENABLE_PORT, plain_frame(60, 404).build()));
    run_until_idle(20_000);
    run_edges(500);
    read_register(port_counter(ENABLE_PORT, CNT_SW_QUEUE_DROP), drops);
    env.checks.check(drops == 1, $sformatf(
                     "SW_QUEUE_DROP of port %0d reads %0d after 8 KiB of frames and one more, model 1", ENABLE_PORT, drops));
    service_queue();
    env.checks.check(records.size() == 4, $sformatf("%0d records after the queue filled, 4 expected", records.size()));
    for (int k = 0; k < 4 && k < records.size(); k++)
    env.checks.check(records[k].data == sent[first+k].frame.data, $sformatf(
                     "frame %0d of 2,048 octets read back byte for byte", k));
    records.delete();
    void'(send("frame once the queue is read", ENABLE_PORT, plain_frame(60, 405).build()));
    run_until_idle(20_000);
    run_edges(500);
    service_queue();
    env.checks.check(records.size() == 1 && records[0].data == sent[$].frame.data, $sformatf(
                     "the next frame is queued once software has read the queue (%0d records)", records.size()));
    records.delete();
  endtask

  task automatic run_test();
    int first;
    harness_setup("tb_cpu_rules");
    watchdog_edges = RESET_DRAIN_CYCLES + 200_000;
    rx_model = new();
    tx_model = new();
    writer = new(env.host);
    cfg = reset_config();
    cfg.global_cfg.clock_id = 64'h00AA_BBFF_FECC_DD00;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[0].map_valid = 1;
    cfg.tb[0].domain = DOMAIN;
    cfg.tb[1].map_valid = 1;
    cfg.tb[1].domain = SHARED_DOMAIN;
    cfg.tb[2].map_valid = 1;
    cfg.tb[2].domain = SHARED_DOMAIN;
    cfg.tb[3].map_valid = 0;
    cfg.tb[3].domain = UNMAPPED_DOMAIN;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].rate_period = 0;
      cfg.port[p].template_hdr.src_mac = 48'h0200_00AA_BB00 | p;
      for (int t = 0; t < NUM_DOMAINS; t++) cfg.ctx[p][t].sync_phase = 32'h7FFF_FFFF;
    end
    // a context of role 3 with a schedule that would launch a Sync or a Delay_Req every 256 cycles
    cfg.ctx[ODD_ROLE_PORT][0].role = fz_role_e'(2'd3);
    cfg.ctx[ODD_ROLE_PORT][0].sync_interval = 256;
    cfg.ctx[ODD_ROLE_PORT][0].sync_phase = 256;
    cfg.ctx[ODD_ROLE_PORT][0].delay_req_interval = 256;
    cfg.ctx[ENABLE_PORT][1].role = ROLE_MASTER;
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(40_000);
    wait_reset_drain();

    trapped_frames();
    run_until_idle(100_000);
    run_edges(2_000);
    check_records(0);
    check_malformed_counts("trapped frames");
    env.checks.check(env.cpu_out.frames.size() == 0, $sformatf(
                     "nothing generated for the trapped frames or the context of role 3 (%0d frames)",
                     env.cpu_out.frames.size()));

    // A Delay_Req for a master context on a disabled port. The port stays disabled until the frame is
    // decided, because the unit reads the port bits in that cycle.
    first = sent.size();
    cfg.port[ENABLE_PORT].enable = 0;
    writer.port(ENABLE_PORT, cfg.port[ENABLE_PORT]);
    run_until_idle(5_000);
    void'(send("Delay_Req on a disabled port", ENABLE_PORT, ptp_frame(4'h1, ENC_L2, SHARED_DOMAIN, 60).build()));
    run_until_idle(5_000);
    run_edges(2_000);
    read_all_counters();
    env.checks.check(global_value(GCNT_DELAY_REQ_NO_TS) == 0, $sformatf(
                     "DELAY_REQ_NO_TS reads %0d after the Delay_Req on the disabled port, model 0",
                     global_value(GCNT_DELAY_REQ_NO_TS)));
    cfg.port[ENABLE_PORT].enable = 1;
    writer.port(ENABLE_PORT, cfg.port[ENABLE_PORT]);
    run_until_idle(5_000);
    void'(send("Delay_Req on the enabled port", ENABLE_PORT, ptp_frame(4'h1, ENC_L2, SHARED_DOMAIN, 61).build()));
    env.checks.check(sent[$].verdict.fate == FATE_HARDWARE, "the second Delay_Req is for the responder");
    run_until_idle(5_000);
    run_edges(2_000);
    check_records(first);
    read_all_counters();
    env.checks.check(global_value(GCNT_DELAY_REQ_NO_TS) == 1, $sformatf(
                     "DELAY_REQ_NO_TS reads %0d, one for the Delay_Req without an RX timestamp",
                     global_value(GCNT_DELAY_REQ_NO_TS)));
    env.checks.check(env.cpu_out.frames.size() == 0, $sformatf(
                     "no Delay_Resp without an RX timestamp (%0d frames)", env.cpu_out.frames.size()));

    software_lengths();
    rx_insertion();
    tx_classification();
    peer_launches();
    cfg.port[PEER_PORT].peer_enable = 0;
    writer.port(PEER_PORT, cfg.port[PEER_PORT]);
    run_until_idle(5_000);
    source_port_rule();
    shared_domain_key();
    role_change_restart();
    remapped_response();
    borrowed_second();
    egress_rules();
    held_responder();
    saturated_terms();
    queue_room();
    env.checks.note($sformatf("%0d trapped frames, %0d generated frames", sent.size(), env.cpu_out.frames.size()));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
