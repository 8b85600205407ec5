module fz_msg_gen
  import fz_pkg::*;
  import fz_cpu_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter bit USE_IPV6  = 1'b1
) (
    input logic    i_clk,
    input logic    i_rst_n,
    // only the templates, the clock identity and the domain table are read
    /* verilator lint_off UNUSEDSIGNAL */
    input fz_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // descriptors
    input  logic         i_sync_valid,
    output logic         o_sync_ready,
    input  fz_gen_desc_t i_sync,
    input  logic         i_follow_up_valid,
    output logic         o_follow_up_ready,
    input  fz_gen_desc_t i_follow_up,
    input  logic         i_delay_req_valid,
    output logic         o_delay_req_ready,
    input  fz_gen_desc_t i_delay_req,
    input  logic         i_delay_resp_valid,
    output logic         o_delay_resp_ready,
    input  fz_gen_desc_t i_delay_resp,
    input  logic         i_pdelay_req_valid,
    output logic         o_pdelay_req_ready,
    input  fz_gen_desc_t i_pdelay_req,
    input  logic         i_pdelay_resp_valid,
    output logic         o_pdelay_resp_ready,
    input  fz_gen_desc_t i_pdelay_resp,
    input  logic         i_pdelay_resp_fu_valid,
    output logic         o_pdelay_resp_fu_ready,
    input  fz_gen_desc_t i_pdelay_resp_fu,

    // software transmit buffer
    input  logic            i_swtx_write,
    input  logic     [ 7:0] i_swtx_addr,
    input  logic     [31:0] i_swtx_data,
    input  logic            i_swtx_send_valid,
    output logic            o_swtx_send_ready,
    input  logic            i_swtx_send_buffer,
    input  logic     [ 9:0] i_swtx_send_length,
    input  fz_port_t        i_swtx_send_port,
    output logic     [ 1:0] o_swtx_busy,

    output logic o_follow_up_sent,

    // cpu stream out
    output logic        o_cpu_out_tvalid,
    input  logic        i_cpu_out_tready,
    output logic [63:0] o_cpu_out_tdata,
    output logic [ 7:0] o_cpu_out_tkeep,
    output logic        o_cpu_out_tlast,
    output logic [ 3:0] o_cpu_out_tuser
);

  localparam int NUM_SOURCES = 7;
  localparam int SRC_W = 3;
  localparam int OUT_DEPTH = 4;
  localparam int SW_LEN_W = 10;
  localparam int FAIR_W = $clog2(SW_FAIR_FRAMES + 1);

  typedef enum logic [SRC_W-1:0] {
    SRC_FOLLOW_UP      = 3'd0,
    SRC_PDELAY_RESP_FU = 3'd1,
    SRC_DELAY_RESP     = 3'd2,
    SRC_PDELAY_RESP    = 3'd3,
    SRC_SYNC           = 3'd4,
    SRC_DELAY_REQ      = 3'd5,
    SRC_PDELAY_REQ     = 3'd6
  } source_e;

  typedef struct packed {
    logic                buffer;
    logic [SW_LEN_W-1:0] length;
    fz_port_t            port;
  } sw_request_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic [3:0]  user;
    logic        follow_up_last;
  } beat_t;

  // software send requests
  logic              request_in_valid;
  logic              request_in_ready;
  logic              request_length_ok;
  logic              request_valid;
  logic              request_pop;
  sw_request_t       request;
  sw_request_t       request_in;
  logic        [1:0] busy_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [1:0] request_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign request_length_ok = (i_swtx_send_length != '0)
      && (i_swtx_send_length <= SW_LEN_W'(SWTX_BYTES));
  assign request_in = '{
          buffer: i_swtx_send_buffer,
          length: i_swtx_send_length,
          port: i_swtx_send_port
      };
  assign request_in_valid = i_swtx_send_valid && request_length_ok;
  assign o_swtx_send_ready = request_in_ready;
  assign o_swtx_busy = busy_r;

  fz_fifo #(
      .WIDTH($bits(sw_request_t)),
      .DEPTH(2)
  ) u_requests (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(request_in_valid),
      .o_ready(request_in_ready),
      .i_data (request_in),
      .o_valid(request_valid),
      .i_ready(request_pop),
      .o_data (request),
      .o_count(request_count)
  );

  // descriptor sources
  logic [NUM_SOURCES-1:0] source_valid;
  fz_gen_desc_t [NUM_SOURCES-1:0] source_desc;

  assign source_valid = {
    i_pdelay_req_valid,
    i_delay_req_valid,
    i_sync_valid,
    i_pdelay_resp_valid,
    i_delay_resp_valid,
    i_pdelay_resp_fu_valid,
    i_follow_up_valid
  };
  assign source_desc = {
    i_pdelay_req, i_delay_req, i_sync, i_pdelay_resp, i_delay_resp, i_pdelay_resp_fu, i_follow_up
  };

  // slots, taken and freed in order
  logic [GEN_SLOTS-1:0] slot_busy_r;
  logic [GEN_SLOTS-1:0] slot_ready_r;
  logic [GEN_SLOTS-1:0] slot_sw_r;
  fz_gen_frame_t [GEN_SLOTS-1:0] slot_r;
  sw_request_t [GEN_SLOTS-1:0] slot_request_r;
  logic [SLOT_W-1:0] alloc_r;
  logic [SLOT_W-1:0] emit_r;
  logic slot_free;
  logic slots_idle;

  assign slot_free  = !flag_at(slot_busy_r, alloc_r);
  assign slots_idle = (slot_busy_r == '0);

  // slot reads that stay inside the three slots for every index value
  function automatic fz_gen_frame_t frame_at(input fz_gen_frame_t [GEN_SLOTS-1:0] slots,
                                             input logic [SLOT_W-1:0] slot);
    fz_gen_frame_t result;
    result = slots[0];
    for (int i = 1; i < GEN_SLOTS; i++) begin
      if (slot == SLOT_W'(i)) result = slots[i];
    end
    return result;
  endfunction

  function automatic sw_request_t request_at(input sw_request_t [GEN_SLOTS-1:0] requests,
                                             input logic [SLOT_W-1:0] slot);
    sw_request_t result;
    result = requests[0];
    for (int i = 1; i < GEN_SLOTS; i++) begin
      if (slot == SLOT_W'(i)) result = requests[i];
    end
    return result;
  endfunction

  function automatic logic flag_at(input logic [GEN_SLOTS-1:0] flags,
                                   input logic [SLOT_W-1:0] slot);
    logic result;
    result = flags[0];
    for (int i = 1; i < GEN_SLOTS; i++) begin
      if (slot == SLOT_W'(i)) result = flags[i];
    end
    return result;
  endfunction

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(GEN_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // arbitration
  logic [1:0] rr_reply_r;
  logic [1:0] rr_request_r;
  logic [FAIR_W-1:0] fair_count_r;
  logic take;
  logic take_sw;
  logic take_hw;
  source_e pick;
  logic [1:0] reply_pick;
  logic [1:0] request_pick;
  logic reply_any;
  logic request_any;
  logic sw_forced;

  // round robin among three, starting after the last served
  function automatic logic [1:0] rr_pick(input logic [2:0] valid, input logic [1:0] last);
    logic [1:0] choice;
    choice = last;
    for (int step = 2; step >= 0; step--) begin
      for (int candidate = 0; candidate < 3; candidate++) begin
        if (valid[candidate] && (int'(last) + 1 + step == candidate || int'(last) + 1 + step == candidate + 3)) begin
          choice = 2'(candidate);
        end
      end
    end
    return choice;
  endfunction

  assign reply_any = |source_valid[SRC_PDELAY_RESP:SRC_PDELAY_RESP_FU];
  assign request_any = |source_valid[SRC_PDELAY_REQ:SRC_SYNC];
  assign reply_pick = rr_pick(source_valid[SRC_PDELAY_RESP:SRC_PDELAY_RESP_FU], rr_reply_r);
  assign request_pick = rr_pick(source_valid[SRC_PDELAY_REQ:SRC_SYNC], rr_request_r);
  assign sw_forced = request_valid && (fair_count_r >= FAIR_W'(SW_FAIR_FRAMES));

  always_comb begin
    take_sw = 1'b0;
    take_hw = 1'b0;
    pick = SRC_FOLLOW_UP;
    // a software frame waits until every slot is free, so a follow-up never queues behind two of
    // them, and even a forced one yields to a follow-up to keep the follow-up latency bound
    if (i_rst_n && slot_free) begin
      if (source_valid[SRC_FOLLOW_UP]) begin
        take_hw = 1'b1;
        pick = SRC_FOLLOW_UP;
      end else if (sw_forced) begin
        take_sw = slots_idle;
      end else if (reply_any) begin
        take_hw = 1'b1;
        pick = source_e'(SRC_W'(SRC_PDELAY_RESP_FU) + SRC_W'(reply_pick));
      end else if (request_any) begin
        take_hw = 1'b1;
        pick = source_e'(SRC_W'(SRC_SYNC) + SRC_W'(request_pick));
      end else if (request_valid) begin
        take_sw = slots_idle;
      end
    end
  end

  assign take = take_sw || take_hw;
  assign request_pop = take_sw;

  assign o_follow_up_ready = take_hw && (pick == SRC_FOLLOW_UP);
  assign o_pdelay_resp_fu_ready = take_hw && (pick == SRC_PDELAY_RESP_FU);
  assign o_delay_resp_ready = take_hw && (pick == SRC_DELAY_RESP);
  assign o_pdelay_resp_ready = take_hw && (pick == SRC_PDELAY_RESP);
  assign o_sync_ready = take_hw && (pick == SRC_SYNC);
  assign o_delay_req_ready = take_hw && (pick == SRC_DELAY_REQ);
  assign o_pdelay_req_ready = take_hw && (pick == SRC_PDELAY_REQ);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_reply_r   <= 2'd2;
      rr_request_r <= 2'd2;
      fair_count_r <= '0;
    end else begin
      if (take_hw && reply_any && !source_valid[SRC_FOLLOW_UP]) begin
        rr_reply_r <= reply_pick;
      end
      if (take_hw && request_any && !source_valid[SRC_FOLLOW_UP] && !reply_any) begin
        rr_request_r <= request_pick;
      end
      if (take_sw || !request_valid) begin
        fair_count_r <= '0;
      end else if (take_hw && fair_count_r != FAIR_W'(SW_FAIR_FRAMES)) begin
        fair_count_r <= fair_count_r + 1'b1;
      end
    end
  end

  // frame contents at the time of taking
  fz_gen_desc_t  desc;
  fz_gen_frame_t taken;
  fz_template_t  template_hdr;

  always_comb begin
    desc = source_desc[0];
    for (int i = 1; i < NUM_SOURCES; i++) begin
      if (pick == source_e'(i)) desc = source_desc[i];
    end
  end
  assign template_hdr = i_cfg.port[desc.port].template_hdr;

  always_comb begin
    taken = '0;
    taken.kind = desc.kind;
    taken.port = desc.port;
    if (template_hdr.encap == ENCAP_IPV4) begin
      taken.encap = GEN_ENCAP_IPV4;
    end else if (USE_IPV6 && template_hdr.encap == ENCAP_IPV6) begin
      taken.encap = GEN_ENCAP_IPV6;
    end else begin
      taken.encap = GEN_ENCAP_L2;
    end
    taken.vlans = (template_hdr.vlans == 2'd3) ? 2'd2 : template_hdr.vlans;
    taken.outer_tpid = template_hdr.outer_tpid;
    taken.outer_tci = template_hdr.outer_tci;
    taken.inner_tci = template_hdr.inner_tci;
    taken.src_mac = template_hdr.src_mac;
    taken.ipv4_src = template_hdr.ipv4_src;
    taken.ipv6_src = template_hdr.ipv6_src;
    if (fz_gen_peer(desc.kind)) begin
      taken.dst_mac  = template_hdr.dst_mac_peer;
      taken.ipv4_dst = template_hdr.ipv4_dst_peer;
      taken.ipv6_dst = template_hdr.ipv6_dst_peer;
    end else begin
      taken.dst_mac  = template_hdr.dst_mac;
      taken.ipv4_dst = template_hdr.ipv4_dst;
      taken.ipv6_dst = template_hdr.ipv6_dst;
    end
    taken.dscp = template_hdr.dscp;
    taken.ttl = template_hdr.ttl;
    taken.clock_id = i_cfg.global_cfg.clock_id;
    taken.domain = i_cfg.tb[desc.tb].domain;
    taken.sequence_id = desc.sequence_id;
    taken.two_step = desc.two_step;
    taken.log_interval = desc.log_interval;
    taken.correction = desc.correction;
    taken.ts_sec = desc.timestamp.sec;
    taken.ts_ns = desc.timestamp.ns;
    taken.requesting = desc.requesting;
  end

  // correctionField operand, added or subtracted by kind
  logic [63:0] operand;
  logic subtract;

  always_comb begin
    operand  = '0;
    subtract = 1'b0;
    case (desc.kind)
      GEN_FOLLOW_UP: operand = {48'd0, desc.timestamp.frac};
      GEN_DELAY_RESP: begin
        operand  = {48'd0, desc.timestamp.frac};
        subtract = 1'b1;
      end
      GEN_PDELAY_RESP, GEN_PDELAY_RESP_FU: begin
        operand  = desc.count;
        subtract = 1'b1;
      end
      default: ;
    endcase
  end

  // build pipeline: operands, correction low half, high half into the slot, then the checksums
  logic              prep_valid_r;
  logic [SLOT_W-1:0] prep_slot_r;
  logic [      63:0] prep_correction_r;
  logic [      63:0] prep_operand_r;
  logic              prep_subtract_r;
  logic              low_valid_r;
  logic [SLOT_W-1:0] low_slot_r;
  logic [      31:0] low_sum_r;
  logic              low_carry_r;
  logic [      31:0] high_a_r;
  logic [      31:0] high_b_r;
  logic [      31:0] high_sum;
  logic [      32:0] low_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_valid_r <= 1'b0;
      low_valid_r  <= 1'b0;
    end else begin
      prep_valid_r <= take_hw;
      low_valid_r  <= prep_valid_r;
    end
  end

  // the operand is inverted here, so a subtraction is an add with carry in
  always_ff @(posedge i_clk) begin
    prep_slot_r <= alloc_r;
    prep_correction_r <= desc.correction;
    prep_operand_r <= subtract ? ~operand : operand;
    prep_subtract_r <= subtract;
  end

  assign low_sum = 33'(prep_correction_r[31:0]) + 33'(prep_operand_r[31:0]) + 33'(prep_subtract_r);

  always_ff @(posedge i_clk) begin
    low_slot_r <= prep_slot_r;
    low_sum_r <= low_sum[31:0];
    low_carry_r <= low_sum[32];
    high_a_r <= prep_correction_r[63:32];
    high_b_r <= prep_operand_r[63:32];
  end

  assign high_sum = high_a_r + high_b_r + 32'(low_carry_r);

  // checksums over the finished image
  logic                              csum_in_valid_r;
  logic          [       SLOT_W-1:0] csum_in_slot_r;
  logic                              csum_valid;
  logic          [       SLOT_W-1:0] csum_slot;
  logic          [             15:0] ip_csum;
  logic          [             15:0] udp_csum;
  fz_gen_frame_t                     csum_frame;
  logic          [IMAGE_BYTES*8-1:0] csum_image;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csum_in_valid_r <= 1'b0;
    end else begin
      csum_in_valid_r <= low_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    csum_in_slot_r <= low_slot_r;
  end

  assign csum_frame = frame_at(slot_r, csum_in_slot_r);
  assign csum_image = fz_gen_image(csum_frame);

  fz_msg_gen_csum u_csum (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (csum_in_valid_r),
      .i_slot    (csum_in_slot_r),
      .i_image   (csum_image),
      .i_encap   (csum_frame.encap),
      .i_vlans   (csum_frame.vlans),
      .i_udp_len (fz_gen_udp_len(csum_frame.kind, csum_frame.encap)),
      .o_valid   (csum_valid),
      .o_slot    (csum_slot),
      .o_ip_csum (ip_csum),
      .o_udp_csum(udp_csum)
  );

  // emission into the output queue
  logic                              out_in_valid;
  logic                              out_in_ready;
  beat_t                             out_in;
  logic          [              2:0] out_count;
  logic                              out_valid;
  beat_t                             out_beat;
  logic                              follow_up_sent_r;
  logic                              abort_pending_r;
  logic          [              5:0] beat_r;
  logic                              stage_valid_r;
  logic                              stage_sw_r;
  beat_t                             stage_beat_r;
  logic                              issue;
  logic                              issue_last;
  logic                              emit_ready;
  logic          [              5:0] beats_minus_one;
  logic          [              7:0] last_keep;
  fz_gen_frame_t                     emit_frame;
  sw_request_t                       emit_request;
  logic                              emit_sw;
  logic          [IMAGE_BYTES*8-1:0] emit_image;
  logic          [              6:0] hw_last_octet;
  logic          [              8:0] sw_last_octet;
  logic          [              2:0] last_octet_low;
  logic          [             63:0] sw_rdata;

  assign emit_frame = frame_at(slot_r, emit_r);
  assign emit_request = request_at(slot_request_r, emit_r);
  assign emit_sw = flag_at(slot_sw_r, emit_r);
  assign emit_ready = flag_at(slot_busy_r, emit_r) && flag_at(slot_ready_r, emit_r);
  assign emit_image = fz_gen_image(emit_frame);
  assign hw_last_octet = fz_gen_last_octet(emit_frame.kind, emit_frame.encap, emit_frame.vlans);
  assign sw_last_octet = 9'(emit_request.length - 1'b1);

  always_comb begin
    if (emit_sw) begin
      beats_minus_one = sw_last_octet[8:3];
      last_octet_low  = sw_last_octet[2:0];
    end else begin
      beats_minus_one = {2'b00, hw_last_octet[6:3]};
      last_octet_low  = hw_last_octet[2:0];
    end
    last_keep = 8'hFF >> (3'd7 - last_octet_low);
  end

  // a beat is issued only while the queue has room for it and the beat in the stage
  assign issue = emit_ready && !abort_pending_r
      && ({1'b0, out_count} + {3'b000, stage_valid_r} < 4'(OUT_DEPTH));
  assign issue_last = issue && (beat_r == beats_minus_one);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      beat_r <= '0;
    end else begin
      stage_valid_r <= issue;
      if (issue) begin
        beat_r <= issue_last ? '0 : beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_sw_r <= emit_sw;
    stage_beat_r.data <= emit_image[64*beat_r[3:0]+:64];
    stage_beat_r.keep <= (beat_r == beats_minus_one) ? last_keep : 8'hFF;
    stage_beat_r.last <= (beat_r == beats_minus_one);
    stage_beat_r.user <= {1'b0, emit_sw ? emit_request.port : emit_frame.port};
    stage_beat_r.follow_up_last <= !emit_sw && (emit_frame.kind == GEN_FOLLOW_UP)
        && (beat_r == beats_minus_one);
  end

  // the abort beat goes first after reset and closes any frame the reset cut
  always_comb begin
    if (abort_pending_r) begin
      out_in_valid = 1'b1;
      out_in = '{data: '0, keep: '0, last: 1'b1, user: 4'h8, follow_up_last: 1'b0};
    end else begin
      out_in_valid = stage_valid_r;
      out_in = stage_beat_r;
      if (stage_sw_r) begin
        out_in.data = sw_rdata & {
          {8{stage_beat_r.keep[7]}},
          {8{stage_beat_r.keep[6]}},
          {8{stage_beat_r.keep[5]}},
          {8{stage_beat_r.keep[4]}},
          {8{stage_beat_r.keep[3]}},
          {8{stage_beat_r.keep[2]}},
          {8{stage_beat_r.keep[1]}},
          {8{stage_beat_r.keep[0]}}
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_pending_r <= 1'b1;
    end else if (abort_pending_r && out_in_ready) begin
      abort_pending_r <= 1'b0;
    end
  end

  fz_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_in_valid),
      .o_ready(out_in_ready),
      .i_data (out_in),
      .o_valid(out_valid),
      .i_ready(i_cpu_out_tready),
      .o_data (out_beat),
      .o_count(out_count)
  );

  assign o_cpu_out_tvalid = out_valid;
  assign o_follow_up_sent = i_rst_n && follow_up_sent_r;
  assign o_cpu_out_tdata  = out_beat.data;
  assign o_cpu_out_tkeep  = out_beat.keep;
  assign o_cpu_out_tlast  = out_valid && out_beat.last;
  assign o_cpu_out_tuser  = out_beat.user;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_up_sent_r <= 1'b0;
    end else begin
      follow_up_sent_r <= out_valid && i_cpu_out_tready && out_beat.follow_up_last;
    end
  end

  // software transmit buffer, even and odd words side by side
  localparam int SWTX_INDEX_W = 7;

  logic [             1:0] swtx_we;
  logic                    swtx_re;
  logic [SWTX_INDEX_W-1:0] swtx_raddr;

  assign swtx_we = {
    i_rst_n && i_swtx_write && i_swtx_addr[0], i_rst_n && i_swtx_write && !i_swtx_addr[0]
  };
  assign swtx_re = i_rst_n && issue && emit_sw;
  assign swtx_raddr = {emit_request.buffer, beat_r};

  // The RAM leaves a read undefined when a write meets it at the same word, so the written word is
  // handed to the frame in its place, which the frame may carry as the new value.
  logic        swtx_meet;
  logic [ 1:0] swtx_bypass_r;
  logic [31:0] swtx_wdata_r;
  logic [63:0] swtx_ram_rdata;

  assign swtx_meet = swtx_re && i_swtx_addr[7:1] == swtx_raddr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swtx_bypass_r <= '0;
    end else begin
      swtx_bypass_r <= swtx_we & {2{swtx_meet}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (swtx_meet && swtx_we != '0) begin
      swtx_wdata_r <= i_swtx_data;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_swtx
    fz_ram_1r1w #(
        .WIDTH(32),
        .DEPTH(2 * SWTX_BEATS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (swtx_we[half]),
        .i_waddr(i_swtx_addr[7:1]),
        .i_wdata(i_swtx_data),
        .i_re   (swtx_re),
        .i_raddr(swtx_raddr),
        .o_rdata(swtx_ram_rdata[32*half+:32])
    );

    assign sw_rdata[32*half+:32] = swtx_bypass_r[half] ? swtx_wdata_r : swtx_ram_rdata[32*half+:32];
  end

  // slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
      slot_ready_r <= '0;
      slot_sw_r <= '0;
      alloc_r <= '0;
      emit_r <= '0;
      busy_r <= '0;
    end else begin
      if (issue_last) begin
        slot_busy_r[emit_r] <= 1'b0;
        slot_ready_r[emit_r] <= 1'b0;
        emit_r <= next_slot(emit_r);
        if (emit_sw) begin
          busy_r[emit_request.buffer] <= 1'b0;
        end
      end
      if (csum_valid) begin
        slot_ready_r[csum_slot] <= 1'b1;
      end
      if (take) begin
        slot_busy_r[alloc_r] <= 1'b1;
        slot_ready_r[alloc_r] <= take_sw;
        slot_sw_r[alloc_r] <= take_sw;
        alloc_r <= next_slot(alloc_r);
      end
      if (i_swtx_send_valid && request_in_ready && request_length_ok) begin
        busy_r[i_swtx_send_buffer] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_hw) begin
      slot_r[alloc_r] <= taken;
    end
    if (take_sw) begin
      slot_request_r[alloc_r] <= request;
    end
    if (low_valid_r) begin
      slot_r[low_slot_r].correction <= {high_sum, low_sum_r};
    end
    if (csum_valid) begin
      slot_r[csum_slot].ip_csum  <= ip_csum;
      slot_r[csum_slot].udp_csum <= udp_csum;
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_one_ready :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(
      {
        o_follow_up_ready,
        o_pdelay_resp_fu_ready,
        o_delay_resp_ready,
        o_pdelay_resp_ready,
        o_sync_ready,
        o_delay_req_ready,
        o_pdelay_req_ready,
        request_pop
      }
  ))
  else $error("fz_msg_gen: two sources taken at once");

  a_kind_matches :
  assert property (@(posedge i_clk) disable iff (in_reset) take_hw |-> (desc.kind == (
      (pick == SRC_FOLLOW_UP) ? GEN_FOLLOW_UP :
      (pick == SRC_PDELAY_RESP_FU) ? GEN_PDELAY_RESP_FU :
      (pick == SRC_DELAY_RESP) ? GEN_DELAY_RESP :
      (pick == SRC_PDELAY_RESP) ? GEN_PDELAY_RESP :
      (pick == SRC_SYNC) ? GEN_SYNC :
      (pick == SRC_DELAY_REQ) ? GEN_DELAY_REQ : GEN_PDELAY_REQ)))
  else $error("fz_msg_gen: descriptor kind %0d on the wrong input", desc.kind);

  a_port_range :
  assert property (@(posedge i_clk) disable iff (in_reset) take_hw |-> (int'(desc.port) < NUM_PORTS))
  else $error("fz_msg_gen: egress port %0d out of range", desc.port);

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_cpu_out_tvalid && !i_cpu_out_tready) |=> (o_cpu_out_tvalid && $stable(
      {o_cpu_out_tdata, o_cpu_out_tkeep, o_cpu_out_tlast, o_cpu_out_tuser}
  )))
  else $error("fz_msg_gen: stream changed while waiting for ready");

  a_stage_fits :
  assert property (@(posedge i_clk) disable iff (in_reset) stage_valid_r |-> out_in_ready || abort_pending_r)
  else $error("fz_msg_gen: output queue overrun");

  a_take_into_free :
  assert property (@(posedge i_clk) disable iff (in_reset) take |-> !slot_busy_r[alloc_r])
  else $error("fz_msg_gen: slot taken twice");

  a_ready_slot_busy :
  assert property (@(posedge i_clk) disable iff (in_reset) csum_valid |-> slot_busy_r[csum_slot])
  else $error("fz_msg_gen: checksum for a free slot");

  a_tkeep_contiguous :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_cpu_out_tvalid |-> ((o_cpu_out_tkeep & (o_cpu_out_tkeep + 8'd1)) == 8'd0))
  else $error("fz_msg_gen: tkeep not contiguous");

  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_cpu_out_tvalid)
  else $error("fz_msg_gen: stream valid in reset");

  // beats taken since the last one with tlast
  logic [6:0] frame_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_beats_r <= '0;
    end else if (o_cpu_out_tvalid && i_cpu_out_tready) begin
      frame_beats_r <= o_cpu_out_tlast ? '0 : frame_beats_r + 7'd1;
    end
  end

  a_frame_ends :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_cpu_out_tvalid |-> frame_beats_r < 7'd64 && (o_cpu_out_tlast || frame_beats_r < 7'd63))
  else $error("fz_msg_gen: frame of more than 64 beats");

  // frames of other classes taken while a software request waits at the head of its queue
  logic       take_other;
  logic       take_second_third;
  logic [6:0] other_frames_r;

  assign take_second_third = o_pdelay_resp_fu_ready || o_delay_resp_ready || o_pdelay_resp_ready
      || o_sync_ready || o_delay_req_ready || o_pdelay_req_ready;
  assign take_other = take_second_third || o_follow_up_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !request_valid || request_pop) begin
      other_frames_r <= '0;
    end else if (take_other && other_frames_r != '1) begin
      other_frames_r <= other_frames_r + 7'd1;
    end
  end

  a_sw_served :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (request_valid && other_frames_r >= 7'd64) |->
      !take_second_third && (request_pop || i_follow_up_valid || !slots_idle))
  else $error("fz_msg_gen: software request passed over after 64 frames of other classes");
`endif

endmodule
