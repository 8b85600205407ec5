module tb_edit;
  import fz_pkg::*;

  // the build without ipv6 has no trailer logic and sees no ipv6 layout
`ifdef EDIT_NO_IPV6
  localparam bit IPV6 = 1'b0;
`else
  localparam bit IPV6 = 1'b1;
`endif

  localparam int FRAMES = 1500;
  localparam int RESET_ROUNDS = 12;
  localparam int RUNT_BURSTS = 200;
  localparam int LATENCY = 12;
  localparam int WATCHDOG = 400000;
  localparam fz_xgmii_t IDLE_WORD = '{data: 32'h0707_0707, ctrl: 4'hF};
  localparam fz_xgmii_t ERROR_WORD = '{data: 32'hFEFE_FEFE, ctrl: 4'hF};

  typedef logic [7:0] bytes_t[$];

  typedef struct {
    logic            layout_valid;
    fz_edit_layout_t layout;
    logic            corr_valid;
    fz_corr_t        corr_addend;
    logic            corr_apply;
    logic            ovr_valid;
    logic [79:0]     ovr_value;
    logic            spoil;
  } request_t;

  // stimulus and expectation, one entry per cycle
  fz_xgmii_t              stim             [$];
  fz_xgmii_t              expect_word      [$];
  logic                   expect_spoiled   [$];
  logic                   expect_no_trailer[$];
  logic                   expect_refused   [$];
  logic                   reset_n          [$];
  request_t               requests         [$];

  int                     seed;
  int                     checks;
  int                     errors;

  logic                   clk;
  logic                   rst_n;
  fz_xgmii_t              i_word;
  fz_xgmii_t              o_word;
  logic                   i_layout_valid;
  fz_edit_layout_t        i_layout;
  logic                   i_corr_valid;
  fz_corr_t               i_corr_addend;
  logic                   i_corr_apply;
  logic                   i_ovr_valid;
  logic            [79:0] i_ovr_value;
  logic                   i_spoil;
  logic                   o_no_trailer;
  logic                   o_spoiled;
  logic                   o_refused;

  fz_edit #(
      .USE_IPV6(IPV6)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_word             (i_word),
      .o_word             (o_word),
      .i_layout_valid     (i_layout_valid),
      .i_layout           (i_layout),
      .i_corr_valid       (i_corr_valid),
      .i_corr_addend      (i_corr_addend),
      .i_corr_apply       (i_corr_apply),
      .i_ovr_valid        (i_ovr_valid),
      .i_ovr_value        (i_ovr_value),
      .i_spoil            (i_spoil),
      .i_spoil_not_ready  (1'b0),
      .o_no_trailer       (o_no_trailer),
      .o_spoiled          (o_spoiled),
      .o_spoiled_not_ready(),
      .o_refused          (o_refused)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // crc-32 of ieee 802.3, bit by bit in the normal (msb-first) form
  function automatic logic [31:0] crc32(input bytes_t data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        logic feedback;
        feedback = crc[31] ^ data[index][bit_index];
        crc = {crc[30:0], 1'b0};
        if (feedback) crc = crc ^ 32'h04C1_1DB7;
      end
    end
    crc = ~crc;
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      logic swap;
      swap = crc[bit_index];
      crc[bit_index] = crc[31-bit_index];
      crc[31-bit_index] = swap;
    end
    return crc;
  endfunction

  // ones' complement sum of big-endian words, reduced modulo 65535
  function automatic int unsigned ones_residue(input bytes_t data);
    longint unsigned sum;
    sum = 0;
    for (int index = 0; index < data.size(); index += 2) begin
      sum += {data[index], (index + 1 < data.size()) ? data[index+1] : 8'h00};
    end
    return int'(sum % 65535);
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // frame description
  typedef struct {
    bytes_t          data;
    fz_edit_layout_t layout;
    int              encap;
    int              udp_off;
    int              udp_len;
    int              ptp_off;
    int              msg_len;
    int              csum_kind;
    logic            fcs_bad;
    logic            do_corr;
    logic            do_ovr;
    logic            do_spoil;
    int              error_at;
    fz_corr_t        addend;
    logic [79:0]     ovr_value;
  } frame_t;

  localparam int ENCAP_RAW = 0;
  localparam int ENC_L2 = 1;
  localparam int ENC_IPV4 = 2;
  localparam int ENC_IPV6 = 3;
  localparam int CSUM_GOOD = 0;
  localparam int CSUM_ZERO = 1;
  localparam int CSUM_BAD = 2;

  function automatic void put16(ref bytes_t data, input int offset, input logic [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  // pseudo-header and udp datagram, checksum and optional trailer taken as given
  function automatic bytes_t udp_span(input frame_t frame, input bytes_t data);
    bytes_t span;
    if (frame.encap == ENC_IPV4) begin
      for (int index = 0; index < 8; index++) span.push_back(data[frame.udp_off-8+index]);
      span.push_back(8'h00);
      span.push_back(8'd17);
      span.push_back(8'(frame.udp_len >> 8));
      span.push_back(8'(frame.udp_len));
    end else begin
      for (int index = 0; index < 32; index++) span.push_back(data[frame.udp_off-32+index]);
      span.push_back(8'h00);
      span.push_back(8'h00);
      span.push_back(8'(frame.udp_len >> 8));
      span.push_back(8'(frame.udp_len));
      span.push_back(8'h00);
      span.push_back(8'h00);
      span.push_back(8'h00);
      span.push_back(8'd17);
    end
    // a truncated frame contributes only the bytes that it carries
    for (
        int index = 0; index < frame.udp_len && frame.udp_off + index < data.size() - 4; index++
    ) begin
      span.push_back(data[frame.udp_off+index]);
    end
    return span;
  endfunction

  // directed frames
  localparam int DIR_NONE = 0;
  localparam int DIR_IPV4_ZERO = 1;
  localparam int DIR_IPV4_TO_FFFF = 2;
  localparam int DIR_IPV6_TO_FFFF = 3;
  localparam int DIR_TRAILER_TO_FFFF = 4;
  localparam int DIR_MIN_L2 = 5;
  localparam int DIR_TRAILER_KEEP = 6;
  localparam int DIR_TRUNCATED = 7;
  localparam int DIR_WRAP_FOLD = 8;

  // cases that the run must reach
  localparam int COUNT_IPV4_ZERO_KEPT = 0;
  localparam int COUNT_CSUM_FFFF = 1;
  localparam int COUNT_TRAILER = 2;
  localparam int COUNT_TRAILER_ODD = 3;
  localparam int COUNT_TRAILER_FFFF = 4;
  localparam int COUNT_NO_TRAILER = 5;
  localparam int COUNT_BAD_FCS_EDITED = 6;
  localparam int COUNT_SPOIL = 7;
  localparam int COUNT_MIN_BACK_TO_BACK = 8;
  localparam int COUNT_RESET_OPEN = 9;
  localparam int COUNT_TAGS_2 = 10;
  localparam int COUNT_L2 = 11;
  localparam int COUNT_IPV4 = 12;
  localparam int COUNT_IPV6 = 13;
  localparam int COUNT_BAD_CSUM = 14;
  localparam int COUNT_TRAILER_KEPT = 15;
  localparam int COUNT_FIELD_CUT = 16;
  localparam int COUNT_FCS_ERROR = 17;
  localparam int COUNT_REFUSED_FRAME = 18;
  localparam int COUNT_REFUSED_RUNT = 19;
  localparam int COUNT_RUNT_SPOILED = 20;
  localparam int COUNT_RUNT_OPEN = 21;
  localparam int COUNT_STARTS_ADJACENT = 22;
  localparam int COUNT_EDITED_AFTER_RUNT = 23;
  localparam int COUNT_RUNT_ERROR = 24;
  localparam int COUNTS = 25;

  int reached[COUNTS];
  string reached_name[COUNTS] = '{
      "ipv4 zero checksum kept",
      "checksum computed zero sent as ffff",
      "ipv6 trailer adjusted",
      "trailer at odd offset",
      "trailer computed zero sent as ffff",
      "ipv6 overwrite without trailer",
      "bad fcs edited",
      "fcs spoiled",
      "minimum frames back to back with edits",
      "reset cutting an open frame",
      "two tags with edits",
      "ethernet with edits",
      "ipv4 with edits",
      "ipv6 with edits",
      "bad udp checksum edited",
      "zero trailer kept on a zero change",
      "requested field cut by the frame end",
      "error character among edited fcs bytes",
      "frame with edits refused a set",
      "runt with spoil refused a set",
      "runt spoiled in a set of its own",
      "runt ended by the next start",
      "starts one cycle apart",
      "frame edited right after a runt",
      "runt with error characters"
  };

  function automatic logic ipv6_case(input int index);
    return index inside {COUNT_TRAILER, COUNT_TRAILER_ODD, COUNT_TRAILER_FFFF, COUNT_NO_TRAILER,
                         COUNT_IPV6, COUNT_TRAILER_KEPT};
  endfunction

  function automatic frame_t make_frame(input logic allow_edits, input int directed = DIR_NONE);
    frame_t frame;
    int vlans;
    int offset;
    int length;
    int pick;
    logic trailer;

    frame.data = {};
    frame.layout = '0;
    frame.do_corr = 1'b0;
    frame.do_ovr = 1'b0;
    frame.do_spoil = 1'b0;
    frame.fcs_bad = 1'b0;
    frame.error_at = -1;
    frame.csum_kind = CSUM_GOOD;
    frame.udp_off = 0;
    frame.udp_len = 0;
    frame.ptp_off = 0;
    frame.msg_len = 0;
    pick = rand_range(0, 9);
    frame.encap = pick < 2 ? ENCAP_RAW : pick < 4 ? ENC_L2 : pick < 7 ? ENC_IPV4 : ENC_IPV6;
    if (!IPV6 && frame.encap == ENC_IPV6) frame.encap = ENC_IPV4;
    vlans = rand_range(0, 2);
    case (directed)
      DIR_IPV4_ZERO, DIR_IPV4_TO_FFFF, DIR_WRAP_FOLD: frame.encap = ENC_IPV4;
      DIR_IPV6_TO_FFFF, DIR_TRAILER_TO_FFFF, DIR_TRAILER_KEEP: frame.encap = ENC_IPV6;
      DIR_MIN_L2: begin
        frame.encap = ENC_L2;
        vlans = 0;
      end
      default: ;
    endcase

    for (int index = 0; index < 12; index++) frame.data.push_back(8'($urandom));
    for (int tag = 0; tag < vlans; tag++) begin
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'($urandom));
      frame.data.push_back(8'($urandom));
    end
    offset = frame.data.size() + 2;
    frame.msg_len = rand_range(0, 3) == 0 ? rand_range(44, 61) : (rand_range(0, 1) ? 44 : 54);
    if (directed != DIR_NONE) frame.msg_len = 44;

    if (frame.encap == ENCAP_RAW) begin
      frame.data.push_back(8'($urandom));
      frame.data.push_back(8'($urandom));
      length = rand_range(0, 3) == 0 ? rand_range(46, 400) : 46;
      for (int index = 0; index < length; index++) frame.data.push_back(8'($urandom));
    end else if (frame.encap == ENC_L2) begin
      frame.data.push_back(8'h88);
      frame.data.push_back(8'hF7);
      frame.ptp_off = offset;
    end else if (frame.encap == ENC_IPV4) begin
      frame.data.push_back(8'h08);
      frame.data.push_back(8'h00);
      frame.udp_off = offset + 20;
      frame.ptp_off = frame.udp_off + 8;
      frame.udp_len = 8 + frame.msg_len;
      frame.data.push_back(8'h45);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'((20 + frame.udp_len) >> 8));
      frame.data.push_back(8'(20 + frame.udp_len));
      for (int index = 0; index < 4; index++) frame.data.push_back(8'($urandom));
      frame.data.push_back(8'h40);
      frame.data.push_back(8'd17);
      for (int index = 0; index < 10; index++) frame.data.push_back(8'($urandom));
    end else begin
      trailer = rand_range(0, 4) != 0 || directed == DIR_TRAILER_TO_FFFF ||
          directed == DIR_TRAILER_KEEP;
      frame.data.push_back(8'h86);
      frame.data.push_back(8'hDD);
      frame.udp_off = offset + 40;
      frame.ptp_off = frame.udp_off + 8;
      frame.udp_len = 8 + frame.msg_len + (trailer ? 2 : 0);
      frame.data.push_back(8'h60);
      for (int index = 0; index < 3; index++) frame.data.push_back(8'($urandom));
      frame.data.push_back(8'(frame.udp_len >> 8));
      frame.data.push_back(8'(frame.udp_len));
      frame.data.push_back(8'd17);
      frame.data.push_back(8'h40);
      for (int index = 0; index < 32; index++) frame.data.push_back(8'($urandom));
      frame.layout.trailer = trailer;
      frame.layout.trailer_off = EDIT_OFF_W'(frame.ptp_off + frame.msg_len);
    end

    if (frame.encap != ENCAP_RAW) begin
      if (frame.encap != ENC_L2) begin
        frame.data.push_back(8'h01);
        frame.data.push_back(8'h3F);
        frame.data.push_back(8'h01);
        frame.data.push_back(8'h3F);
        frame.data.push_back(8'(frame.udp_len >> 8));
        frame.data.push_back(8'(frame.udp_len));
        frame.data.push_back(8'h00);
        frame.data.push_back(8'h00);
      end
      for (int index = 0; index < frame.msg_len; index++) frame.data.push_back(8'($urandom));
      if (frame.layout.trailer) begin
        frame.data.push_back(8'($urandom));
        frame.data.push_back(8'($urandom));
      end
      while (frame.data.size() < 60) frame.data.push_back(8'($urandom));

      // all-ones timestamp replaced by zeros: the sum does not change and the zero trailer stays
      if (directed == DIR_TRAILER_KEEP) begin
        for (int index = 0; index < 10; index++) frame.data[frame.ptp_off+34+index] = 8'hFF;
        frame.data[frame.ptp_off+frame.msg_len]   = 8'h00;
        frame.data[frame.ptp_off+frame.msg_len+1] = 8'h00;
      end

      // no carry out of correctionField, so the checksum change is the addend itself
      if (directed == DIR_IPV4_TO_FFFF || directed == DIR_IPV6_TO_FFFF) begin
        frame.data[frame.ptp_off+8] = 8'h00;
      end

      // udp checksum as sent by the mac
      if (frame.encap != ENC_L2) begin
        logic [15:0] csum;
        pick = rand_range(0, 9);
        frame.csum_kind = pick < 6 ? CSUM_GOOD : pick < 8 ? CSUM_BAD : CSUM_ZERO;
        if (frame.encap == ENC_IPV6 && frame.csum_kind == CSUM_ZERO) frame.csum_kind = CSUM_GOOD;
        if (directed == DIR_IPV4_ZERO) frame.csum_kind = CSUM_ZERO;
        if (directed != DIR_NONE && directed != DIR_IPV4_ZERO) frame.csum_kind = CSUM_GOOD;
        csum = ~16'(ones_residue(udp_span(frame, frame.data)));
        if (csum == 16'h0000) csum = 16'hFFFF;
        if (frame.csum_kind == CSUM_ZERO) csum = 16'h0000;
        if (frame.csum_kind == CSUM_BAD) csum = csum + 16'(rand_range(1, 100));
        put16(frame.data, frame.udp_off + 6, csum);
      end

      frame.layout.csum = frame.encap == ENC_IPV4 ? CSUM_IPV4
          : frame.encap == ENC_IPV6 ? CSUM_IPV6 : CSUM_NONE;
      frame.layout.csum_off = EDIT_OFF_W'(frame.udp_off + 6);
      frame.layout.corr_off = EDIT_OFF_W'(frame.ptp_off + 8);
      frame.layout.ovr_off = EDIT_OFF_W'(frame.ptp_off + 34);
      if (allow_edits) begin
        frame.do_corr = rand_range(0, 9) < 6;
        frame.do_ovr  = rand_range(0, 9) < 4;
        frame.addend  = {$urandom, $urandom};
        if (rand_range(0, 3) == 0) frame.addend = fz_corr_t'(rand_range(0, 65535));
        if (rand_range(0, 7) == 0) frame.addend = -fz_corr_t'(rand_range(0, 65535));
        frame.ovr_value = {$urandom, $urandom, 16'($urandom)};
      end

      // directed edits whose checksum or trailer result is zero modulo 65535
      case (directed)
        DIR_IPV4_ZERO: begin
          frame.do_corr = 1'b1;
          frame.do_ovr  = 1'b0;
        end
        DIR_IPV4_TO_FFFF, DIR_IPV6_TO_FFFF: begin
          frame.do_corr = 1'b1;
          frame.do_ovr  = 1'b0;
          frame.addend  = fz_corr_t'({frame.data[frame.udp_off+6], frame.data[frame.udp_off+7]});
        end
        DIR_TRAILER_TO_FFFF: begin
          int trailer_at;
          logic [15:0] last_word;
          frame.do_corr = 1'b0;
          frame.do_ovr = 1'b1;
          trailer_at = frame.ptp_off + frame.msg_len;
          for (int index = 0; index < 10; index++) begin
            frame.ovr_value[8*(9-index)+:8] = frame.data[frame.ptp_off+34+index];
          end
          last_word = 16'((32'(frame.ovr_value[15:0])
              + 32'({frame.data[trailer_at], frame.data[trailer_at+1]})) % 65535);
          frame.ovr_value[15:0] = last_word;
        end
        DIR_MIN_L2: begin
          frame.do_corr = 1'b1;
          frame.do_ovr  = 1'b1;
        end
        // correction add that wraps past 2^64 with an end-around carry in the checksum sum
        DIR_WRAP_FOLD: begin
          fz_corr_t    old_corr;
          logic [15:0] sent_csum;
          logic [18:0] sum;
          logic [16:0] fold;
          frame.do_corr = 1'b1;
          frame.do_ovr  = 1'b0;
          for (int index = 0; index < 8; index++) begin
            old_corr[8*(7-index)+:8] = frame.data[frame.ptp_off+8+index];
          end
          sent_csum = {frame.data[frame.udp_off+6], frame.data[frame.udp_off+7]};
          do begin
            frame.addend = {$urandom, $urandom};
            sum = 19'(~sent_csum) + 19'(frame.addend[63:48]) + 19'(frame.addend[47:32])
                + 19'(frame.addend[31:16]) + 19'(frame.addend[15:0]) + 19'(16'hFFFE);
            fold = 17'(sum[15:0]) + 17'(sum[18:16]);
          end while (65'(old_corr) + 65'(frame.addend) < 65'h1_0000_0000_0000_0000 || !fold[16]);
        end
        DIR_TRUNCATED: begin
          frame.do_corr = rand_range(0, 3) != 0;
          frame.do_ovr  = rand_range(0, 1);
        end
        DIR_TRAILER_KEEP: begin
          frame.do_corr = 1'b0;
          frame.do_ovr = 1'b1;
          frame.ovr_value = '0;
        end
        default: ;
      endcase
    end
    frame.do_spoil = allow_edits && rand_range(0, 9) == 0;
    if (directed != DIR_NONE) frame.fcs_bad = 1'b0;

    // end the data inside or near the edited fields, a runt when short
    if (directed == DIR_TRUNCATED && frame.encap != ENCAP_RAW) begin
      int keep;
      keep = rand_range(frame.ptp_off + 4, frame.ptp_off + frame.msg_len + 6);
      if (keep < frame.data.size()) frame.data = frame.data[0:keep-1];
    end
    if (directed == DIR_NONE || directed == DIR_TRUNCATED) frame.fcs_bad = rand_range(0, 14) == 0;
    begin
      logic [31:0] fcs;
      fcs = crc32(frame.data);
      if (frame.fcs_bad) fcs = fcs ^ (32'h1 << rand_range(0, 31));
      for (int index = 0; index < 4; index++) frame.data.push_back(fcs[8*index+:8]);
    end
    if (directed == DIR_NONE && rand_range(0, 19) == 0) begin
      frame.error_at = frame.data.size() - rand_range(1, 4);
    end
    return frame;
  endfunction

  // reference edit of one frame, from the rules of the edit chapter
  function automatic bytes_t edit_frame(input frame_t frame, output logic no_trailer);
    bytes_t data;
    bytes_t body;
    logic [31:0] fcs_in;
    logic [31:0] fcs_out;
    int length;
    logic corr_done;
    logic ovr_done;
    logic trailer_in;

    no_trailer = 1'b0;
    data = frame.data;
    length = data.size() - 4;
    for (int index = 0; index < 4; index++) fcs_in[8*index+:8] = data[length+index];

    // a field that does not lie wholly inside the data bytes is left as it is
    corr_done  = frame.do_corr && frame.ptp_off + 16 <= length;
    ovr_done   = frame.do_ovr && frame.ptp_off + 44 <= length;
    trailer_in = frame.layout.trailer && frame.ptp_off + frame.msg_len + 2 <= length;

    if (corr_done) begin
      fz_corr_t value;
      for (int index = 0; index < 8; index++) value[8*(7-index)+:8] = data[frame.ptp_off+8+index];
      value = value + frame.addend;
      for (int index = 0; index < 8; index++) data[frame.ptp_off+8+index] = value[8*(7-index)+:8];
    end
    if (ovr_done) begin
      for (int index = 0; index < 10; index++) begin
        data[frame.ptp_off+34+index] = frame.ovr_value[8*(9-index)+:8];
      end
    end

    if (frame.encap == ENC_IPV4) begin
      if (frame.do_ovr) begin
        put16(data, frame.udp_off + 6, 16'h0000);
      end else if (corr_done && frame.csum_kind != CSUM_ZERO) begin
        int unsigned sum_before;
        int unsigned sum_after;
        int unsigned need;
        sum_before = ones_residue(udp_span(frame, frame.data));
        put16(data, frame.udp_off + 6, 16'h0000);
        sum_after = ones_residue(udp_span(frame, data));
        need = (sum_before + 65535 - sum_after) % 65535;
        put16(data, frame.udp_off + 6, need == 0 ? 16'hFFFF : 16'(need));
      end
    end else if (frame.encap == ENC_IPV6) begin
      int unsigned sum_before;
      int unsigned sum_after;
      int unsigned need;
      sum_before = ones_residue(udp_span(frame, frame.data));
      if (!frame.do_ovr) begin
        if (corr_done) begin
          put16(data, frame.udp_off + 6, 16'h0000);
          sum_after = ones_residue(udp_span(frame, data));
          need = (sum_before + 65535 - sum_after) % 65535;
          put16(data, frame.udp_off + 6, need == 0 ? 16'hFFFF : 16'(need));
        end
      end else if (ovr_done && !frame.layout.trailer) begin
        no_trailer = 1'b1;
      end else if (ovr_done && trailer_in) begin
        int trailer_off;
        logic [15:0] old_trailer;
        logic [15:0] new_trailer;
        trailer_off = frame.ptp_off + frame.msg_len;
        old_trailer = {frame.data[trailer_off], frame.data[trailer_off+1]};
        data[trailer_off] = 8'h00;
        data[trailer_off+1] = 8'h00;
        sum_after = ones_residue(udp_span(frame, data));
        need = (sum_before + 65535 - sum_after) % 65535;
        if (trailer_off % 2 == 1) need = {need[7:0], need[15:8]};
        if (need % 65535 == old_trailer % 65535) new_trailer = old_trailer;
        else new_trailer = need == 0 ? 16'hFFFF : 16'(need);
        data[trailer_off]   = new_trailer[15:8];
        data[trailer_off+1] = new_trailer[7:0];
      end
    end

    // fcs from scratch, keeping the error pattern of the arriving fcs
    body = data[0:length-1];
    fcs_out = crc32(body) ^ crc32(frame.data[0:length-1]) ^ fcs_in;
    if (frame.do_spoil) fcs_out = ~fcs_out;
    for (int index = 0; index < 4; index++) data[length+index] = fcs_out[8*index+:8];
    return data;
  endfunction

  // frame bytes to xgmii words, start in lane 0
  // an error character replaces the byte at error_at, if any
  function automatic void to_words(input bytes_t data, input int error_at,
                                   output fz_xgmii_t words[$]);
    bytes_t lanes;
    logic [3:0] ctrl[$];
    words = {};
    lanes = {8'hFB, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'hD5};
    ctrl  = {1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
    foreach (data[index]) begin
      lanes.push_back(index == error_at ? 8'hFE : data[index]);
      ctrl.push_back(index == error_at);
    end
    lanes.push_back(8'hFD);
    ctrl.push_back(1'b1);
    while (lanes.size() % 4 != 0) begin
      lanes.push_back(8'h07);
      ctrl.push_back(1'b1);
    end
    for (int index = 0; index < lanes.size(); index += 4) begin
      fz_xgmii_t word;
      for (int lane = 0; lane < 4; lane++) begin
        word.data[8*lane+:8] = lanes[index+lane];
        word.ctrl[lane] = ctrl[index+lane][0];
      end
      words.push_back(word);
    end
  endfunction

  function automatic request_t no_request();
    request_t request;
    request = '{default: '0};
    return request;
  endfunction

  function automatic void push_cycle(input fz_xgmii_t word, input fz_xgmii_t expected,
                                     input logic reset_value);
    stim.push_back(word);
    expect_word.push_back(expected);
    expect_spoiled.push_back(1'b0);
    expect_no_trailer.push_back(1'b0);
    expect_refused.push_back(1'b0);
    reset_n.push_back(reset_value);
    requests.push_back(no_request());
  endfunction

  // which listed cases a frame reaches, judged on the reference result
  function automatic void tally(input frame_t frame, input bytes_t edited, input logic no_trailer,
                                input int gap);
    logic touched;
    touched = frame.do_corr || frame.do_ovr;
    if (frame.encap == ENC_IPV4 && frame.csum_kind == CSUM_ZERO && frame.do_corr && !frame.do_ovr)
      reached[COUNT_IPV4_ZERO_KEPT]++;
    if (frame.encap >= ENC_IPV4 && frame.do_corr && !frame.do_ovr && frame.csum_kind != CSUM_ZERO
        && {edited[frame.udp_off+6], edited[frame.udp_off+7]} == 16'hFFFF)
      reached[COUNT_CSUM_FFFF]++;
    if (frame.encap == ENC_IPV6 && frame.do_ovr && frame.layout.trailer) begin
      int trailer_at;
      trailer_at = frame.ptp_off + frame.msg_len;
      reached[COUNT_TRAILER]++;
      if (trailer_at % 2 == 1) reached[COUNT_TRAILER_ODD]++;
      if ({edited[trailer_at], edited[trailer_at+1]} == 16'hFFFF
          && {frame.data[trailer_at], frame.data[trailer_at+1]} != 16'hFFFF)
        reached[COUNT_TRAILER_FFFF]++;
      if ({edited[trailer_at], edited[trailer_at+1]} == 16'h0000
          && {frame.data[trailer_at], frame.data[trailer_at+1]} == 16'h0000)
        reached[COUNT_TRAILER_KEPT]++;
    end
    if (no_trailer) reached[COUNT_NO_TRAILER]++;
    if (frame.fcs_bad && touched) reached[COUNT_BAD_FCS_EDITED]++;
    if (frame.do_spoil) reached[COUNT_SPOIL]++;
    if (frame.data.size() == 64 && gap == 0 && touched) reached[COUNT_MIN_BACK_TO_BACK]++;
    if (frame.error_at >= 0 && touched) reached[COUNT_FCS_ERROR]++;
    if ((frame.do_corr && frame.ptp_off + 16 > frame.data.size() - 4)
        || (frame.do_ovr && frame.ptp_off + 44 > frame.data.size() - 4))
      reached[COUNT_FIELD_CUT]++;
    if (touched && frame.encap != ENCAP_RAW && frame.data[12] == 8'h81 && frame.data[16] == 8'h81)
      reached[COUNT_TAGS_2]++;
    if (touched && frame.encap == ENC_L2) reached[COUNT_L2]++;
    if (touched && frame.encap == ENC_IPV4) reached[COUNT_IPV4]++;
    if (touched && frame.encap == ENC_IPV6) reached[COUNT_IPV6]++;
    if (touched && frame.csum_kind == CSUM_BAD) reached[COUNT_BAD_CSUM]++;
  endfunction

  // request sets by the rule of the edit chapter, as the first cycle in which each set is free
  // the set of a frame without a terminate is settled at the next start, which ends it
  int set_free_from[2];
  int open_set = -1;
  logic open_edited;
  logic after_runt = 1'b0;

  function automatic void clear_sets();
    set_free_from = '{0, 0};
    open_set = -1;
  endfunction

  function automatic int take_set(input int start);
    if (open_set >= 0) begin
      set_free_from[open_set] = open_edited ? start + 10 : start;
      open_set = -1;
    end
    for (int set = 0; set < 2; set++) begin
      if (set_free_from[set] <= start) begin
        set_free_from[set] = 1 << 30;
        return set;
      end
    end
    return -1;
  endfunction

  function automatic void end_frame(input int set, input logic edited, input int last_word,
                                    input logic terminated);
    if (set < 0) return;
    if (terminated) begin
      set_free_from[set] = edited ? last_word + 11 : last_word + 1;
    end else begin
      open_set = set;
      open_edited = edited;
    end
  endfunction

  // inverts the fcs bytes of a frame's words, those in data lanes of word 2 and later, and gives
  // the word that carries the spoil or refusal pulse, or -1
  function automatic int invert_fcs(ref fz_xgmii_t words[$]);
    int term_word;
    int term_lane;
    term_word = -1;
    term_lane = 0;
    foreach (words[index]) begin
      for (int lane = 3; lane >= 0; lane--) begin
        if (words[index].ctrl[lane] && words[index].data[8*lane+:8] == 8'hFD) begin
          term_word = index;
          term_lane = lane;
        end
      end
      if (term_word >= 0) break;
    end
    if (term_word < 0) return -1;
    for (int back = 1; back <= 4; back++) begin
      int position;
      int word;
      int lane;
      position = 4 * term_word + term_lane - back;
      word = position / 4;
      lane = position % 4;
      if (position >= 0 && word >= 2 && !words[word].ctrl[lane]) begin
        words[word].data[8*lane+:8] = ~words[word].data[8*lane+:8];
      end
    end
    return term_word >= 3 ? term_word - 1 : -1;
  endfunction

  // place a frame at the end of the stimulus, with its requests inside their deadlines
  function automatic void place_frame(input frame_t frame, input int gap);
    fz_xgmii_t words_in[$];
    fz_xgmii_t words_out[$];
    bytes_t edited;
    logic no_trailer;
    int start;
    int n_c;
    int n_s;
    int n_o;
    int n_f;
    int latest;
    int last;
    int when;
    int addend_when;

    int set;
    logic edits;
    int pulse;

    pulse = -1;
    start = stim.size();
    set = take_set(start);
    edits = frame.do_corr || frame.do_ovr || frame.do_spoil;
    to_words(frame.data, frame.error_at, words_in);
    if (set >= 0) begin
      edited = edit_frame(frame, no_trailer);
      to_words(edited, frame.error_at, words_out);
      tally(frame, edited, no_trailer, gap);
      if (edits && stim.size() > 0 && after_runt) reached[COUNT_EDITED_AFTER_RUNT]++;
    end else begin
      // no set: nothing is edited, and an edit request only inverts the fcs
      no_trailer = 1'b0;
      words_out = words_in;
      if (edits) begin
        pulse = invert_fcs(words_out);
        reached[COUNT_REFUSED_FRAME]++;
      end
    end
    after_runt = 1'b0;
    if ($test$plusargs("verbose")) begin
      $display(
          "frame at %0d: encap %0d udp %0d ptp %0d msg %0d csum %0d corr %0b ovr %0b spoil %0b fcs_bad %0b trailer %0b words %0d addend %h",
          start, frame.encap, frame.udp_off, frame.ptp_off, frame.msg_len, frame.csum_kind,
          frame.do_corr, frame.do_ovr, frame.do_spoil, frame.fcs_bad, frame.layout.trailer,
          words_in.size(), frame.addend);
    end
    foreach (words_in[index]) push_cycle(words_in[index], words_out[index], 1'b1);
    for (int index = 0; index < gap; index++) push_cycle(IDLE_WORD, IDLE_WORD, 1'b1);
    if (pulse >= 0) expect_refused[start+pulse] = 1'b1;

    n_c  = 2 + (frame.ptp_off + 8) / 4;
    n_s  = 2 + (frame.udp_off + 6) / 4;
    n_o  = 2 + (frame.ptp_off + 34) / 4;
    n_f  = 2 + (frame.data.size() - 4) / 4;
    last = words_in.size() + gap - 1;

    if (frame.do_corr || frame.do_ovr) begin
      latest = frame.encap == ENC_L2 ? n_c + 1 : n_s + 1;
      when = start + rand_range(0, latest < last ? latest : last);
      requests[when].layout_valid = 1'b1;
      requests[when].layout = frame.layout;
    end
    if (frame.do_corr) begin
      latest = frame.encap == ENC_L2 ? n_c + 8 : n_s + 6;
      addend_when = start + rand_range(0, latest < last ? latest : last);
      requests[addend_when].corr_valid = 1'b1;
      requests[addend_when].corr_addend = frame.addend;
      latest = frame.encap == ENC_L2 ? n_c + 10 : n_s + 10;
      when = rand_range(addend_when, start + (latest < last ? latest : last));
      requests[when].corr_apply = 1'b1;
    end
    if (frame.do_ovr) begin
      latest = frame.encap == ENC_L2 ? n_o + 10 : n_s + 10;
      when = start + rand_range(0, latest < last ? latest : last);
      requests[when].ovr_valid = 1'b1;
      requests[when].ovr_value = frame.ovr_value;
      if (no_trailer) expect_no_trailer[start+n_o] = 1'b1;
    end
    if (frame.do_spoil) begin
      when = start + rand_range(0, n_f + 10 < last ? n_f + 10 : last);
      requests[when].spoil = 1'b1;
      if (set >= 0) expect_spoiled[start+n_f] = 1'b1;
    end
    end_frame(set, edits, start + words_in.size() - 1, 1'b1);
  endfunction

  // a runt of 1 to 15 words, with or without a terminate and with error characters, that may
  // be spoiled or given a layout; with no terminate it runs on through the gap to the next start
  function automatic void place_runt(input int length, input logic terminated, input int gap);
    fz_xgmii_t words_in[$];
    fz_xgmii_t words_out[$];
    int start;
    int set;
    logic spoil;
    int pulse;

    start = stim.size();
    set = take_set(start);
    words_in.push_back('{data: 32'h5555_55FB, ctrl: 4'h1});
    if (length > 1) words_in.push_back('{data: 32'hD555_5555, ctrl: 4'h0});
    for (int index = 2; index < length; index++) words_in.push_back('{data: $urandom, ctrl: 4'h0});
    if (rand_range(0, 2) == 0 && length > 1) begin
      int word;
      int lane;
      word = rand_range(1, length - 1);
      lane = rand_range(0, 3);
      words_in[word].data[8*lane+:8] = 8'hFE;
      words_in[word].ctrl[lane] = 1'b1;
      reached[COUNT_RUNT_ERROR]++;
    end
    if (terminated) begin
      int lane;
      lane = length == 1 ? rand_range(1, 3) : rand_range(0, 3);
      words_in[length-1].data[8*lane+:8] = 8'hFD;
      words_in[length-1].ctrl[lane] = 1'b1;
      for (int after = lane + 1; after < 4; after++) begin
        words_in[length-1].data[8*after+:8] = 8'h07;
        words_in[length-1].ctrl[after] = 1'b1;
      end
    end else begin
      reached[COUNT_RUNT_OPEN]++;
    end
    if (length == 1 && gap == 0) reached[COUNT_STARTS_ADJACENT]++;

    words_out = words_in;
    pulse = -1;
    spoil = rand_range(0, 1) == 0;
    if (spoil) begin
      pulse = invert_fcs(words_out);
      if (set >= 0) reached[COUNT_RUNT_SPOILED]++;
      else reached[COUNT_REFUSED_RUNT]++;
    end
    foreach (words_in[index]) push_cycle(words_in[index], words_out[index], 1'b1);
    for (int index = 0; index < gap; index++) push_cycle(IDLE_WORD, IDLE_WORD, 1'b1);
    if (pulse >= 0 && set >= 0) expect_spoiled[start+pulse] = 1'b1;
    if (pulse >= 0 && set < 0) expect_refused[start+pulse] = 1'b1;
    if (spoil) requests[start+rand_range(0, length+gap-1)].spoil = 1'b1;

    // a layout alone edits nothing; its fields lie past the cycle it is given in
    if (rand_range(0, 3) == 0) begin
      int when;
      when = rand_range(0, length + gap - 1);
      requests[start+when].layout_valid = 1'b1;
      requests[start+when].layout = '{
          csum: CSUM_IPV4,
          csum_off: 11'(4 * when + 2 * rand_range(0, 20)),
          corr_off: 11'(4 * when + 2 * rand_range(0, 20)),
          ovr_off: 11'(4 * when + 2 * rand_range(0, 20)),
          trailer: 1'b0,
          trailer_off: '0
      };
    end
    end_frame(set, spoil, start + length - 1, terminated);
    after_runt = 1'b1;
  endfunction

  // reset in the middle of traffic, expectation per the reset rules
  function automatic void place_reset();
    int first;
    int length;
    logic open;
    int sum_after;
    fz_xgmii_t held[$];
    frame_t frame;
    fz_xgmii_t words[$];
    int cut;
    logic skipping;

    // a frame runs into the reset and another is in progress when it ends
    frame = make_frame(1'b0);
    to_words(frame.data, -1, words);
    cut = rand_range(0, words.size() + LATENCY);
    for (int index = 0; index < cut && index < words.size(); index++) begin
      push_cycle(words[index], words[index], 1'b1);
    end
    for (int index = words.size(); index < cut; index++) push_cycle(IDLE_WORD, IDLE_WORD, 1'b1);

    first  = stim.size();
    length = rand_range(1, 4);
    if ($test$plusargs("verbose")) $display("reset at %0d for %0d", first, length);
    for (int index = 0; index < length; index++) push_cycle(IDLE_WORD, IDLE_WORD, 1'b0);

    // output seen sum_before the first reset edge decides between error and idle
    open = 1'b0;
    for (int index = 0; index <= first - LATENCY; index++) begin
      fz_xgmii_t word;
      logic term;
      word = expect_word[index];
      term = 1'b0;
      for (int lane = 0; lane < 4; lane++) term |= word.ctrl[lane] && word.data[8*lane+:8] == 8'hFD;
      if (word.ctrl[0] && word.data[7:0] == 8'hFB) open = !term;
      else if (term) open = 1'b0;
    end

    // the words sum_after reset, with a frame cut at the front
    frame = make_frame(1'b0);
    to_words(frame.data, -1, words);
    cut = rand_range(0, words.size() - 1);
    skipping = 1'b1;
    for (int index = cut; index < words.size(); index++) begin
      fz_xgmii_t word;
      fz_xgmii_t out;
      logic term;
      word = words[index];
      out  = word;
      term = 1'b0;
      for (int lane = 0; lane < 4; lane++) term |= word.ctrl[lane] && word.data[8*lane+:8] == 8'hFD;
      if (skipping && !(word.ctrl[0] && word.data[7:0] == 8'hFB)) begin
        out = IDLE_WORD;
      end else begin
        skipping = 1'b0;
      end
      push_cycle(word, out, 1'b1);
    end
    // an error column or a sequence ordered set in the gap is still replaced
    if (rand_range(0, 1) == 0) begin
      fz_xgmii_t gap_word;
      gap_word = rand_range(0, 1) ? fz_xgmii_t'{data: 32'hFEFE_FEFE, ctrl: 4'hF} :
          fz_xgmii_t'{data: {8'h00, 8'h00, 8'h01, 8'h9C}, ctrl: 4'h1};
      push_cycle(gap_word, skipping ? IDLE_WORD : gap_word, 1'b1);
    end
    sum_after = rand_range(0, 2);
    for (int index = 0; index < sum_after; index++) push_cycle(IDLE_WORD, IDLE_WORD, 1'b1);

    // expectations are indexed by input cycle: the words in the line are lost, the first
    // reset cycle shows an error word if a frame was open, and idles follow
    if (first < LATENCY) $fatal(1, "tb_edit: reset placed too early");
    for (int index = first - LATENCY + 1; index < first + length; index++) begin
      expect_word[index] = IDLE_WORD;
      expect_spoiled[index] = 1'b0;
      expect_no_trailer[index] = 1'b0;
      expect_refused[index] = 1'b0;
    end
    clear_sets();
    if (open) begin
      expect_word[first-LATENCY+1] = ERROR_WORD;
      reached[COUNT_RESET_OPEN]++;
    end
  endfunction

  initial begin
    int watchdog;
    logic [7:0] check_string[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;

    // model self-check against the standard check value
    check_string = {8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    if (crc32(check_string) != 32'hCBF4_3926) $fatal(1, "tb_edit: model crc32 wrong");

    // reset, then directed frames, random frames and resets under traffic
    for (int index = 0; index < 4; index++) push_cycle(IDLE_WORD, IDLE_WORD, 1'b0);
    for (int index = 0; index < 16; index++) push_cycle(IDLE_WORD, IDLE_WORD, 1'b1);
    for (int index = 0; index < 8; index++) place_frame(make_frame(1'b1, DIR_MIN_L2), 0);
    for (int index = 0; index < 4; index++) begin
      place_frame(make_frame(1'b1, DIR_IPV4_ZERO), 0);
      place_frame(make_frame(1'b1, DIR_IPV4_TO_FFFF), 0);
      for (int wrap = 0; wrap < 4; wrap++) place_frame(make_frame(1'b1, DIR_WRAP_FOLD), 0);
      if (IPV6) begin
        place_frame(make_frame(1'b1, DIR_IPV6_TO_FFFF), 0);
        place_frame(make_frame(1'b1, DIR_TRAILER_TO_FFFF), 0);
        place_frame(make_frame(1'b1, DIR_TRAILER_KEEP), 0);
      end
      for (int cut = 0; cut < 6; cut++) place_frame(make_frame(1'b1, DIR_TRUNCATED), 8);
    end
    for (int index = 0; index < FRAMES; index++) begin
      place_frame(make_frame(1'b1), rand_range(0, 3) == 0 ? rand_range(0, 6) : 0);
      if (index % (FRAMES / RESET_ROUNDS) == FRAMES / RESET_ROUNDS - 1) place_reset();
      if (index % (FRAMES / RUNT_BURSTS) == 0) begin
        int runts;
        runts = rand_range(1, 6);
        for (int runt = 0; runt < runts; runt++) begin
          place_runt(rand_range(1, 15), rand_range(0, 2) != 0, rand_range(0, 2) == 0 ? rand_range(
                     0, 3) : 0);
        end
      end
    end
    for (int index = 0; index < LATENCY + 4; index++) push_cycle(IDLE_WORD, IDLE_WORD, 1'b1);

    // drive and compare
    rst_n = 1'b0;
    i_word = IDLE_WORD;
    {i_layout_valid, i_corr_valid, i_corr_apply, i_ovr_valid, i_spoil} = '0;
    i_layout = '0;
    i_corr_addend = '0;
    i_ovr_value = '0;
    watchdog = 0;
    for (int cycle = 0; cycle < stim.size(); cycle++) begin
      @(negedge clk);
      watchdog++;
      if (watchdog > WATCHDOG) $fatal(1, "tb_edit: watchdog");
      if (cycle >= LATENCY + 1) begin
        int index;
        index = cycle - LATENCY;
        if (o_word !== expect_word[index]) begin
          errors++;
          $error("tb_edit: cycle %0d word %0d out %h/%h expected %h/%h", cycle, index, o_word.data,
                 o_word.ctrl, expect_word[index].data, expect_word[index].ctrl);
        end
        if (o_spoiled !== expect_spoiled[index] || o_no_trailer !== expect_no_trailer[index]
            || o_refused !== expect_refused[index]) begin
          errors++;
          $error("tb_edit: cycle %0d events spoiled %b no_trailer %b refused %b expected %b %b %b",
                 cycle, o_spoiled, o_no_trailer, o_refused, expect_spoiled[index],
                 expect_no_trailer[index], expect_refused[index]);
        end
        checks++;
      end
      if (errors > 20) $fatal(1, "tb_edit: too many mismatches");
      rst_n = reset_n[cycle];
      i_word = stim[cycle];
      i_layout_valid = requests[cycle].layout_valid;
      i_layout = requests[cycle].layout;
      i_corr_valid = requests[cycle].corr_valid;
      i_corr_addend = requests[cycle].corr_addend;
      i_corr_apply = requests[cycle].corr_apply;
      i_ovr_valid = requests[cycle].ovr_valid;
      i_ovr_value = requests[cycle].ovr_value;
      i_spoil = requests[cycle].spoil;
    end

    if (errors != 0) $fatal(1, "tb_edit: %0d mismatches", errors);
    for (int index = 0; index < COUNTS; index++) begin
      $display("tb_edit: %-40s %0d", reached_name[index], reached[index]);
      if (reached[index] == 0 && (IPV6 || !ipv6_case(index))) begin
        $fatal(1, "tb_edit: case not reached: %s", reached_name[index]);
      end
    end
    $display("tb_edit: %0d checks passed", checks);
    $finish;
  end

endmodule
