module tb_edit_wide;
  timeunit 1ns;
  timeprecision 10ps;
  import fz_pkg::*;

  localparam int LANES = WIDE_LANES;
  localparam int LATENCY = 12;
  localparam int SETS = 3;
  localparam realtime PERIOD = 2.56;
  localparam int FRAMES = 1600;
  localparam int RESET_ROUNDS = 16;
  localparam int RUNT_EVERY = 7;
  localparam int MIN_FRAMES = 48;
  localparam int WATCHDOG = 400000;
  localparam int NEVER = 1 << 30;

  localparam int ENC_RAW = 0;
  localparam int ENC_L2 = 1;
  localparam int ENC_IPV4 = 2;
  localparam int ENC_IPV6 = 3;
  localparam int CSUM_GOOD = 0;
  localparam int CSUM_ZERO = 1;
  localparam int CSUM_BAD = 2;

  localparam int DIR_NONE = 0;
  localparam int DIR_IPV4_ZERO = 1;
  localparam int DIR_IPV4_TO_FFFF = 2;
  localparam int DIR_IPV6_TO_FFFF = 3;
  localparam int DIR_TRAILER_TO_FFFF = 4;
  localparam int DIR_MIN_L2 = 5;
  localparam int DIR_TRAILER_KEEP = 6;
  localparam int DIR_TRUNCATED = 7;
  localparam int DIR_WRAP_FOLD = 8;
  localparam int DIR_NEGATIVE = 9;
  localparam int DIR_NO_LAYOUT = 10;
  localparam int DIR_PTP = 11;

  localparam int FORCE_NONE = 0;
  localparam int FORCE_IDLE = 1;
  localparam int FORCE_ERROR = 2;

  typedef logic [7:0] bytes_t[$];
  typedef bit flags_t[$];

  localparam fz_xgmii_wide_t IDLE_WORD = '{data: {8{XGMII_IDLE}}, ctrl: 8'hFF};
  localparam fz_xgmii_wide_t ERROR_WORD = '{data: {8{XGMII_ERROR}}, ctrl: 8'hFF};

  typedef struct {
    logic            layout_valid;
    fz_edit_layout_t layout;
    logic            corr_valid;
    fz_corr_t        corr_addend;
    logic            corr_apply;
    logic            ovr_valid;
    logic [79:0]     ovr_value;
    logic            spoil;
    logic            spoil_not_ready;
  } request_t;

  typedef struct {
    bytes_t          data;
    logic [31:0]     fcs;
    logic            terminated;
    fz_edit_layout_t layout;
    int              encap;
    int              tags;
    int              udp_off;
    int              udp_len;
    int              ptp_off;
    int              msg_len;
    int              csum_kind;
    logic            fcs_bad;
    logic            do_corr;
    logic            do_ovr;
    logic            do_spoil;
    logic            do_not_ready;
    logic            no_layout;
    logic            spoil_first;
    logic            late;
    int              error_at;
    fz_corr_t        addend;
    logic [79:0]     ovr_value;
  } frame_t;

  // stimulus and expectation: lanes in stream order, the rest per cycle
  logic     [7:0] in_byte           [$];
  logic           in_ctrl           [$];
  logic     [7:0] out_byte          [$];
  logic           out_ctrl          [$];
  request_t       requests          [$];
  logic           reset_n           [$];
  logic           expect_spoiled    [$];
  logic           expect_not_ready  [$];
  logic           expect_no_trailer [$];
  logic           expect_refused    [$];
  int             forced            [$];

  int             seed;
  int             errors;
  int             word_checks;
  int             event_checks;
  int             framing_checks;
  int             model_refusals;
  int             last_set;
  logic           skipping;
  logic           after_runt;

  logic           clk;
  logic           rst_n;
  fz_xgmii_wide_t          i_word;
  fz_xgmii_wide_t          o_word;
  logic           i_layout_valid;
  fz_edit_layout_t i_layout;
  logic           i_corr_valid;
  fz_corr_t       i_corr_addend;
  logic           i_corr_apply;
  logic           i_ovr_valid;
  logic    [79:0] i_ovr_value;
  logic           i_spoil;
  logic           i_spoil_not_ready;
  logic           o_no_trailer;
  logic           o_spoiled;
  logic           o_spoiled_not_ready;
  logic           o_refused;

  fz_edit #(
      .LANES   (LANES),
      .USE_IPV6(1'b1)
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
      .i_spoil_not_ready  (i_spoil_not_ready),
      .o_no_trailer       (o_no_trailer),
      .o_spoiled          (o_spoiled),
      .o_spoiled_not_ready(o_spoiled_not_ready),
      .o_refused          (o_refused)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // cycle watchdog
  int edges = 0;
  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > WATCHDOG) $fatal(1, "tb_edit_wide: watchdog at cycle %0d", edges);
  end

  // ethernet crc-32, reflected, least significant bit of each byte first
  function automatic logic [31:0] crc32(input bytes_t data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      crc = crc ^ 32'(data[index]);
      for (int step = 0; step < 8; step++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // ones' complement sum of big-endian words modulo 65535
  function automatic int unsigned ones_residue(input bytes_t data);
    int unsigned sum;
    sum = 0;
    for (int index = 0; index < data.size(); index += 2) begin
      sum += {data[index], index + 1 < data.size() ? data[index+1] : 8'h00};
      sum = (sum & 32'hFFFF) + (sum >> 16);
    end
    return sum % 65535;
  endfunction

  function automatic int rand_range(input int low, input int high);
    if (high < low) $fatal(1, "tb_edit_wide: empty range %0d to %0d", low, high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int min2(input int a, input int b);
    return a < b ? a : b;
  endfunction

  function automatic void put16(ref bytes_t data, input int offset, input logic [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  function automatic logic [15:0] get16(input bytes_t data, input int offset);
    return {data[offset], data[offset+1]};
  endfunction

  function automatic fz_corr_t get64(input bytes_t data, input int offset);
    fz_corr_t value;
    for (int index = 0; index < 8; index++) value[8*(7-index)+:8] = data[offset+index];
    return value;
  endfunction

  // pseudo-header and the udp bytes that the frame carries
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
    for (int index = 0; index < frame.udp_len && frame.udp_off + index < data.size(); index++) begin
      span.push_back(data[frame.udp_off+index]);
    end
    return span;
  endfunction

  // cases that the run must reach
  int    reached[string];
  string required[$];

  function automatic void reach(input string name, input int lane = -1);
    string key;
    key = lane < 0 ? name : $sformatf("%s, start in lane %0d", name, lane);
    if (reached.exists(key)) reached[key]++;
    else reached[key] = 1;
  endfunction

  function automatic void require(input string name, input logic per_lane = 1'b1);
    if (per_lane) begin
      required.push_back($sformatf("%s, start in lane 0", name));
      required.push_back($sformatf("%s, start in lane 4", name));
    end else begin
      required.push_back(name);
    end
  endfunction

  function automatic string encap_name(input int encap);
    return encap == ENC_L2 ? "ethernet" : encap == ENC_IPV4 ? "udp/ipv4" : encap == ENC_IPV6 ?
        "udp/ipv6" : "raw";
  endfunction

  function automatic void list_required();
    for (int encap = ENC_L2; encap <= ENC_IPV6; encap++) begin
      for (int tags = 0; tags <= 2; tags++) begin
        require($sformatf("%s with %0d tags edited", encap_name(encap), tags));
      end
    end
    require("correction added");
    require("correction with carry out of 64 bits");
    require("correction folded past 0xffff in the checksum");
    require("negative addend with carry");
    require("negative addend without carry");
    require("timestamp overwritten");
    require("ipv4 checksum updated");
    require("ipv4 zero checksum kept");
    require("ipv4 checksum computed zero sent as ffff");
    require("ipv4 checksum zeroed by an overwrite");
    require("ipv6 checksum updated");
    require("ipv6 checksum computed zero sent as ffff");
    require("ipv6 trailer adjusted");
    require("trailer at odd offset");
    require("trailer computed zero sent as ffff");
    require("zero trailer kept on a zero change");
    require("ipv6 overwrite without trailer");
    require("trailer added by a second layout");
    require("bad udp checksum edited");
    require("bad fcs edited");
    require("error character among fcs bytes");
    require("fcs spoiled");
    require("fcs spoiled for readiness");
    require("both spoils on one frame");
    require("requested field cut by the frame end");
    require("apply before addend");
    require("addend written twice");
    require("addend without apply");
    require("edit request without layout");
    require("frame cut by the next start edited");
    require("frame ended in the start word of the next");
    require("terminate and start in one word");
    require("frame refused a set");
    require("runt refused a set");
    require("runt spoiled in a set");
    require("runt ended by the next start");
    require("runt with error characters");
    require("frame edited right after a runt");
    require("start in the first cycle after reset");
    require("starts one cycle apart", 1'b0);
    require("minimum frames back to back edited, start in lane 4", 1'b0);
    require("minimum frames back to back edited, start in lane 0", 1'b0);
    require("reset cutting an open frame", 1'b0);
  endfunction

  function automatic frame_t make_frame(input logic allow_edits, input int directed, input int lane,
                                        input int fd_lane = -1);
    frame_t frame;
    int offset;
    int length;
    int pick;
    logic trailer;

    frame.data = {};
    frame.fcs = '0;
    frame.terminated = 1'b1;
    frame.layout = '0;
    frame.do_corr = 1'b0;
    frame.do_ovr = 1'b0;
    frame.do_spoil = 1'b0;
    frame.do_not_ready = 1'b0;
    frame.no_layout = 1'b0;
    frame.spoil_first = 1'b0;
    frame.late = 1'b0;
    frame.fcs_bad = 1'b0;
    frame.error_at = -1;
    frame.csum_kind = CSUM_GOOD;
    frame.udp_off = 0;
    frame.udp_len = 0;
    frame.ptp_off = 0;
    frame.msg_len = 0;
    frame.addend = '0;
    frame.ovr_value = '0;
    pick = rand_range(0, 9);
    frame.encap = pick < 2 ? ENC_RAW : pick < 4 ? ENC_L2 : pick < 7 ? ENC_IPV4 : ENC_IPV6;
    frame.tags = rand_range(0, 2);
    case (directed)
      DIR_IPV4_ZERO, DIR_IPV4_TO_FFFF, DIR_WRAP_FOLD: frame.encap = ENC_IPV4;
      DIR_IPV6_TO_FFFF, DIR_TRAILER_TO_FFFF, DIR_TRAILER_KEEP: frame.encap = ENC_IPV6;
      DIR_MIN_L2: begin
        frame.encap = ENC_L2;
        frame.tags  = lane == 4 ? rand_range(0, 1) : 0;
      end
      DIR_NEGATIVE, DIR_NO_LAYOUT, DIR_PTP, DIR_TRUNCATED: frame.encap = rand_range(ENC_L2, ENC_IPV6);
      default: ;
    endcase

    // addresses and tags, an s-tag outermost when there are two
    for (int index = 0; index < 12; index++) frame.data.push_back(8'($urandom));
    for (int tag = 0; tag < frame.tags; tag++) begin
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      if (frame.tags == 2 && tag == 0) frame.data[frame.data.size()-1] = 8'hA8;
      if (frame.tags == 2 && tag == 0) frame.data[frame.data.size()-2] = 8'h88;
      frame.data.push_back(8'($urandom));
      frame.data.push_back(8'($urandom));
    end
    offset = frame.data.size() + 2;
    frame.msg_len = rand_range(0, 3) == 0 ? rand_range(44, 61) : (rand_range(0, 1) ? 44 : 54);
    if (directed != DIR_NONE && directed != DIR_PTP && directed != DIR_TRUNCATED) frame.msg_len = 44;

    if (frame.encap == ENC_RAW) begin
      frame.data.push_back(8'h08);
      frame.data.push_back(8'h06);
      length = rand_range(0, 3) == 0 ? rand_range(46, 300) : 46;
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
      trailer = rand_range(0, 4) != 0 || directed == DIR_TRAILER_TO_FFFF || directed == DIR_TRAILER_KEEP;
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

    if (frame.encap != ENC_RAW) begin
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

      // an all-ones timestamp replaced by zeros leaves the sum as it was, and a zero trailer stays
      if (directed == DIR_TRAILER_KEEP) begin
        for (int index = 0; index < 10; index++) frame.data[frame.ptp_off+34+index] = 8'hFF;
        frame.data[frame.ptp_off+frame.msg_len]   = 8'h00;
        frame.data[frame.ptp_off+frame.msg_len+1] = 8'h00;
      end

      // no carry out of correctionField, so the checksum change is the addend itself
      if (directed == DIR_IPV4_TO_FFFF || directed == DIR_IPV6_TO_FFFF) frame.data[frame.ptp_off+8] = 8'h00;

      // a small correctionField, so that half of the negative addends borrow
      if (directed == DIR_NEGATIVE && rand_range(0, 1) == 0) begin
        for (int index = 0; index < 6; index++) frame.data[frame.ptp_off+8+index] = 8'h00;
      end

      // udp checksum as the sender put it
      if (frame.encap != ENC_L2) begin
        logic [15:0] csum;
        pick = rand_range(0, 9);
        frame.csum_kind = pick < 6 ? CSUM_GOOD : pick < 8 ? CSUM_BAD : CSUM_ZERO;
        if (frame.encap == ENC_IPV6 && frame.csum_kind == CSUM_ZERO) frame.csum_kind = CSUM_GOOD;
        if (directed == DIR_IPV4_ZERO) frame.csum_kind = CSUM_ZERO;
        if (directed != DIR_NONE && directed != DIR_IPV4_ZERO && directed != DIR_PTP
            && directed != DIR_TRUNCATED)
          frame.csum_kind = CSUM_GOOD;
        csum = ~16'(ones_residue(udp_span(frame, frame.data)));
        if (csum == 16'h0000) csum = 16'hFFFF;
        if (frame.csum_kind == CSUM_ZERO) csum = 16'h0000;
        if (frame.csum_kind == CSUM_BAD) csum = csum + 16'(rand_range(1, 100));
        put16(frame.data, frame.udp_off + 6, csum);
      end

      frame.layout.csum = frame.encap == ENC_IPV4 ? CSUM_IPV4 : frame.encap == ENC_IPV6 ? CSUM_IPV6 :
          CSUM_NONE;
      frame.layout.csum_off = EDIT_OFF_W'(frame.udp_off + 6);
      frame.layout.corr_off = EDIT_OFF_W'(frame.ptp_off + 8);
      frame.layout.ovr_off = EDIT_OFF_W'(frame.ptp_off + 34);
      if (allow_edits) begin
        frame.do_corr = rand_range(0, 9) < 6;
        frame.do_ovr  = rand_range(0, 9) < 4;
        frame.addend  = {$urandom, $urandom};
        if (rand_range(0, 3) == 0) frame.addend = fz_corr_t'(rand_range(0, 65535));
        if (rand_range(0, 7) == 0) frame.addend = -fz_corr_t'(rand_range(1, 65535));
        frame.ovr_value = {$urandom, $urandom, 16'($urandom)};
      end

      case (directed)
        DIR_IPV4_ZERO: begin
          frame.do_corr = 1'b1;
          frame.do_ovr  = 1'b0;
        end
        DIR_IPV4_TO_FFFF, DIR_IPV6_TO_FFFF: begin
          frame.do_corr = 1'b1;
          frame.do_ovr  = 1'b0;
          frame.addend  = fz_corr_t'(get16(frame.data, frame.udp_off + 6));
        end
        // the new last timestamp word makes the trailer's sum zero
        DIR_TRAILER_TO_FFFF: begin
          int trailer_at;
          logic [15:0] last_word;
          frame.do_corr = 1'b0;
          frame.do_ovr = 1'b1;
          trailer_at = frame.ptp_off + frame.msg_len;
          for (int index = 0; index < 10; index++) begin
            frame.ovr_value[8*(9-index)+:8] = frame.data[frame.ptp_off+34+index];
          end
          last_word = 16'((32'(frame.ovr_value[15:0]) + 32'(get16(frame.data, trailer_at))) % 65535);
          frame.ovr_value[15:0] = last_word;
        end
        DIR_MIN_L2: begin
          frame.do_corr = rand_range(0, 3) != 0;
          frame.do_ovr  = rand_range(0, 1);
          if (!frame.do_corr && !frame.do_ovr) frame.do_spoil = 1'b1;
        end
        // an add that wraps past 2^64 and whose checksum sum folds an end-around carry
        DIR_WRAP_FOLD: begin
          fz_corr_t    old_corr;
          logic [15:0] sent_csum;
          logic [18:0] sum;
          logic [16:0] fold;
          frame.do_corr = 1'b1;
          frame.do_ovr  = 1'b0;
          old_corr = get64(frame.data, frame.ptp_off + 8);
          sent_csum = get16(frame.data, frame.udp_off + 6);
          do begin
            frame.addend = {$urandom, $urandom};
            sum = 19'(~sent_csum) + 19'(frame.addend[63:48]) + 19'(frame.addend[47:32])
                + 19'(frame.addend[31:16]) + 19'(frame.addend[15:0]) + 19'(16'hFFFE);
            fold = 17'(sum[15:0]) + 17'(sum[18:16]);
          end while (65'(old_corr) + 65'(frame.addend) < 65'h1_0000_0000_0000_0000 || !fold[16]);
        end
        DIR_NEGATIVE: begin
          frame.do_corr = 1'b1;
          frame.addend  = -fz_corr_t'({$urandom % 32'h0001_0000, $urandom});
        end
        DIR_NO_LAYOUT: begin
          frame.do_corr   = 1'b1;
          frame.do_ovr    = rand_range(0, 1);
          frame.no_layout = 1'b1;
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
        DIR_PTP: begin
          if (!frame.do_corr && !frame.do_ovr) frame.do_corr = 1'b1;
        end
        default: ;
      endcase
    end
    if (allow_edits && directed != DIR_MIN_L2) begin
      frame.do_spoil = rand_range(0, 11) == 0;
      frame.do_not_ready = rand_range(0, 11) == 0;
    end

    // end the data inside or near the edited fields
    if (directed == DIR_TRUNCATED && frame.encap != ENC_RAW) begin
      int keep;
      keep = rand_range(frame.ptp_off + 4, frame.ptp_off + frame.msg_len + 6);
      if (keep < frame.data.size()) frame.data = frame.data[0:keep-1];
    end

    // padding that puts the terminate in the lane asked for
    if (fd_lane >= 0) begin
      while ((lane + 8 + frame.data.size() + 4) % LANES != fd_lane) frame.data.push_back(8'($urandom));
    end

    if (directed == DIR_NONE || directed == DIR_TRUNCATED || directed == DIR_PTP)
      frame.fcs_bad = rand_range(0, 14) == 0;
    frame.fcs = crc32(frame.data);
    if (frame.fcs_bad) frame.fcs = frame.fcs ^ (32'h1 << rand_range(0, 31));
    if ((directed == DIR_NONE || directed == DIR_PTP) && rand_range(0, 19) == 0) begin
      frame.error_at = frame.data.size() + rand_range(0, 3);
    end
    return frame;
  endfunction

  // a frame without terminate or fcs whose data end where the next start will come
  function automatic frame_t cut_frame(input frame_t frame, input int lane, input int next_lane);
    int low;
    int length;
    frame.terminated = 1'b0;
    frame.error_at = -1;
    low = frame.encap == ENC_RAW ? 8 : frame.ptp_off + 4;
    do length = rand_range(low, frame.data.size());
    while ((lane + 8 + length) % LANES != next_lane);
    frame.data = frame.data[0:length-1];
    return frame;
  endfunction

  // reference edit of a frame's data bytes and fcs, from the rules of the edit chapter
  function automatic void edit_frame(input frame_t frame, output bytes_t data, output logic [31:0] fcs,
                                     output logic no_trailer);
    int length;
    logic corr_done;
    logic ovr_done;
    logic trailer_in;
    logic csum_in;

    no_trailer = 1'b0;
    data = frame.data;
    length = data.size();
    fcs = frame.fcs;

    // a field that does not lie wholly inside the data bytes keeps its bytes
    corr_done = !frame.no_layout && frame.do_corr && frame.ptp_off + 16 <= length;
    ovr_done = !frame.no_layout && frame.do_ovr && frame.ptp_off + 44 <= length;
    trailer_in = frame.layout.trailer && frame.ptp_off + frame.msg_len + 2 <= length;
    csum_in = !frame.no_layout && frame.udp_off + 8 <= length;

    if (corr_done) begin
      fz_corr_t value;
      value = get64(data, frame.ptp_off + 8) + frame.addend;
      for (int index = 0; index < 8; index++) data[frame.ptp_off+8+index] = value[8*(7-index)+:8];
    end
    if (ovr_done) begin
      for (int index = 0; index < 10; index++) data[frame.ptp_off+34+index] = frame.ovr_value[8*(9-index)+:8];
    end

    if (frame.encap == ENC_IPV4 && csum_in) begin
      if (frame.do_ovr) begin
        put16(data, frame.udp_off + 6, 16'h0000);
      end else if (corr_done && get16(frame.data, frame.udp_off + 6) != 16'h0000) begin
        int unsigned sum_before;
        int unsigned sum_after;
        int unsigned need;
        sum_before = ones_residue(udp_span(frame, frame.data));
        put16(data, frame.udp_off + 6, 16'h0000);
        sum_after = ones_residue(udp_span(frame, data));
        need  = (sum_before + 65535 - sum_after) % 65535;
        put16(data, frame.udp_off + 6, need == 0 ? 16'hFFFF : 16'(need));
      end
    end else if (frame.encap == ENC_IPV6 && csum_in) begin
      int unsigned sum_before;
      int unsigned sum_after;
      int unsigned need;
      sum_before = ones_residue(udp_span(frame, frame.data));
      if (!frame.do_ovr) begin
        if (corr_done) begin
          put16(data, frame.udp_off + 6, 16'h0000);
          sum_after = ones_residue(udp_span(frame, data));
          need  = (sum_before + 65535 - sum_after) % 65535;
          put16(data, frame.udp_off + 6, need == 0 ? 16'hFFFF : 16'(need));
        end
      end else if (ovr_done && !frame.layout.trailer) begin
        no_trailer = 1'b1;
      end else if (ovr_done && trailer_in) begin
        int trailer_at;
        logic [15:0] old_trailer;
        logic [15:0] new_trailer;
        trailer_at  = frame.ptp_off + frame.msg_len;
        old_trailer = get16(frame.data, trailer_at);
        put16(data, trailer_at, 16'h0000);
        sum_after = ones_residue(udp_span(frame, data));
        need  = (sum_before + 65535 - sum_after) % 65535;
        if (trailer_at % 2 == 1) need = {16'h0, need[7:0], need[15:8]};
        if (need % 65535 == old_trailer % 65535) new_trailer = old_trailer;
        else new_trailer = need == 0 ? 16'hFFFF : 16'(need);
        put16(data, trailer_at, new_trailer);
      end
    end

    // fcs from scratch, keeping the error pattern of the arriving fcs
    if (frame.terminated) begin
      fcs = frame.fcs ^ crc32(data) ^ crc32(frame.data);
      if (frame.do_spoil || frame.do_not_ready) fcs = ~fcs;
    end
  endfunction

  // lanes of a frame from its start character to its terminate
  function automatic void frame_lanes(input frame_t frame, input bytes_t data, input logic [31:0] fcs,
                                      output bytes_t lanes, output flags_t ctrls);
    bytes_t all;
    lanes = {XGMII_START, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'hD5};
    ctrls = {1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
    all = data;
    if (frame.terminated) for (int index = 0; index < 4; index++) all.push_back(fcs[8*index+:8]);
    foreach (all[index]) begin
      lanes.push_back(index == frame.error_at ? XGMII_ERROR : all[index]);
      ctrls.push_back(index == frame.error_at);
    end
    if (frame.terminated) begin
      lanes.push_back(XGMII_TERM);
      ctrls.push_back(1'b1);
    end
  endfunction

  function automatic request_t no_request();
    request_t request;
    request = '{default: '0};
    return request;
  endfunction

  function automatic void grow(input int cycles);
    while (requests.size() < cycles) begin
      requests.push_back(no_request());
      reset_n.push_back(1'b1);
      expect_spoiled.push_back(1'b0);
      expect_not_ready.push_back(1'b0);
      expect_no_trailer.push_back(1'b0);
      expect_refused.push_back(1'b0);
      forced.push_back(FORCE_NONE);
    end
  endfunction

  // after reset every lane leaves as idle up to the first start, in lane 0 or lane 4
  function automatic void push_lane(input logic [7:0] value, input logic is_ctrl, input logic [7:0] out_value,
                                    input logic out_is_ctrl);
    if (skipping) begin
      if (is_ctrl && value == XGMII_START && in_byte.size() % 4 == 0) begin
        skipping = 1'b0;
      end else begin
        out_value   = XGMII_IDLE;
        out_is_ctrl = 1'b1;
      end
    end
    in_byte.push_back(value);
    in_ctrl.push_back(is_ctrl);
    out_byte.push_back(out_value);
    out_ctrl.push_back(out_is_ctrl);
    grow((in_byte.size() + LANES - 1) / LANES);
  endfunction

  function automatic void idle();
    push_lane(XGMII_IDLE, 1'b1, XGMII_IDLE, 1'b1);
  endfunction

  function automatic void align_to(input int lane);
    while (in_byte.size() % LANES != lane) idle();
  endfunction

  // request sets by the rule of the edit chapter, as the first cycle in which each is free
  int   set_free_from[SETS];
  int   open_set = -1;
  logic open_edited;

  function automatic void clear_sets();
    foreach (set_free_from[set]) set_free_from[set] = 0;
    open_set = -1;
  endfunction

  // a frame still open when the next start comes ends before it, in the start word for a lane-4 start
  function automatic int take_set(input int start, input logic shares_word);
    if (open_set >= 0) begin
      set_free_from[open_set] = open_edited ? (shares_word ? start : start - 1) + 11 : start;
      open_set = -1;
    end
    for (int set = 0; set < SETS; set++) begin
      if (set_free_from[set] <= start) begin
        set_free_from[set] = NEVER;
        last_set = set;
        return set;
      end
    end
    model_refusals++;
    last_set = -1;
    return -1;
  endfunction

  // an unedited frame gives its set back at the next start, which never comes before its last word
  function automatic void end_frame(input int set, input logic edited, input int last_word,
                                    input logic terminated);
    if (set < 0) return;
    if (terminated) begin
      set_free_from[set] = edited ? last_word + 11 : last_word;
    end else begin
      open_set = set;
      open_edited = edited;
    end
  endfunction

  // inverts the four lanes before a terminate where they carry data in the word of destination
  // address byte 0 or later, and gives the cycle of the pulse or -1
  function automatic int invert_fcs(input int start, input int fd_pos);
    for (int position = fd_pos - 4; position < fd_pos; position++) begin
      if (position >= 0 && position / LANES >= start + 1 && !out_ctrl[position]) begin
        out_byte[position] = ~out_byte[position];
      end
    end
    return fd_pos / LANES >= start + 2 ? (fd_pos - 4) / LANES : -1;
  endfunction

  function automatic int when_in(input int low, input int high, input logic late = 1'b0);
    if (late || rand_range(0, 3) == 0) return high;
    return rand_range(low, high);
  endfunction

  // which listed cases a frame with a set reaches, judged on the reference result
  function automatic void tally(input frame_t frame, input bytes_t edited, input logic no_trailer,
                                input int lane);
    logic touched;
    logic corr_done;
    logic ovr_done;
    int length;
    length = frame.data.size();
    corr_done = !frame.no_layout && frame.do_corr && frame.ptp_off + 16 <= length;
    ovr_done = !frame.no_layout && frame.do_ovr && frame.ptp_off + 44 <= length;
    touched = corr_done || ovr_done;
    if (frame.no_layout) reach("edit request without layout", lane);
    if (touched && frame.encap != ENC_RAW) begin
      reach($sformatf("%s with %0d tags edited", encap_name(frame.encap), frame.tags), lane);
    end
    if (corr_done) begin
      fz_corr_t old_corr;
      logic carry;
      old_corr = get64(frame.data, frame.ptp_off + 8);
      carry = (65'(old_corr) + 65'(frame.addend)) >> 64 != 0;
      reach("correction added", lane);
      if (!frame.addend[63] && carry) reach("correction with carry out of 64 bits", lane);
      if (frame.addend[63] && carry) reach("negative addend with carry", lane);
      if (frame.addend[63] && !carry) reach("negative addend without carry", lane);
      if (frame.encap == ENC_IPV4 && !frame.do_ovr && carry) begin
        logic [18:0] sum;
        logic [15:0] sent;
        sent = get16(frame.data, frame.udp_off + 6);
        sum = 19'(~sent) + 19'(frame.addend[63:48]) + 19'(frame.addend[47:32])
            + 19'(frame.addend[31:16]) + 19'(frame.addend[15:0]) + 19'(16'hFFFE);
        if (sent != 16'h0000 && 17'(sum[15:0]) + 17'(sum[18:16]) > 17'hFFFF)
          reach("correction folded past 0xffff in the checksum", lane);
      end
    end
    if (ovr_done) reach("timestamp overwritten", lane);
    if (frame.encap == ENC_IPV4 && !frame.no_layout && frame.udp_off + 8 <= length) begin
      logic [15:0] sent;
      logic [15:0] left;
      sent = get16(frame.data, frame.udp_off + 6);
      left = get16(edited, frame.udp_off + 6);
      if (frame.do_ovr) reach("ipv4 checksum zeroed by an overwrite", lane);
      else if (corr_done && sent == 16'h0000) reach("ipv4 zero checksum kept", lane);
      else if (corr_done) reach("ipv4 checksum updated", lane);
      if (!frame.do_ovr && corr_done && sent != 16'h0000 && left == 16'hFFFF)
        reach("ipv4 checksum computed zero sent as ffff", lane);
    end
    if (frame.encap == ENC_IPV6 && !frame.do_ovr && corr_done && frame.udp_off + 8 <= length) begin
      reach("ipv6 checksum updated", lane);
      if (get16(edited, frame.udp_off + 6) == 16'hFFFF) reach("ipv6 checksum computed zero sent as ffff", lane);
    end
    if (frame.encap == ENC_IPV6 && ovr_done && frame.layout.trailer
        && frame.ptp_off + frame.msg_len + 2 <= length) begin
      int trailer_at;
      trailer_at = frame.ptp_off + frame.msg_len;
      reach("ipv6 trailer adjusted", lane);
      if (trailer_at % 2 == 1) reach("trailer at odd offset", lane);
      if (get16(edited, trailer_at) == 16'hFFFF && get16(frame.data, trailer_at) != 16'hFFFF)
        reach("trailer computed zero sent as ffff", lane);
      if (get16(edited, trailer_at) == 16'h0000 && get16(frame.data, trailer_at) == 16'h0000)
        reach("zero trailer kept on a zero change", lane);
    end
    if (no_trailer) reach("ipv6 overwrite without trailer", lane);
    if (touched && frame.csum_kind == CSUM_BAD) reach("bad udp checksum edited", lane);
    if (touched && frame.fcs_bad && frame.terminated) reach("bad fcs edited", lane);
    if (touched && frame.error_at >= 0) reach("error character among fcs bytes", lane);
    if (frame.terminated && frame.do_spoil && !frame.do_not_ready) reach("fcs spoiled", lane);
    if (frame.terminated && frame.do_not_ready && !frame.do_spoil) reach("fcs spoiled for readiness", lane);
    if (frame.terminated && frame.do_not_ready && frame.do_spoil) reach("both spoils on one frame", lane);
    if (!frame.no_layout && ((frame.do_corr && !corr_done) || (frame.do_ovr && !ovr_done)))
      reach("requested field cut by the frame end", lane);
    if (!frame.terminated && touched) reach("frame cut by the next start edited", lane);
  endfunction

  // requests of a frame inside its deadlines and while it is the head frame
  function automatic void place_requests(input frame_t frame, input int start, input int lane,
                                         input int last);
    int n_c;
    int n_s;
    int n_o;
    int n_t;
    int n_f;
    int low_word;
    int latest;
    int when;
    int ovr_when;
    int addend_when;
    int apply_when;
    logic csum;
    logic trailer;

    n_c = (lane + 8 + frame.ptp_off + 8) / LANES;
    n_s = (lane + 8 + frame.udp_off + 6) / LANES;
    n_o = (lane + 8 + frame.ptp_off + 34) / LANES;
    n_t = (lane + 8 + frame.ptp_off + frame.msg_len) / LANES;
    n_f = (lane + 8 + frame.data.size()) / LANES;
    csum = frame.layout.csum != CSUM_NONE;
    trailer = frame.do_ovr && frame.layout.trailer;

    // layout, by n + 2 for the lowest field touched, the trailer perhaps added by a later write
    if ((frame.do_corr || frame.do_ovr) && !frame.no_layout) begin
      low_word = NEVER;
      if (frame.do_corr) low_word = min2(low_word, n_c);
      if (frame.do_ovr) low_word = min2(low_word, n_o);
      if (csum) low_word = min2(low_word, n_s);
      latest = min2(low_word + 2, last);
      when = rand_range(0, latest);
      if (trailer && when < min2(n_t + 2, last) && rand_range(0, 1) == 0) begin
        requests[start+when].layout_valid = 1'b1;
        requests[start+when].layout = frame.layout;
        requests[start+when].layout.trailer = 1'b0;
        when = rand_range(when + 1, min2(n_t + 2, last));
        reach("trailer added by a second layout", lane);
      end
      requests[start+when].layout_valid = 1'b1;
      requests[start+when].layout = frame.layout;
    end

    ovr_when = NEVER;
    if (frame.do_ovr) begin
      latest = n_o + 10;
      if (csum) latest = min2(latest, n_s + 10);
      if (frame.layout.trailer) latest = min2(latest, n_t + 4);
      ovr_when = when_in(0, min2(latest, last), frame.late);
      requests[start+ovr_when].ovr_valid = 1'b1;
      requests[start+ovr_when].ovr_value = frame.ovr_value;
    end

    // the addend may be late only once an overwrite has been requested
    if (frame.do_corr) begin
      latest = n_c + 8;
      if (trailer) latest = min2(latest, n_t + 4);
      addend_when = when_in(0, min2(latest, last), frame.late);
      if (csum && addend_when > n_s + 6 && addend_when < ovr_when) begin
        addend_when = when_in(0, min2(n_s + 6, last), frame.late);
      end
      // the value written first is overwritten, but its write keeps the same deadline
      if (addend_when > 0 && rand_range(0, 4) == 0) begin
        when = rand_range(0, addend_when - 1);
        if (csum && when > n_s + 6 && when < ovr_when) when = rand_range(0, min2(n_s + 6, addend_when - 1));
        requests[start+when].corr_valid = 1'b1;
        requests[start+when].corr_addend = {$urandom, $urandom};
        reach("addend written twice", lane);
      end
      requests[start+addend_when].corr_valid = 1'b1;
      requests[start+addend_when].corr_addend = frame.addend;

      latest = n_c + 10;
      if (csum) latest = min2(latest, n_s + 10);
      if (trailer) latest = min2(latest, n_t + 4);
      apply_when = when_in(0, min2(latest, last), frame.late);
      requests[start+apply_when].corr_apply = 1'b1;
      if (apply_when < addend_when) reach("apply before addend", lane);
    end

    if (frame.do_spoil) begin
      latest = frame.terminated ? min2(n_f + 10, last) : last;
      when = frame.spoil_first ? 0 : when_in(0, latest, frame.late);
      requests[start+when].spoil = 1'b1;
    end
    if (frame.do_not_ready) begin
      latest = frame.terminated ? min2(n_f + 10, last) : last;
      when = when_in(0, latest, frame.late);
      requests[start+when].spoil_not_ready = 1'b1;
    end

    // an addend alone is no edit request, though it keeps the addend's deadline
    if (!frame.do_corr && frame.do_ovr && !frame.no_layout && rand_range(0, 4) == 0) begin
      latest = n_c + 8;
      if (csum) latest = min2(latest, n_s + 6);
      if (trailer) latest = min2(latest, n_t + 4);
      when = rand_range(0, min2(latest, last));
      requests[start+when].corr_valid = 1'b1;
      requests[start+when].corr_addend = {$urandom, $urandom};
      reach("addend without apply", lane);
    end
  endfunction

  // place a frame at the stream's end, then the gap up to the next start in lane 0 or 4; a frame
  // without terminate is followed at once by the next start
  function automatic void place_frame(input frame_t frame, input int gap);
    bytes_t in_lanes;
    bytes_t out_lanes;
    flags_t in_ctrls;
    flags_t out_ctrls;
    bytes_t edited;
    logic [31:0] fcs_out;
    logic no_trailer;
    int start_pos;
    int start;
    int lane;
    int set;
    int fd_pos;
    int next_start;
    int pulse;
    logic edits;

    start_pos = in_byte.size();
    if (start_pos % 4 != 0) $fatal(1, "tb_edit_wide: start placed in lane %0d", start_pos % LANES);
    lane  = start_pos % LANES;
    start = start_pos / LANES;
    set   = take_set(start, lane == 4);
    edits = frame.do_corr || frame.do_ovr || frame.do_spoil || frame.do_not_ready;
    no_trailer = 1'b0;
    frame_lanes(frame, frame.data, frame.fcs, in_lanes, in_ctrls);
    if (set >= 0) begin
      edit_frame(frame, edited, fcs_out, no_trailer);
      frame_lanes(frame, edited, fcs_out, out_lanes, out_ctrls);
      tally(frame, edited, no_trailer, lane);
      if (edits && after_runt) reach("frame edited right after a runt", lane);
    end else begin
      out_lanes = in_lanes;
      out_ctrls = in_ctrls;
    end
    after_runt = 1'b0;
    foreach (in_lanes[index]) push_lane(in_lanes[index], in_ctrls[index], out_lanes[index], out_ctrls[index]);

    fd_pos = -1;
    if (frame.terminated) begin
      fd_pos = in_byte.size() - 1;
      while (in_byte.size() < fd_pos + gap || in_byte.size() % 4 != 0) idle();
      if (fd_pos % LANES < 4 && in_byte.size() == fd_pos / LANES * LANES + 4)
        reach("terminate and start in one word", lane);
    end else if (in_byte.size() % LANES == 4) begin
      reach("frame ended in the start word of the next", lane);
    end
    next_start = in_byte.size() / LANES;
    if (next_start <= start) $fatal(1, "tb_edit_wide: two starts in word %0d", start);

    // expected pulses
    if (set >= 0 && frame.terminated && (frame.do_spoil || frame.do_not_ready)) begin
      pulse = fd_pos / LANES >= start + 2 ? (fd_pos - 4) / LANES : -1;
      if (pulse >= 0 && frame.do_not_ready) expect_not_ready[pulse] = 1'b1;
      if (pulse >= 0 && !frame.do_not_ready) expect_spoiled[pulse] = 1'b1;
    end
    if (set >= 0 && no_trailer) expect_no_trailer[(start_pos + 8 + frame.ptp_off + 34) / LANES] = 1'b1;
    if (set < 0 && edits && frame.terminated) begin
      pulse = invert_fcs(start, fd_pos);
      if (pulse >= 0) expect_refused[pulse] = 1'b1;
      reach("frame refused a set", lane);
    end

    if ($test$plusargs("verbose")) begin
      $display("frame at %0d lane %0d set %0d: encap %0d tags %0d msg %0d csum %0d corr %0b ovr %0b spoil %0b/%0b fcs_bad %0b trailer %0b cut %0b bytes %0d",
               start, lane, set, frame.encap, frame.tags, frame.msg_len, frame.csum_kind, frame.do_corr,
               frame.do_ovr, frame.do_spoil, frame.do_not_ready, frame.fcs_bad, frame.layout.trailer,
               !frame.terminated, frame.data.size());
    end
    place_requests(frame, start, lane, next_start - 1 - start);
    end_frame(set, edits, frame.terminated ? fd_pos / LANES : 0, frame.terminated);
  endfunction

  // a runt of a few octets from its start character, with or without terminate, perhaps with an
  // error character, a spoil request or a layout alone; with next_pos below zero the gap is random
  function automatic void place_runt(input int octets, input logic terminated, input logic spoil,
                                     input int next_pos = -1);
    int start_pos;
    int start;
    int lane;
    int set;
    int fd_pos;
    int next_start;
    int last;
    int latest;
    int when;
    int pulse;
    int kind;
    logic [7:0] value;
    logic is_ctrl;
    int error_lane;

    start_pos = in_byte.size();
    lane = start_pos % LANES;
    start = start_pos / LANES;
    set = take_set(start, lane == 4);
    after_runt = 1'b1;
    error_lane = octets > 1 && rand_range(0, 2) == 0 ? rand_range(1, octets - 1) : -1;
    if (error_lane >= 0) reach("runt with error characters", lane);
    for (int index = 0; index < octets; index++) begin
      value = index == 0 ? XGMII_START : index < 7 ? 8'h55 : index == 7 ? 8'hD5 : 8'($urandom);
      is_ctrl = index == 0;
      if (index == error_lane) begin
        value   = XGMII_ERROR;
        is_ctrl = 1'b1;
      end
      push_lane(value, is_ctrl, value, is_ctrl);
    end
    fd_pos = -1;
    if (terminated) begin
      fd_pos = in_byte.size();
      push_lane(XGMII_TERM, 1'b1, XGMII_TERM, 1'b1);
    end else begin
      reach("runt ended by the next start", lane);
    end

    // up to the next start, which is never in the start word
    if (next_pos >= 0) begin
      while (in_byte.size() < next_pos) idle();
    end else if (terminated && fd_pos % LANES < 4 && fd_pos / LANES > start && rand_range(0, 3) == 0) begin
      while (in_byte.size() % LANES != 4) idle();
    end else begin
      int gap;
      gap = terminated ? rand_range(1, 12) : 8 * rand_range(0, 2);
      while (in_byte.size() < start_pos + octets + gap || in_byte.size() % 4 != 0) idle();
    end
    while (in_byte.size() < (start + 1) * LANES) idle();
    if (in_byte.size() % 4 != 0 || (next_pos >= 0 && in_byte.size() != next_pos))
      $fatal(1, "tb_edit_wide: runt at %0d does not end at its next start", start);
    next_start = in_byte.size() / LANES;
    last = next_start - 1 - start;
    if (next_start == start + 1) reach("starts one cycle apart");

    // spoil request, one of the two kinds or both
    if (spoil) begin
      kind = rand_range(0, 3);
      latest = terminated ? min2(last, (fd_pos - 4) / LANES - start + 10) : last;
      if (latest < 0) latest = 0;
      if (kind != 1) requests[start+rand_range(0, latest)].spoil = 1'b1;
      if (kind >= 1) requests[start+rand_range(0, latest)].spoil_not_ready = 1'b1;
      if (terminated) begin
        pulse = invert_fcs(start, fd_pos);
        if (pulse >= 0 && set < 0) expect_refused[pulse] = 1'b1;
        if (pulse >= 0 && set >= 0 && kind >= 1) expect_not_ready[pulse] = 1'b1;
        if (pulse >= 0 && set >= 0 && kind == 0) expect_spoiled[pulse] = 1'b1;
      end
      if (set >= 0) reach("runt spoiled in a set", lane);
      else reach("runt refused a set", lane);
    end

    // a layout alone edits nothing, and neither does an addend given with it, whose deadline
    // is at least seven cycles after the layout since its fields lie past that cycle
    if (rand_range(0, 3) == 0) begin
      when = rand_range(0, last);
      requests[start+when].layout_valid = 1'b1;
      requests[start+when].layout = '{
          csum: CSUM_IPV4,
          csum_off: 11'(8 * when + 2 * rand_range(0, 20)),
          corr_off: 11'(8 * when + 2 * rand_range(0, 20)),
          ovr_off: 11'(8 * when + 2 * rand_range(0, 20)),
          trailer: 1'b0,
          trailer_off: '0
      };
      if (rand_range(0, 2) == 0) begin
        when = rand_range(when, min2(when + 7, last));
        requests[start+when].corr_valid = 1'b1;
        requests[start+when].corr_addend = {$urandom, $urandom};
      end
    end
    if ($test$plusargs("verbose")) begin
      $display("runt at %0d lane %0d set %0d: octets %0d terminate %0d next start %0d spoil %0b", start, lane,
               set, octets, fd_pos, next_start, spoil);
    end
    end_frame(set, spoil, terminated ? fd_pos / LANES : 0, terminated);
  endfunction

  function automatic void place_burst();
    int runts;
    runts = rand_range(1, 6);
    for (int runt = 0; runt < runts; runt++) begin
      place_runt(rand_range(1, 15 * LANES - 1 - in_byte.size() % LANES), rand_range(0, 2) != 0,
                 rand_range(0, 1) == 0);
    end
  endfunction

  // expected output word of a cycle, as the comparison takes it
  function automatic fz_xgmii_wide_t expected_word(input int cycle);
    fz_xgmii_wide_t word;
    if (cycle < 0) return IDLE_WORD;
    if (forced[cycle] == FORCE_IDLE) return IDLE_WORD;
    if (forced[cycle] == FORCE_ERROR) return ERROR_WORD;
    for (int lane = 0; lane < LANES; lane++) begin
      int position;
      position = cycle * LANES + lane;
      word.data[8*lane+:8] = position < out_byte.size() ? out_byte[position] : XGMII_IDLE;
      word.ctrl[lane] = position < out_byte.size() ? out_ctrl[position] : 1'b1;
    end
    return word;
  endfunction

  function automatic fz_xgmii_wide_t input_word(input int cycle);
    fz_xgmii_wide_t word;
    for (int lane = 0; lane < LANES; lane++) begin
      int position;
      position = cycle * LANES + lane;
      word.data[8*lane+:8] = position < in_byte.size() ? in_byte[position] : XGMII_IDLE;
      word.ctrl[lane] = position < in_byte.size() ? in_ctrl[position] : 1'b1;
    end
    return word;
  endfunction

  // whether the output is inside a frame after the word of a cycle; a reset clears it
  function automatic logic output_open(input int upto);
    logic open;
    open = 1'b0;
    for (int cycle = 0; cycle <= upto; cycle++) begin
      fz_xgmii_wide_t word;
      if (forced[cycle] != FORCE_NONE) begin
        open = 1'b0;
        continue;
      end
      word = expected_word(cycle);
      for (int lane = 0; lane < LANES; lane++) begin
        if (word.ctrl[lane] && word.data[8*lane+:8] == XGMII_START) open = 1'b1;
        if (word.ctrl[lane] && word.data[8*lane+:8] == XGMII_TERM) open = 1'b0;
      end
    end
    return open;
  endfunction

  // reset in the middle of traffic: a frame runs into it, and after it either a frame starts in
  // the first cycle or one is already in progress
  function automatic void place_reset(input logic start_next, input int next_lane, input logic cut_open);
    frame_t frame;
    bytes_t lanes;
    flags_t ctrls;
    int first;
    int length;
    int start;
    int cut;
    int words;
    logic open;

    // no idle may come between a frame cut by the next start and that start
    frame = make_frame(1'b0, DIR_NONE, in_byte.size() % LANES);
    start = in_byte.size() / LANES;
    void'(take_set(start, in_byte.size() % LANES == 4));
    frame_lanes(frame, frame.data, frame.fcs, lanes, ctrls);
    words = (in_byte.size() % LANES + lanes.size() + LANES - 1) / LANES;
    cut = cut_open ? rand_range(13, words + 10) : rand_range(1, words + LATENCY);
    for (int index = 0; in_byte.size() < (start + cut) * LANES; index++) begin
      if (index < lanes.size()) push_lane(lanes[index], ctrls[index], lanes[index], ctrls[index]);
      else idle();
    end

    first  = in_byte.size() / LANES;
    length = rand_range(1, 4);
    for (int cycle = 0; cycle < length; cycle++) begin
      logic garbage;
      garbage = rand_range(0, 3) == 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (garbage) push_lane(8'($urandom), 1'($urandom), XGMII_IDLE, 1'b1);
        else idle();
      end
      reset_n[first+cycle] = 1'b0;
    end
    if (first < LATENCY + 1) $fatal(1, "tb_edit_wide: reset placed too early");

    // the line is lost, and the first reset cycle shows an error column if a frame was open
    open = output_open(first - LATENCY);
    for (int cycle = first - LATENCY + 1; cycle < first + length; cycle++) begin
      forced[cycle] = FORCE_IDLE;
      expect_spoiled[cycle] = 1'b0;
      expect_not_ready[cycle] = 1'b0;
      expect_no_trailer[cycle] = 1'b0;
      expect_refused[cycle] = 1'b0;
    end
    if (open) begin
      forced[first-LATENCY+1] = FORCE_ERROR;
      reach("reset cutting an open frame");
    end
    clear_sets();
    skipping = 1'b1;
    after_runt = 1'b0;

    if (start_next) begin
      // lanes 0 to 3 of a lane-4 start word carry the end of a frame, and leave as idle
      if (next_lane == 4) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (lane == 2) push_lane(XGMII_TERM, 1'b1, XGMII_TERM, 1'b1);
          else if (lane > 2) idle();
          else begin
            logic [7:0] value;
            value = 8'($urandom);
            push_lane(value, 1'b0, value, 1'b0);
          end
        end
      end
      frame = make_frame(1'b1, DIR_PTP, next_lane);
      place_frame(frame, rand_range(5, 12));
      reach("start in the first cycle after reset", next_lane);
    end else begin
      // a frame in progress, then perhaps an error column or a sequence ordered set in the gap
      frame = make_frame(1'b0, DIR_NONE, 0);
      frame_lanes(frame, frame.data, frame.fcs, lanes, ctrls);
      cut = LANES * rand_range(1, (lanes.size() - 1) / LANES);
      for (int index = cut; index < lanes.size(); index++) begin
        push_lane(lanes[index], ctrls[index], lanes[index], ctrls[index]);
      end
      align_to(0);
      if (rand_range(0, 1) == 0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (rand_range(0, 1) == 0) push_lane(XGMII_ERROR, 1'b1, XGMII_ERROR, 1'b1);
          else if (lane == 0 || lane == 4) push_lane(XGMII_SEQ, 1'b1, XGMII_SEQ, 1'b1);
          else begin
            logic [7:0] value;
            value = 8'($urandom);
            push_lane(value, 1'b0, value, 1'b0);
          end
        end
      end
      for (int index = rand_range(0, 16); index > 0; index--) idle();
      while (in_byte.size() % 4 != 0) idle();
    end
  endfunction

  // two runts start behind a frame with an edit that shares its last word with the first, so
  // that all three sets are held when the frame after them starts
  function automatic void place_refusal(input int frame_lane, input logic runt);
    frame_t frame;
    int first;
    int fd_lane;
    int sum_before;

    align_to(0);
    fd_lane = rand_range(0, 3);
    frame = make_frame(1'b1, DIR_PTP, 0, fd_lane);
    frame.do_spoil = rand_range(0, 1);
    frame.late = 1'b1;
    place_frame(frame, 4 - fd_lane);
    first = in_byte.size() / LANES;
    if (in_byte.size() % LANES != 4) $fatal(1, "tb_edit_wide: refusal pattern misplaced");
    place_runt(rand_range(12, 28), 1'b1, 1'b1, (first + 5) * LANES);
    place_runt(rand_range(12, 28), rand_range(0, 1), 1'b1, frame_lane == 0 ? (first + 10) * LANES :
               (first + 9) * LANES + 4);
    sum_before = model_refusals;
    if (runt) begin
      place_runt(rand_range(20, 60), 1'b1, 1'b1);
    end else begin
      frame = make_frame(1'b1, DIR_PTP, frame_lane);
      place_frame(frame, rand_range(5, 12));
    end
    if (model_refusals != sum_before + 1) $fatal(1, "tb_edit_wide: refusal pattern gave the frame a set");
  endfunction

  // a frame whose terminate is in lanes 0 to 3 of the word in which the next frame starts in lane 4
  function automatic void place_shared_word(input int lane);
    frame_t frame;
    int fd_lane;
    align_to(lane);
    fd_lane = rand_range(0, 3);
    frame = make_frame(1'b1, DIR_PTP, lane, fd_lane);
    frame.late = 1'b1;
    place_frame(frame, 4 - fd_lane);
    frame = make_frame(1'b1, DIR_PTP, 4);
    frame.do_spoil = 1'b1;
    frame.spoil_first = 1'b1;
    place_frame(frame, rand_range(5, 12));
  endfunction

  // a frame with edits cut by the start of the next, in the next word or in lane 4 of its last
  function automatic void place_cut(input int lane, input int next_lane);
    frame_t frame;
    align_to(lane);
    frame = cut_frame(make_frame(1'b1, DIR_PTP, lane), lane, next_lane);
    place_frame(frame, 0);
    place_frame(make_frame(1'b1, DIR_PTP, next_lane), rand_range(5, 12));
  endfunction

  task automatic check_cycle(input int cycle);
    int index;
    fz_xgmii_wide_t expected;
    fz_xgmii_wide_t taken;
    index = cycle - LATENCY;
    expected = expected_word(index);
    if (o_word !== expected) begin
      errors++;
      $error("tb_edit_wide: cycle %0d word %0d out %h/%h expected %h/%h", cycle, index, o_word.data,
             o_word.ctrl, expected.data, expected.ctrl);
    end
    word_checks++;
    if (index >= 0) begin
      if (o_spoiled !== expect_spoiled[index] || o_spoiled_not_ready !== expect_not_ready[index]
          || o_no_trailer !== expect_no_trailer[index] || o_refused !== expect_refused[index]) begin
        errors++;
        $error("tb_edit_wide: cycle %0d word %0d spoiled %b not_ready %b no_trailer %b refused %b expected %b %b %b %b",
               cycle, index, o_spoiled, o_spoiled_not_ready, o_no_trailer, o_refused, expect_spoiled[index],
               expect_not_ready[index], expect_no_trailer[index], expect_refused[index]);
      end
    end else if ({o_spoiled, o_spoiled_not_ready, o_no_trailer, o_refused} !== 4'b0000) begin
      errors++;
      $error("tb_edit_wide: cycle %0d event pulse out of reset", cycle);
    end
    event_checks++;

    // control lanes and their characters are those of the word taken 12 cycles earlier
    if (index >= 0 && forced[index] == FORCE_NONE) begin
      logic kept;
      taken = input_word(index);
      kept  = taken.ctrl == expected.ctrl;
      for (int lane = 0; lane < LANES; lane++) begin
        if (taken.ctrl[lane] && expected.data[8*lane+:8] != taken.data[8*lane+:8]) kept = 1'b0;
      end
      if (kept) begin
        logic same;
        same = o_word.ctrl === taken.ctrl;
        for (int lane = 0; lane < LANES; lane++) begin
          if (taken.ctrl[lane] && o_word.data[8*lane+:8] !== taken.data[8*lane+:8]) same = 1'b0;
        end
        if (!same) begin
          errors++;
          $error("tb_edit_wide: cycle %0d word %0d framing %h/%h taken %h/%h", cycle, index, o_word.data,
                 o_word.ctrl, taken.data, taken.ctrl);
        end
        framing_checks++;
      end
    end
  endtask

  initial begin
    int cycles;
    int sum_before;
    logic [7:0] check_string[$];
    realtime edge_time;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    word_checks = 0;
    event_checks = 0;
    framing_checks = 0;
    model_refusals = 0;
    skipping = 1'b0;
    after_runt = 1'b0;
    clear_sets();
    list_required();

    // model self-checks against the standard check values
    check_string = {8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    if (crc32(check_string) != 32'hCBF4_3926) $fatal(1, "tb_edit_wide: model crc32 wrong");
    check_string = {8'hFF, 8'hFF, 8'h00, 8'h01};
    if (ones_residue(check_string) != 1) $fatal(1, "tb_edit_wide: model ones' complement sum wrong");

    // reset from random state, then the directed cases at both start lanes
    for (int cycle = 0; cycle < 4; cycle++) begin
      for (int lane = 0; lane < LANES; lane++) idle();
      reset_n[cycle] = 1'b0;
    end
    for (int index = 0; index < 16 * LANES; index++) idle();

    // back-to-back minimum frames ten words apart, every one edited
    sum_before = model_refusals;
    align_to(4);
    for (int index = 0; index < MIN_FRAMES; index++) begin
      place_frame(make_frame(1'b1, DIR_MIN_L2, 4, 7), 5);
      reach("minimum frames back to back edited, start in lane 4");
    end
    align_to(0);
    for (int index = 0; index < MIN_FRAMES / 2; index++) begin
      place_frame(make_frame(1'b1, DIR_MIN_L2, 0, 0), 8);
      reach("minimum frames back to back edited, start in lane 0");
    end
    if (model_refusals != sum_before) $fatal(1, "tb_edit_wide: model refused a minimum frame");

    for (int round = 0; round < 4; round++) begin
      for (int lane = 0; lane <= 4; lane += 4) begin
        align_to(lane);
        place_frame(make_frame(1'b1, DIR_IPV4_ZERO, lane), 5);
        align_to(lane);
        place_frame(make_frame(1'b1, DIR_IPV4_TO_FFFF, lane), 5);
        align_to(lane);
        place_frame(make_frame(1'b1, DIR_IPV6_TO_FFFF, lane), 5);
        align_to(lane);
        place_frame(make_frame(1'b1, DIR_TRAILER_TO_FFFF, lane), 5);
        align_to(lane);
        place_frame(make_frame(1'b1, DIR_TRAILER_KEEP, lane), 5);
        for (int index = 0; index < 4; index++) begin
          align_to(lane);
          place_frame(make_frame(1'b1, DIR_WRAP_FOLD, lane), 5);
          align_to(lane);
          place_frame(make_frame(1'b1, DIR_NEGATIVE, lane), 5);
        end
        align_to(lane);
        place_frame(make_frame(1'b1, DIR_NO_LAYOUT, lane), 5);
        for (int index = 0; index < 6; index++) begin
          align_to(lane);
          place_frame(make_frame(1'b1, DIR_TRUNCATED, lane), 5);
        end
        for (int tags = 0; tags <= 2; tags++) begin
          for (int encap = ENC_L2; encap <= ENC_IPV6; encap++) begin
            frame_t frame;
            align_to(lane);
            do frame = make_frame(1'b1, DIR_PTP, lane);
            while (frame.encap != encap || frame.tags != tags);
            place_frame(frame, 5);
          end
        end
        place_shared_word(lane);
        place_cut(lane, 0);
        place_cut(lane, 4);
        place_refusal(lane, 1'b0);
        place_refusal(lane, 1'b1);
        place_reset(1'b1, lane, 1'b0);
      end
    end
    place_reset(1'b0, 0, 1'b1);

    // random traffic with runt bursts and resets
    for (int index = 0; index < FRAMES; index++) begin
      frame_t frame;
      int lane;
      int pick;
      int gap;
      lane = in_byte.size() % LANES;
      pick = rand_range(0, 19);
      gap = pick < 14 ? rand_range(5, 12) : pick < 18 ? rand_range(13, 40) : rand_range(1, 4);
      frame = make_frame(1'b1, DIR_NONE, lane, pick == 19 ? rand_range(0, 3) : -1);
      if (rand_range(0, 9) == 0) begin
        frame = cut_frame(frame, lane, rand_range(0, 1) * 4);
      end
      place_frame(frame, gap);
      if (index % (FRAMES / RESET_ROUNDS) == FRAMES / RESET_ROUNDS - 1) begin
        place_reset(rand_range(0, 1), rand_range(0, 1) * 4, 1'b0);
      end
      if (index % RUNT_EVERY == 0) place_burst();
    end
    place_frame(make_frame(1'b1, DIR_PTP, in_byte.size() % LANES), 12);
    align_to(0);
    for (int index = 0; index < (LATENCY + 4) * LANES; index++) idle();
    cycles = in_byte.size() / LANES;
    if (cycles + 16 > WATCHDOG) $fatal(1, "tb_edit_wide: stimulus of %0d cycles exceeds the watchdog", cycles);

    // drive and compare
    rst_n = 1'b0;
    i_word = IDLE_WORD;
    {i_layout_valid, i_corr_valid, i_corr_apply, i_ovr_valid, i_spoil, i_spoil_not_ready} = '0;
    i_layout = '0;
    i_corr_addend = '0;
    i_ovr_value = '0;
    @(posedge clk);
    edge_time = $realtime;
    @(posedge clk);
    if ($realtime - edge_time < PERIOD - 0.001 || $realtime - edge_time > PERIOD + 0.001) begin
      $fatal(1, "tb_edit_wide: clock period %0t", $realtime - edge_time);
    end
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      // the first reset edge may load an error column from the random start state
      if (cycle >= 2) check_cycle(cycle);
      if (errors > 20) $fatal(1, "tb_edit_wide: too many mismatches");
      rst_n = reset_n[cycle];
      i_word = input_word(cycle);
      i_layout_valid = requests[cycle].layout_valid;
      i_layout = requests[cycle].layout;
      i_corr_valid = requests[cycle].corr_valid;
      i_corr_addend = requests[cycle].corr_addend;
      i_corr_apply = requests[cycle].corr_apply;
      i_ovr_valid = requests[cycle].ovr_valid;
      i_ovr_value = requests[cycle].ovr_value;
      i_spoil = requests[cycle].spoil;
      i_spoil_not_ready = requests[cycle].spoil_not_ready;
    end

    if (errors != 0) $fatal(1, "tb_edit_wide: %0d mismatches", errors);
    foreach (reached[name]) $display("tb_edit_wide: reached %0d times: %s", reached[name], name);
    foreach (required[index]) begin
      if (!reached.exists(required[index])) $fatal(1, "tb_edit_wide: case not reached: %s", required[index]);
    end
    $display("tb_edit_wide: %0d cycles, %0d words, %0d event and %0d framing comparisons, %0d refusals predicted",
             cycles, word_checks, event_checks, framing_checks, model_refusals);
    $display("tb_edit_wide: %0d checks passed", word_checks + event_checks + framing_checks);
    $finish;
  end

endmodule
