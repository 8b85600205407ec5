module tb_malformed;

  `include "fz_tb_harness.svh"
  import fz_model_pkg::*;
  import fz_regmap_pkg::*;
  `include "fz_tb_state.svh"

  localparam logic [7:0] DOMAIN_PLAIN = 8'd0;
  localparam logic [7:0] DOMAIN_TC = 8'd24;
  localparam logic [7:0] DOMAIN_UNMAPPED = 8'd99;
  localparam int TB_PLAIN = 0;
  localparam int TB_TC = 1;
  localparam logic [63:0] CLOCK_ID = 64'h00AA_BBFF_FECC_DD00;
  localparam int SETTLE_CYCLES = SHIM_LATENCY + 64;
  localparam logic [15:0] REG_IRQ_PENDING = 16'h0018;
  localparam logic [15:0] REG_SWTX_STATUS = 16'h0104;

  typedef enum int {
    CARRIER_UNTAGGED,
    CARRIER_ONE_TAG,
    CARRIER_TWO_TAGS,
    CARRIER_IPV4,
    CARRIER_IPV6,
    CARRIER_COUNT
  } carrier_e;

  // the first group fails a receive check, the second stops the frame being PTP
  typedef enum int {
    DAMAGE_VERSION,
    DAMAGE_LEN_SHORT,
    DAMAGE_LEN_LONG,
    DAMAGE_DOMAIN,
    DAMAGE_IPV4_OPTIONS,
    DAMAGE_IPV4_FIRST_FRAGMENT,
    DAMAGE_UDP_LENGTH,
    DAMAGE_IPV6_EXTENSION,
    DAMAGE_XGMII,
    DAMAGE_TRUNCATED,
    DAMAGE_SHORT_HEADER,
    DAMAGE_FCS,
    DAMAGE_ETHERTYPE,
    DAMAGE_TPID,
    DAMAGE_IP_PROTOCOL,
    DAMAGE_UDP_PORT,
    DAMAGE_IP_VERSION,
    DAMAGE_IPV4_LATER_FRAGMENT,
    DAMAGE_IPV4_SHORT_IHL,
    DAMAGE_NONE
  } damage_e;

  typedef struct {
    carrier_e carrier;
    bit event_msg;
    damage_e damage;
    int index;
  } case_t;

  fz_cfg_t cfg;
  fz_rx_model rx_model;
  fz_tx_model tx_model;
  case_t cases[$];
  logic [15:0] addresses[$];
  logic [31:0] state_now[$];
  int outcomes[string];
  int rounds;
  int frames_checked;
  int rx_edited;
  int tx_edited;

  function automatic bit is_ip(carrier_e carrier);
    return carrier inside {CARRIER_IPV4, CARRIER_IPV6};
  endfunction

  function automatic bit applies(carrier_e carrier, damage_e damage);
    case (damage)
      DAMAGE_IPV4_OPTIONS, DAMAGE_IPV4_FIRST_FRAGMENT, DAMAGE_IPV4_LATER_FRAGMENT, DAMAGE_IPV4_SHORT_IHL:
      return carrier == CARRIER_IPV4;
      DAMAGE_IPV6_EXTENSION: return carrier == CARRIER_IPV6;
      DAMAGE_UDP_LENGTH, DAMAGE_IP_PROTOCOL, DAMAGE_UDP_PORT, DAMAGE_IP_VERSION: return is_ip(carrier);
      DAMAGE_TPID: return carrier inside {CARRIER_ONE_TAG, CARRIER_TWO_TAGS};
      DAMAGE_NONE: return 0;
      default: return 1;
    endcase
  endfunction

  // minimum messageLength of each type, from the checks table of Receive parsing
  function automatic int minimum_length(logic [3:0] msg_type);
    case (msg_type)
      4'h0, 4'h1, 4'h8, 4'hC: return 44;
      4'h2, 4'h3, 4'h9, 4'hA: return 54;
      4'hB: return 64;
      4'hD: return 48;
      default: return 34;
    endcase
  endfunction

  // outcome that the damage must give by the Receive parsing chapter, before the model is asked
  function automatic bit intended_drop(case_t item, output fz_drop_e drop);
    drop = DROP_NONE;
    case (item.damage)
      DAMAGE_VERSION: drop = DROP_VERSION;
      DAMAGE_LEN_SHORT: drop = DROP_LEN_TYPE;
      DAMAGE_LEN_LONG: drop = DROP_LEN_FRAME;
      DAMAGE_DOMAIN: drop = DROP_DOMAIN;
      DAMAGE_IPV4_OPTIONS: drop = DROP_IPV4_OPT;
      DAMAGE_IPV4_FIRST_FRAGMENT: drop = DROP_IPV4_FRAG;
      DAMAGE_UDP_LENGTH: drop = DROP_UDP_LEN;
      DAMAGE_IPV6_EXTENSION: drop = DROP_IPV6_EXT;
      DAMAGE_XGMII: drop = DROP_XGMII;
      DAMAGE_TRUNCATED: drop = is_ip(item.carrier) ? DROP_UDP_LEN : DROP_LEN_FRAME;
      DAMAGE_SHORT_HEADER: drop = DROP_LEN_FRAME;
      DAMAGE_FCS: drop = DROP_FCS;
      DAMAGE_NONE: drop = DROP_NONE;
      default: return 0;
    endcase
    return 1;
  endfunction

  // the message type and time base turn with the port, so each case meets every type across the ports
  function automatic logic [3:0] message_type(case_t item, int port);
    logic [3:0] events[4] = '{4'h0, 4'h1, 4'h2, 4'h3};
    logic [3:0] generals[6] = '{4'h8, 4'h9, 4'hA, 4'hB, 4'hC, 4'hD};
    int turn = int'(item.carrier) + int'(item.damage) + port;
    if (item.damage == DAMAGE_NONE) return item.event_msg ? 4'h0 : 4'h8;
    return item.event_msg ? events[turn%4] : generals[turn%6];
  endfunction

  // Event messages go to the transparent time base, where a Sync or Delay_Req that passes the early
  // checks is edited. Frames with an error character stay in the plain one, because the model does
  // not edit past the error.
  function automatic logic [7:0] case_domain(case_t item, int port);
    if (item.damage == DAMAGE_DOMAIN) return DOMAIN_UNMAPPED;
    if (item.damage inside {DAMAGE_XGMII, DAMAGE_NONE}) return DOMAIN_PLAIN;
    if (item.event_msg) return DOMAIN_TC;
    return (int'(item.carrier) + int'(item.damage) + port) % 2 == 0 ? DOMAIN_TC : DOMAIN_PLAIN;
  endfunction

  function automatic int ip_offset(const ref fz_bytes_t data);
    int offset = 12;
    while (get16(data, offset) inside {16'h8100, 16'h88A8} && offset < 20) offset += 4;
    return offset + 2;
  endfunction

  function automatic fz_xgmii_frame make_frame(int port, bit tx, case_t item);
    fz_xgmii_frame word_frame = new();
    fz_frame frame = new();
    fz_bytes_t data;
    fz_parsed parsed;
    int offset;
    frame.enc = item.carrier == CARRIER_IPV4 ? ENC_IPV4 : item.carrier == CARRIER_IPV6 ? ENC_IPV6 : ENC_L2;
    case (item.carrier)
      CARRIER_ONE_TAG: frame.vlans = 1;
      CARRIER_TWO_TAGS: frame.vlans = 2;
      CARRIER_UNTAGGED: frame.vlans = 0;
      default: frame.vlans = $urandom_range(2);
    endcase
    frame.tpid[0] = $urandom_range(1) ? 16'h88A8 : 16'h8100;
    frame.tpid[1] = 16'h8100;
    frame.tci[0] = 16'($urandom);
    frame.tci[1] = 16'($urandom);
    frame.src_mac = {8'h02, 8'(tx), 16'(port), 16'(item.index)};
    frame.ip_id = 16'($urandom);
    frame.udp_dst = item.event_msg ? 16'd319 : 16'd320;
    frame.udp_src = 16'($urandom_range(1024, 65535));
    frame.udp_csum_zero = frame.enc == ENC_IPV4 && $urandom_range(1);
    frame.ipv6_trailer = frame.enc == ENC_IPV6 && item.event_msg;
    frame.ptp = new(message_type(item, port));
    frame.ptp.domain = case_domain(item, port);
    frame.ptp.clock_id = 64'h0011_22FF_FE33_5500 | 64'(port);
    frame.ptp.port_num = 16'd7;
    frame.ptp.sequence_id = 16'(item.index + 256 * tx);
    frame.ptp.correction = {$urandom, $urandom};
    frame.ptp.ts_sec = 48'($urandom);
    frame.ptp.ts_ns = 32'($urandom_range(999_999_999));

    // damage to the message and its headers
    case (item.damage)
      DAMAGE_VERSION: frame.ptp.version = port % 2 == 0 ? 4'd1 : 4'd3 + 4'($urandom_range(12));
      DAMAGE_LEN_SHORT: frame.ptp.length_override = 16'(minimum_length(frame.ptp.msg_type) - 1 - $urandom_range(9));
      DAMAGE_LEN_LONG: frame.ptp.length_override = 16'(frame.ptp.natural_len() + $urandom_range(12, 40));
      DAMAGE_IPV4_OPTIONS: frame.ipv4_options = $urandom_range(1, 3);
      DAMAGE_IPV4_FIRST_FRAGMENT: frame.ip_frag = 16'h2000;
      DAMAGE_IPV4_LATER_FRAGMENT: frame.ip_frag = item.event_msg ? 16'h0010 : 16'h2010;
      DAMAGE_UDP_LENGTH: frame.udp_len_adjust = item.event_msg ? 2 : -2;
      DAMAGE_IPV6_EXTENSION: frame.ipv6_ext_headers = $urandom_range(1, 2);
      DAMAGE_IP_PROTOCOL: begin
        frame.ipv4_proto = item.event_msg ? 8'd6 : 8'd1;
        frame.ipv6_next  = item.event_msg ? 8'd6 : 8'd58;
      end
      DAMAGE_UDP_PORT: frame.udp_dst = item.event_msg ? 16'd318 : 16'd321;
      default: ;
    endcase
    frame.no_pad = item.damage inside {DAMAGE_TRUNCATED, DAMAGE_SHORT_HEADER};
    data = frame.build();
    offset = ip_offset(data);

    // damage to the bytes as built
    case (item.damage)
      DAMAGE_ETHERTYPE:
      put16(data, offset - 2, item.event_msg ? get16(data, offset - 2) ^ 16'h0001 : 16'h05DC);
      DAMAGE_TPID:
      if (item.carrier == CARRIER_ONE_TAG) put16(data, 12, item.event_msg ? 16'h9100 : 16'h8101);
      else if (item.event_msg) put16(data, 16, 16'h88A8);
      else begin
        data.insert(20, 8'h81);
        data.insert(21, 8'h00);
        data.insert(22, 8'($urandom));
        data.insert(23, 8'($urandom));
      end
      DAMAGE_IP_VERSION:
      if (item.carrier == CARRIER_IPV4) data[offset][7:4] = item.event_msg ? 4'd6 : 4'd5;
      else data[offset][7:4] = item.event_msg ? 4'd4 : 4'd7;
      DAMAGE_IPV4_SHORT_IHL: data[offset][3:0] = item.event_msg ? 4'd4 : 4'd2;
      DAMAGE_TRUNCATED: begin
        int keep;
        parsed = parse_frame(data);
        keep = parsed.ptp_off + 38 + $urandom_range(frame.ptp.natural_len() - 39);
        while (data.size() > keep) void'(data.pop_back());
      end
      DAMAGE_SHORT_HEADER: begin
        int keep;
        parsed = parse_frame(data);
        keep = parsed.ptp_off + $urandom_range(4, 33);
        while (data.size() > keep) void'(data.pop_back());
      end
      default: ;
    endcase
    append_fcs(data);
    if (item.damage == DAMAGE_FCS) data[data.size()-1-$urandom_range(3)] ^= 8'(1 << $urandom_range(7));
    if (item.damage == DAMAGE_XGMII) begin
      parsed = parse_frame(data);
      if (item.event_msg) word_frame.error_after = $urandom_range(parsed.ptp_off + 8, data.size() - 1);
      else word_frame.end_with_error = 1;
    end
    word_frame.data = data;
    word_frame.gap_request = 0;
    return word_frame;
  endfunction

  function automatic string case_name(case_t item);
    return $sformatf("%s %s %s", item.carrier.name(), item.event_msg ? "event" : "general", item.damage.name());
  endfunction

  // every register of the state list of the drop tests, and the peer status, epochs and records
  function automatic void full_state_addresses();
    state_addresses(addresses);
    for (int p = 0; p < NUM_PORTS; p++) begin
      addresses.push_back(port_reg(p, PORT_PEER_STATUS));
      addresses.push_back(port_reg(p, PORT_LINK_DELAY));
    end
    for (int t = 0; t < NUM_DOMAINS; t++) addresses.push_back(tb_reg(t, TB_EPOCH_LO));
    addresses.push_back(REG_IRQ_PENDING);
    addresses.push_back(REG_SWTX_STATUS);
    addresses.push_back(REG_SW_TS);
    addresses.push_back(REG_INPUT_TS);
  endfunction

  function automatic int address_index(logic [15:0] address);
    foreach (addresses[i]) if (addresses[i] == address) return i;
    $fatal(1, "tb_malformed: register %04h is not in the state list", address);
    return 0;
  endfunction

  // the input frame of a port and direction that the last round sent, and its output 12 cycles on
  function automatic bit round_frames(fz_xgmii_mon input_monitor, fz_xgmii_mon output_monitor, int first_in,
                                      int first_out, output fz_xgmii_frame sent, output fz_xgmii_frame seen);
    if (input_monitor.frames.size() != first_in + 1 || output_monitor.frames.size() != first_out + 1) return 0;
    sent = input_monitor.frames[first_in];
    seen = output_monitor.frames[first_out];
    return seen.start_cycle == sent.start_cycle + SHIM_LATENCY;
  endfunction

  // bytes that the walker saw, cut at the first error character
  function automatic fz_bytes_t walked(fz_xgmii_frame sent);
    fz_bytes_t data = sent.data;
    if (sent.error_index >= 0) while (data.size() > sent.error_index) void'(data.pop_back());
    return data;
  endfunction

  function automatic bit same_framing(fz_xgmii_frame sent, fz_xgmii_frame seen);
    return seen.data == sent.data && seen.error_char == sent.error_char && seen.terminated == sent.terminated;
  endfunction

  // One frame per port and direction, then every state register against the model's change. In the
  // last round good transmit event messages leave a software timestamp, so that round reads the
  // record and the interrupt bits it raises apart from the others.
  task automatic run_round(case_t rx_case, bit rx_on, case_t tx_case, bit tx_on);
    logic [31:0] expected[$];
    logic [31:0] after[$];
    int rx_first_in[NUM_PORTS];
    int rx_first_out[NUM_PORTS];
    int tx_first_in[NUM_PORTS];
    int tx_first_out[NUM_PORTS];
    int changed = 0;
    bit tx_timestamps = 0;
    string where;
    rounds++;
    where = $sformatf("round %0d (receive %s, transmit %s)", rounds, rx_on ? case_name(rx_case) : "none",
                      tx_on ? case_name(tx_case) : "none");
    expected = state_now;
    malformed_measurements = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_first_in[p]  = env.rx_in_mon[p].frames.size();
      rx_first_out[p] = env.mac_rx_mon[p].frames.size();
      tx_first_in[p]  = env.tx_in_mon[p].frames.size();
      tx_first_out[p] = env.pcs_tx_mon[p].frames.size();
      if (rx_on) env.rx_gen[p].push(make_frame(p, 0, rx_case));
      if (tx_on) env.tx_gen[p].push(make_frame(p, 1, tx_case));
    end
    run_until_idle(10_000);
    run_edges(SETTLE_CYCLES);
    read_state(addresses, after);

    for (int p = 0; p < NUM_PORTS; p++) begin
      fz_xgmii_frame sent;
      fz_xgmii_frame seen;
      fz_drop_e intended;

      // receive: the model's drop reason, its insert and its frame towards the MAC
      if (rx_on) begin
        bit paired = round_frames(env.rx_in_mon[p], env.mac_rx_mon[p], rx_first_in[p], rx_first_out[p], sent, seen);
        env.checks.check(paired, $sformatf("%s: port %0d receive frame leaves towards the MAC 12 cycles on", where, p
                         ));
        if (paired) begin
          fz_bytes_t data = walked(sent);
          fz_rx_result result = rx_model.predict(p, data, sent.error_char, cfg, sent.capture, 0);
          bit intended_ptp = intended_drop(rx_case, intended);
          env.checks.check(sent.has_capture, $sformatf("%s: port %0d receive capture recorded", where, p));
          env.checks.check(result.is_ptp == intended_ptp && (!intended_ptp || result.drop == intended), $sformatf(
                           "%s: port %0d model gives PTP %0d drop %0d, the chapter %0d and %0d", where, p,
                           result.is_ptp, result.drop, intended_ptp, intended));
          env.checks.check(result.insert == (rx_case.damage == DAMAGE_NONE && rx_case.event_msg), $sformatf(
                           "%s: port %0d model insert %0d", where, p, result.insert));
          outcomes[$sformatf("receive %s drop %0d", result.is_ptp ? "PTP" : "other", result.drop)]++;
          rx_edited += result.edited;
          if (result.is_ptp) begin
            expected[address_index(port_counter(p, int'(result.drop)))]++;
          end
          if (result.insert) begin
            expected[address_index(store_occupancy(p))]++;
          end
          if (sent.error_char) begin
            env.checks.check(!result.edited && same_framing(sent, seen), $sformatf(
                             "%s: port %0d frame with an error character towards the MAC as it entered", where, p));
          end else begin
            env.checks.check(seen.terminated && !seen.error_char && seen.data == result.out, $sformatf(
                             "%s: port %0d frame towards the MAC equals the model (edited %0d)", where, p,
                             result.edited));
          end
          if (rx_case.damage != DAMAGE_NONE) env.mark_bad_xgmii(seen.tag, "damaged on purpose");
          frames_checked++;
        end
      end

      // transmit: no check has a counter, so only the frame and the store may show the damage
      if (tx_on) begin
        bit paired = round_frames(env.tx_in_mon[p], env.pcs_tx_mon[p], tx_first_in[p], tx_first_out[p], sent, seen);
        env.checks.check(paired, $sformatf("%s: port %0d transmit frame leaves towards the PCS 12 cycles on", where,
                                           p));
        if (paired) begin
          fz_bytes_t data = walked(sent);
          fz_tx_result result = tx_model.predict(p, data, sent.error_char, cfg, seen.capture, '0);
          bit intended_ptp = intended_drop(tx_case, intended);
          env.checks.check(seen.has_capture, $sformatf("%s: port %0d transmit capture recorded", where, p));
          env.checks.check(result.parsed.is_ptp == intended_ptp && (!intended_ptp || result.parsed.drop == intended),
                           $sformatf("%s: port %0d transmit model gives PTP %0d drop %0d, the chapter %0d and %0d",
                                     where, p, result.parsed.is_ptp, result.parsed.drop, intended_ptp, intended));
          env.checks.check(result.insert == (tx_case.damage == DAMAGE_NONE && tx_case.event_msg) && !result.spoiled,
                           $sformatf("%s: port %0d transmit model insert %0d spoil %0d", where, p, result.insert,
                                     result.spoiled));
          outcomes[$sformatf("transmit %s drop %0d", result.parsed.is_ptp ? "PTP" : "other", result.parsed.drop)]++;
          if (result.insert) tx_timestamps = 1;
          tx_edited += result.out != data;
          if (sent.error_char) begin
            env.checks.check(result.out == data && same_framing(sent, seen),
                             $sformatf("%s: port %0d frame with an error character towards the PCS as it entered",
                                       where, p));
          end else begin
            env.checks.check(seen.terminated && !seen.error_char && seen.data == result.out, $sformatf(
                             "%s: port %0d frame towards the PCS equals the model", where, p));
          end
          if (tx_case.damage != DAMAGE_NONE) env.mark_bad_xgmii(seen.tag, "damaged on purpose");
          frames_checked++;
        end
      end
    end

    // a software timestamp raises its level interrupt and fills the record
    if (tx_timestamps) begin
      foreach (addresses[i]) begin
        if (addresses[i] == REG_SW_TS) expected[i] = after[i][31] ? after[i] : 32'h8000_0000;
        if (addresses[i] == REG_IRQ_STATUS) expected[i] |= 32'h0000_0002;
      end
    end
    env.checks.check(after.size() == expected.size(), $sformatf("%s: state read whole", where));
    foreach (expected[i]) begin
      if (i >= after.size()) break;
      if (after[i] !== expected[i]) begin
        changed++;
        env.checks.check(0, $sformatf("%s: register %04h went from %08h to %08h, expected %08h", where, addresses[i],
                                      state_now[i], after[i], expected[i]));
      end
    end
    env.checks.check(changed == 0, $sformatf("%s: %0d registers as the model expects", where, expected.size()));
    env.checks.check(malformed_measurements == 0, $sformatf("%s: %0d measurements reached the servo", where,
                                                            malformed_measurements));
    env.checks.check(env.cpu_out.frames.size() == 0, $sformatf("%s: nothing on the generated stream", where));
    state_now = after;
  endtask

  function automatic void setup_config();
    cfg = reset_config();
    cfg.global_cfg.clock_id = CLOCK_ID;
    cfg.global_cfg.drain_cycles = 0;
    cfg.tb[TB_PLAIN].map_valid = 1;
    cfg.tb[TB_PLAIN].domain = DOMAIN_PLAIN;
    cfg.tb[TB_TC].map_valid = 1;
    cfg.tb[TB_TC].domain = DOMAIN_TC;
    cfg.tb[TB_TC].tc_mode = TC_E2E;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1;
      cfg.port[p].sw_timestamps = 1;
      cfg.port[p].rx_latency = 32'($urandom_range(1 << 20));
      cfg.port[p].tx_latency = 32'($urandom_range(1 << 20));
      cfg.port[p].asymmetry = 32'($urandom_range(1 << 21)) - 32'(1 << 20);
    end
  endfunction

  task automatic run_test();
    fz_config_writer writer;
    harness_setup("tb_malformed");
    watchdog_edges = 500_000;
    rx_model = new();
    tx_model = new();
    setup_config();
    writer = new(env.host);
    run_edges(12);
    writer.all(cfg, NUM_PORTS);
    run_until_idle(20_000);
    wait_reset_drain();
    full_state_addresses();
    read_state(addresses, state_now);
    foreach (addresses[i])
      if (addresses[i] == REG_DRAIN_STATUS)
        env.checks.check(state_now[i] == 0, $sformatf("no drain window open, DRAIN_STATUS %08h", state_now[i]));
    malformed_window = 1;

    for (int c = 0; c < CARRIER_COUNT; c++)
    for (int d = 0; d < DAMAGE_NONE; d++) begin
      if (!applies(carrier_e'(c), damage_e'(d))) continue;
      for (int e = 1; e >= 0; e--) begin
        case_t item;
        item.carrier = carrier_e'(c);
        item.damage = damage_e'(d);
        item.event_msg = e;
        item.index = cases.size();
        cases.push_back(item);
      end
    end
    env.checks.note($sformatf("%0d cases on each of %0d ports, both directions", cases.size(), NUM_PORTS));

    // every case on every port, towards the MAC and towards the PCS
    foreach (cases[i]) run_round(cases[i], 1, cases[(i+cases.size()/2)%cases.size()], 1);

    // good frames show that the registers read do move: a receive Sync is counted and stored, a
    // Follow_Up is counted, and a transmit Sync leaves a software timestamp
    begin
      case_t good;
      good.damage = DAMAGE_NONE;
      good.carrier = CARRIER_IPV4;
      good.index = cases.size();
      good.event_msg = 1;
      run_round(good, 1, good, 0);
      good.event_msg = 0;
      good.carrier = CARRIER_TWO_TAGS;
      run_round(good, 1, good, 0);
      good.event_msg = 1;
      good.carrier = CARRIER_IPV6;
      run_round(good, 0, good, 1);
    end

    foreach (outcomes[name]) env.checks.note($sformatf("%s: %0d frames", name, outcomes[name]));
    env.checks.check(rx_edited != 0 && tx_edited != 0, $sformatf(
                     "damaged frames with a transparent edit: %0d received, %0d sent", rx_edited, tx_edited));
    env.checks.check(frames_checked == 2 * NUM_PORTS * (cases.size() + 1) + NUM_PORTS, $sformatf(
                     "%0d frames checked in %0d rounds", frames_checked, rounds));
    env.close(outdir);
    env.checks.finish();
  endtask

  initial run_test();

endmodule
