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
    logic signed [63:0] extra_sync = 0;
    logic signed [63:0] extra_follow_up = 0;
    logic signed [63:0] extra_delay_resp = 0;
    // octets of an organization extension TLV after every message body, none when zero
    int tlv_bytes = 0;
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
      if (tlv_bytes > 0) result.ptp.add_org_tlv(tlv_bytes);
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

    function void send_foreign_follow_up(fz_xgmii_gen gen, logic [15:0] seq_number,
                                         longint unsigned start_edge);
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

  // queue a frame in start order, so a later frame queued first never holds it back
  function automatic void push_in_order(fz_xgmii_gen gen, fz_xgmii_frame frame);
    int position = gen.queue.size();
    foreach (gen.queue[i])
    if (gen.queue[i].not_before > frame.not_before) begin
      position = i;
      break;
    end
    gen.queue.insert(position, frame);
  endfunction

  // one peer-delay exchange as the peer saw it, for the true link delay
  class fz_peer_record;
    logic [15:0] sequence_id;
    real delay_in_ns;
    real delay_out_ns;
    longint unsigned response_edge;
    bit two_step;
    bit targeted;
  endclass

  // peer-delay link partner on one port: answers the block's Pdelay_Req one-step or two-step, and as
  // a requester sends Pdelay_Req and measures the link from the block's answers
  class fz_peer;
    fz_partner_clock clock;
    fz_link from_block;
    fz_link to_block;
    bit two_step;
    bit zero_bodies;
    logic [7:0] domain;
    logic [63:0] clock_id = 64'h0050_C2FF_FE99_0001;
    logic [15:0] port_num = 16'd1;
    int turnaround_cycles = 300;
    real tx_latency_ns;
    real rx_latency_ns;
    logic signed [63:0] extra_correction = 0;

    // faults, each drawn per answer
    real foreign_prob;
    real late_prob;
    real foreign_follow_up_prob;
    real swap_prob;
    real bad_body_prob;

    // faults on every N-th answer, so that each kind occurs in every run
    int duplicate_every;
    int swap_every;
    int follow_up_loss_every;
    int follow_up_duplicate_every;
    int answers;
    int foreign_sent;
    int late_sent;
    int foreign_follow_ups_sent;
    int swapped;
    int bad_bodies_sent;

    // a doubled delay to land on exactly, from the predicted t1 and t4 in 2^-16 ns
    bit use_target;
    longint target_doubled;
    longint unsigned cycle_base;
    logic [63:0] rx_latency_units;

    fz_frame last_response;
    fz_frame last_follow_up;
    fz_peer_record records[$];

    // requester side
    logic [15:0] request_sequence = 0;
    fz_frame sent_requests[$];
    longint unsigned request_edges[$];
    real request_delays_out[$];

    function new();
      clock = new();
      from_block = new();
      to_block = new();
    endfunction

    local function fz_frame frame(logic [3:0] msg_type);
      fz_frame result = new();
      result.enc = ENC_L2;
      result.vlans = 0;
      result.src_mac = 48'h0050_C299_0001;
      result.dst_mac = 48'h0180_C200_000E;
      result.ptp = new(msg_type);
      result.ptp.domain = domain;
      result.ptp.clock_id = clock_id;
      result.ptp.port_num = port_num;
      result.ptp.log_interval = 8'h7F;
      return result;
    endfunction

    // count of the block in 2^-16 ns at a cycle, from the time chapter's formula
    static function logic [63:0] count_at(longint cycle);
      logic [127:0] total;
      if (cycle <= 4) return 0;
      total = (128'(cycle - 4) << 36) / 5;
      return total[79:16];
    endfunction

    local function void send(fz_xgmii_gen gen, fz_frame message, longint unsigned start_edge,
                             int copies);
      repeat (copies) begin
        fz_xgmii_frame word_frame = new();
        word_frame.data = message.build_with_fcs();
        word_frame.not_before = start_edge;
        push_in_order(gen, word_frame);
        start_edge += 40;
      end
    endfunction

    // answers a Pdelay_Req that left the block's transmit output at start_edge, t1 the block's count
    function bit respond(fz_xgmii_gen gen, fz_bytes_t data, longint unsigned start_edge,
                         logic [63:0] t1 = 0);
      fz_parsed request;
      fz_peer_record record = new();
      longint unsigned response_edge;
      longint unsigned t2;
      longint unsigned t3;
      bit [47:0] sec2, sec3;
      bit [31:0] ns2, ns3;
      bit [15:0] frac2, frac3;
      logic signed [63:0] turnaround;
      fz_frame response;
      fz_frame follow_up;
      int copies;
      if (!fcs_ok(data)) return 0;
      repeat (4) void'(data.pop_back());
      request = parse_frame(data);
      if (!request.is_ptp || request.ptp.msg_type != 4'h2 || request.ptp.domain != domain) return 0;
      if (from_block.copies() == 0) return 0;
      record.sequence_id = request.ptp.sequence_id;
      record.delay_in_ns = from_block.sample_delay();
      record.delay_out_ns = to_block.sample_delay();
      record.two_step = two_step;
      response_edge = start_edge + turnaround_cycles + longint'(
          $ceil((tx_latency_ns + record.delay_in_ns + record.delay_out_ns + rx_latency_ns) / 3.2));
      record.response_edge = response_edge;
      t2 = clock.amount_at(real'(start_edge) * 3.2 + tx_latency_ns + record.delay_in_ns);
      t3 = clock.amount_at(real'(response_edge) * 3.2 - rx_latency_ns - record.delay_out_ns);
      fz_partner_clock::split(t2, sec2, ns2, frac2);
      fz_partner_clock::split(t3, sec3, ns3, frac3);
      turnaround = request.ptp.correction + signed'(t3 - t2) + extra_correction;
      if (use_target) begin
        logic [63:0] t4 = count_at(longint'(response_edge - cycle_base) - 1) - rx_latency_units;
        turnaround = signed'(t4 - t1) - target_doubled;
        record.targeted = 1;
      end

      response = frame(4'h3);
      response.ptp.sequence_id = request.ptp.sequence_id;
      response.ptp.req_clock_id = request.ptp.clock_id;
      response.ptp.req_port_num = request.ptp.port_num;
      response.ptp.set_two_step(two_step);
      if (!two_step) begin
        response.ptp.correction = turnaround;
      end else begin
        follow_up = frame(4'hA);
        follow_up.ptp.sequence_id = request.ptp.sequence_id;
        follow_up.ptp.req_clock_id = request.ptp.clock_id;
        follow_up.ptp.req_port_num = request.ptp.port_num;
        if (zero_bodies) begin
          follow_up.ptp.correction = turnaround;
        end else begin
          // t2 and t3 in the bodies, their fractions and the rest in correctionField
          response.ptp.ts_sec = sec2;
          response.ptp.ts_ns = ns2;
          response.ptp.correction = -64'(frac2);
          follow_up.ptp.ts_sec = sec3;
          follow_up.ptp.ts_ns = ns3;
          follow_up.ptp.correction = turnaround + 64'(frac2) -
              64'(((longint'(sec3) - longint'(sec2)) * 1_000_000_000 + (longint'(ns3) - longint'(ns2))) * 65536);

          // a responseOriginTimestamp past the second, which the requester must discard
          if (bad_body_prob > 0.0 && fz_link::uniform() < bad_body_prob) begin
            follow_up.ptp.ts_ns = 32'd1_000_000_007;
            bad_bodies_sent++;
          end
        end
      end
      records.push_back(record);

      // a late copy of the previous answer goes ahead of this one
      if (last_response != null && late_prob > 0.0 && fz_link::uniform() < late_prob) begin
        send(gen, last_response, response_edge - 200, 1);
        late_sent++;
      end
      answers++;
      copies = to_block.copies();
      if (duplicate_every > 0 && answers % duplicate_every == 0) copies = 2;
      if (two_step && ((swap_prob > 0.0 && fz_link::uniform() < swap_prob) ||
                       (swap_every > 0 && answers % swap_every == 0))) begin
        send(gen, follow_up, response_edge, 1);
        send(gen, response, response_edge + 40, copies);
        swapped++;
      end else begin
        send(gen, response, response_edge, copies);
        if (two_step) begin
          int follow_up_copies = to_block.copies();
          if (follow_up_duplicate_every > 0 && answers % follow_up_duplicate_every == 0)
            follow_up_copies = 2;
          if (follow_up_loss_every > 0 && answers % follow_up_loss_every == 0) follow_up_copies = 0;
          send(gen, follow_up, response_edge + 40 + 40 * copies, follow_up_copies);
        end
      end
      if (foreign_prob > 0.0 && fz_link::uniform() < foreign_prob) begin
        fz_frame other = frame(4'h3);
        other.ptp.sequence_id  = request.ptp.sequence_id;
        other.ptp.req_clock_id = request.ptp.clock_id ^ 64'h100;
        other.ptp.req_port_num = request.ptp.port_num;
        other.ptp.correction   = 64'sd1000;
        send(gen, other, response_edge - 120, 1);
        foreign_sent++;
      end
      if (two_step && foreign_follow_up_prob > 0.0 && fz_link::uniform() < foreign_follow_up_prob) begin
        fz_frame other = frame(4'hA);
        other.ptp.clock_id = clock_id ^ 64'h1;
        other.ptp.sequence_id = request.ptp.sequence_id;
        other.ptp.req_clock_id = request.ptp.clock_id;
        other.ptp.req_port_num = request.ptp.port_num;
        other.ptp.correction = 64'sd5000;
        send(gen, other, response_edge + 30, 1);
        foreign_follow_ups_sent++;
      end
      last_response  = response;
      last_follow_up = follow_up;
      return 1;
    endfunction

    // a Pdelay_Req whose start character reaches the block's receive input at start_edge
    function void request(fz_xgmii_gen gen, longint unsigned start_edge);
      fz_frame message = frame(4'h2);
      fz_xgmii_frame word_frame = new();
      message.ptp.sequence_id = request_sequence++;
      message.ptp.correction = 64'($urandom_range(0, 1 << 20));
      word_frame.data = message.build_with_fcs();
      word_frame.not_before = start_edge;
      push_in_order(gen, word_frame);
      sent_requests.push_back(message);
      request_edges.push_back(start_edge);
      request_delays_out.push_back(to_block.sample_delay());
    endfunction

    // mean link delay in ns that this requester measures from the block's answer to request k, which
    // reached the block at request_edge; the Pdelay_Resp left it at response_edge
    function real measured_ns(int k, longint unsigned request_edge, longint unsigned response_edge,
                              logic signed [63:0] response_correction, bit answer_two_step,
                              logic signed [63:0] follow_up_correction, real delay_in_ns);
      longint unsigned t1 = clock.amount_at(
          real'(request_edge) * 3.2 - rx_latency_ns - request_delays_out[k]
      );
      longint unsigned t4 = clock.amount_at(
          real'(response_edge) * 3.2 + tx_latency_ns + delay_in_ns
      );
      logic signed [63:0] turnaround = answer_two_step ? response_correction + follow_up_correction : response_correction;
      turnaround -= sent_requests[k].ptp.correction;
      return (real'(signed'(t4 - t1)) - real'(turnaround)) / 2.0 / 65536.0;
    endfunction
  endclass

  // slave link partner behind a master port: takes Sync and Follow_Up from the link, sends Delay_Req
  // and measures its mean path delay from t1 to t4, all in 2^-16 ns
  class fz_slave;
    fz_partner_clock clock;
    logic [7:0] domain;
    logic [63:0] clock_id;
    logic [15:0] port_num = 16'd1;
    real delay_ms_ns = 500.0;
    real delay_sm_ns = 500.0;
    real tx_latency_ns;
    real rx_latency_ns;
    logic [15:0] request_sequence = 0;

    bit sync_valid;
    bit waiting_follow_up;
    logic [15:0] sync_sequence;
    longint t1;
    longint unsigned t2;
    logic signed [63:0] c_sync;
    bit request_valid;
    logic [15:0] request_id;
    longint unsigned t3;
    logic signed [63:0] c_request;
    real measured_ns[$];
    int responses;

    function new();
      clock = new();
    endfunction

    static function longint body_units(fz_ptp_msg msg);
      return (longint'(msg.ts_sec) * 1_000_000_000 + longint'(msg.ts_ns)) * 65536;
    endfunction

    // a Sync or Follow_Up that left the block at start_edge
    function void on_event_message(fz_ptp_msg msg, longint unsigned start_edge);
      if (msg.domain != domain) return;
      if (msg.msg_type == 4'h0) begin
        sync_sequence = msg.sequence_id;
        t2 = clock.amount_at(real'(start_edge) * 3.2 + tx_latency_ns + delay_ms_ns);
        c_sync = msg.correction;
        waiting_follow_up = msg.two_step();
        sync_valid = !msg.two_step();
        if (sync_valid) t1 = body_units(msg);
      end else if (msg.msg_type == 4'h8 && waiting_follow_up && msg.sequence_id == sync_sequence) begin
        t1 = body_units(msg) + longint'(msg.correction);
        waiting_follow_up = 0;
        sync_valid = 1;
      end
    endfunction

    // a Delay_Req whose start character reaches the block's receive input at start_edge
    function fz_xgmii_frame delay_req(longint unsigned start_edge);
      fz_frame message = new();
      fz_xgmii_frame word_frame = new();
      message.enc = ENC_L2;
      message.src_mac = 48'h0200_0055_0000 | 48'(clock_id[15:0]);
      message.dst_mac = 48'h011B_1900_0000;
      message.ptp = new(4'h1);
      message.ptp.domain = domain;
      message.ptp.clock_id = clock_id;
      message.ptp.port_num = port_num;
      message.ptp.sequence_id = request_sequence;
      message.ptp.log_interval = 8'h7F;
      message.ptp.correction = 64'($urandom_range(0, 1 << 18));
      request_valid = 1;
      request_id = request_sequence++;
      sent_at(start_edge);
      c_request = message.ptp.correction;
      word_frame.data = message.build_with_fcs();
      word_frame.not_before = start_edge;
      return word_frame;
    endfunction

    // the Delay_Req queued behind others reached the block later than planned
    function void sent_at(longint unsigned start_edge);
      t3 = clock.amount_at(real'(start_edge) * 3.2 - rx_latency_ns - delay_sm_ns);
    endfunction

    // a Delay_Resp on the link, taken when it answers this slave's outstanding request
    function bit on_delay_resp(fz_ptp_msg msg);
      longint sm;
      longint ms;
      if (msg.domain != domain || !request_valid || msg.sequence_id != request_id ||
          {msg.req_clock_id, msg.req_port_num} != {clock_id, port_num})
        return 0;
      request_valid = 0;
      responses++;
      if (!sync_valid) return 1;
      ms = longint'(t2) - t1 - c_sync;
      // the response carries t4 less its fraction, and the request's own correctionField added back
      sm = body_units(msg) - (longint'(msg.correction) - c_request) - longint'(t3);
      measured_ns.push_back(real'(ms + sm) / 2.0 / 65536.0);
      return 1;
    endfunction
  endclass

endpackage
