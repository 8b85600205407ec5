package fz_partner_pkg;

  import fz_pkg::*;
  import fz_frame_pkg::*;
  import fz_env_pkg::*;

  // link-partner clock, its time in 2^-16 ns against the block's cycle
  class fz_partner_clock;
    real offset_ns = 0.0;
    real ppm = 0.0;
    real drift_ppm_per_ms = 0.0;

    function longint unsigned amount_at(real true_ns);
      real rate = 1.0 + (ppm + drift_ppm_per_ms * true_ns / 1.0e6) * 1.0e-6;
      real value = (offset_ns + true_ns * rate) * 65536.0;
      return longint'(value);
    endfunction

    static function void split(longint unsigned amount, output bit [47:0] sec, output bit [31:0] ns,
                               output bit [15:0] frac);
      longint unsigned whole = amount >> 16;
      sec  = 48'(whole / 64'd1_000_000_000);
      ns   = 32'(whole % 64'd1_000_000_000);
      frac = amount[15:0];
    endfunction
  endclass

  // one-step or two-step master on one port: sends Sync (and Follow_Up) and answers Delay_Req
  class fz_master;
    fz_partner_clock clock;
    fz_link link;
    bit two_step;
    logic [7:0] domain;
    logic [63:0] clock_id = 64'h0050_C2FF_FE12_3401;
    logic [15:0] port_num = 16'd1;
    fz_enc_e enc = ENC_L2;
    int vlans;
    bit [15:0] tci[2] = '{16'h0064, 16'h00C8};
    real delay_ms_ns = 500.0;
    real delay_sm_ns = 500.0;
    int response_cycles = 400;
    logic signed [63:0] extra_sync;
    logic signed [63:0] extra_follow_up;
    logic signed [63:0] extra_delay_resp;
    bit [15:0] sync_sequence;
    fz_frame sent_syncs[$];
    fz_frame sent_follow_ups[$];
    fz_frame sent_delay_resps[$];
    bit hold_follow_up;
    bit bad_two_step_body;
    fz_frame held[$];

    function new();
      clock = new();
      link  = new();
    endfunction

    local function fz_frame frame(logic [3:0] msg_type);
      fz_frame result = new();
      result.enc = enc;
      result.vlans = vlans;
      result.tci = tci;
      result.src_mac = 48'h0050_C212_3401;
      result.dst_mac = 48'h011B_1900_0000;
      result.ipv4_src = 32'hC0A8_0A01;
      result.ipv6_trailer = enc == ENC_IPV6 && fz_is_event(msg_type);
      result.ptp = new(msg_type);
      result.ptp.domain = domain;
      result.ptp.clock_id = clock_id;
      result.ptp.port_num = port_num;
      result.ptp.transport_specific = (enc == ENC_IPV4) ? 4'd1 : 4'd0;
      result.udp_dst = fz_is_event(msg_type) ? 16'd319 : 16'd320;
      result.udp_src = result.udp_dst;
      return result;
    endfunction

    // a Sync whose start character reaches the block's receive input at start_edge
    function void send_sync(fz_xgmii_gen gen, longint unsigned start_edge);
      longint unsigned t1 = clock.amount_at(real'(start_edge) * 3.2 - delay_ms_ns);
      bit [47:0] sec;
      bit [31:0] ns;
      bit [15:0] frac;
      fz_frame sync = frame(4'h0);
      fz_xgmii_frame word_frame = new();
      fz_partner_clock::split(t1, sec, ns, frac);
      sync.ptp.sequence_id  = sync_sequence;
      sync.ptp.log_interval = 8'hFD;
      sync.ptp.set_two_step(two_step);
      sync.ptp.ts_sec = sec;
      sync.ptp.ts_ns  = ns;
      // a two-step Sync's body is not used, so nanoseconds out of range must not matter
      if (two_step && bad_two_step_body) sync.ptp.ts_ns = 32'd1_000_000_000 + ns % 1000;
      sync.ptp.correction = extra_sync + (two_step ? 0 : frac);
      word_frame.data = sync.build_with_fcs();
      word_frame.not_before = start_edge;
      gen.push(word_frame);
      sent_syncs.push_back(sync);
      if (two_step) begin
        fz_frame follow_up = frame(4'h8);
        fz_xgmii_frame follow_word = new();
        follow_up.ptp.sequence_id = sync_sequence;
        follow_up.ptp.log_interval = 8'hFD;
        follow_up.ptp.ts_sec = sec;
        follow_up.ptp.ts_ns = ns;
        follow_up.ptp.correction = extra_follow_up + frac;
        if (hold_follow_up) begin
          held.push_back(follow_up);
        end else begin
          follow_word.data = follow_up.build_with_fcs();
          follow_word.gap_request = $urandom_range(2, 40);
          gen.push(follow_word);
          sent_follow_ups.push_back(follow_up);
        end
      end
      sync_sequence++;
    endfunction

    // a held Follow_Up, late, or a copy from another clock
    function void release_held(fz_xgmii_gen gen, longint unsigned start_edge);
      fz_frame follow_up = held.pop_front();
      fz_xgmii_frame word_frame = new();
      word_frame.data = follow_up.build_with_fcs();
      word_frame.not_before = start_edge;
      gen.push(word_frame);
      sent_follow_ups.push_back(follow_up);
    endfunction

    function void send_foreign_follow_up(fz_xgmii_gen gen, logic [15:0] seq_number, longint unsigned start_edge);
      fz_frame follow_up = frame(4'h8);
      fz_xgmii_frame word_frame = new();
      follow_up.ptp.clock_id = clock_id ^ 64'h1;
      follow_up.ptp.sequence_id = seq_number;
      follow_up.ptp.ts_ns = 32'd5;
      word_frame.data = follow_up.build_with_fcs();
      word_frame.not_before = start_edge;
      gen.push(word_frame);
    endfunction

    // answers a Delay_Req that left the block's transmit output at start_edge
    function bit answer(fz_xgmii_gen gen, fz_bytes_t data, longint unsigned start_edge);
      fz_parsed request;
      longint unsigned t4;
      bit [47:0] sec;
      bit [31:0] ns;
      bit [15:0] frac;
      fz_frame response;
      fz_xgmii_frame word_frame = new();
      if (!fcs_ok(data)) return 0;
      repeat (4) void'(data.pop_back());
      request = parse_frame(data);
      if (!request.is_ptp || request.ptp.msg_type != 4'h1 || request.ptp.domain != domain) return 0;
      t4 = clock.amount_at(real'(start_edge) * 3.2 + delay_sm_ns);
      fz_partner_clock::split(t4, sec, ns, frac);
      response = frame(4'h9);
      response.ptp.sequence_id = request.ptp.sequence_id;
      response.ptp.log_interval = 8'd0;
      response.ptp.ts_sec = sec;
      response.ptp.ts_ns = ns;
      response.ptp.req_clock_id = request.ptp.clock_id;
      response.ptp.req_port_num = request.ptp.port_num;
      response.ptp.correction = request.ptp.correction - frac + extra_delay_resp;
      word_frame.data = response.build_with_fcs();
      word_frame.not_before = start_edge + response_cycles;
      gen.push(word_frame);
      sent_delay_resps.push_back(response);
      return 1;
    endfunction
  endclass

endpackage
