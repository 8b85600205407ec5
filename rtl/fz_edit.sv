module fz_edit
  import fz_pkg::*;
  import fz_util_pkg::*;
#(
    parameter int LANES = 4,
    parameter bit USE_IPV6 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // xgmii in and out, 12 cycles apart, laid out as {data, ctrl}
    input  logic [9*LANES-1:0] i_word,
    output logic [9*LANES-1:0] o_word,

    // requests for the frame whose start was last at the input
    input logic                   i_layout_valid,
    input fz_edit_layout_t        i_layout,
    input logic                   i_corr_valid,
    input fz_corr_t               i_corr_addend,
    input logic                   i_corr_apply,
    input logic                   i_ovr_valid,
    input logic            [79:0] i_ovr_value,
    input logic                   i_spoil,
    input logic                   i_spoil_not_ready,

    // events
    output logic o_no_trailer,
    output logic o_spoiled,
    output logic o_spoiled_not_ready,
    output logic o_refused
);

  localparam int DEPTH = SHIM_LATENCY;
  localparam int CAPTURE_STAGE = LANES == 8 ? 3 : 2;
  localparam int EDIT_STAGE = DEPTH - 1;
  localparam int SELECT_STAGE = EDIT_STAGE - 1;
  localparam int DECODE_STAGE = SELECT_STAGE - 1;
  localparam int SLOTS = LANES == 8 ? 3 : 2;
  localparam int TAG_W = $clog2(SLOTS);
  localparam int LANE_BITS = $clog2(LANES);
  localparam int MIDDLE = LANES / 2;
  localparam logic [LANES-1:0] LOW_LANES = LANES'((1 << MIDDLE) - 1);
  localparam int OFFSET_W = EDIT_OFF_W + 1;
  localparam int INDEX_W = OFFSET_W - LANE_BITS;
  localparam int FIRST_DATA_WORD = LANES == 8 ? 1 : 2;
  localparam int FCS_BYTES = 4;
  localparam int CORR_BYTES = 8;
  localparam int CSUM_BYTES = 2;
  localparam int FIELDS = 4;
  localparam int FIELD_CORR = 0;
  localparam int FIELD_OVR = 1;
  localparam int FIELD_CSUM = 2;
  localparam int FIELD_TRAILER = 3;

  typedef struct packed {
    logic [8*LANES-1:0] data;
    logic [LANES-1:0]   ctrl;
  } word_t;

  localparam word_t IDLE_WORD = '{data: {LANES{XGMII_IDLE}}, ctrl: '1};
  localparam word_t ERROR_WORD = '{data: {LANES{XGMII_ERROR}}, ctrl: '1};

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TAG_W-1:0] tag_t;

  if (!(LANES inside {4, 8})) begin : g_lane_count
    $error("fz_edit: LANES must be 4 or 8");
  end

  function automatic logic start_at_0(input word_t word);
    return word.ctrl[0] && word.data[7:0] == XGMII_START;
  endfunction

  function automatic logic start_at_4(input word_t word);
    return LANES == 8 && word.ctrl[MIDDLE] && word.data[8*MIDDLE+:8] == XGMII_START;
  endfunction

  function automatic logic is_start(input word_t word);
    return start_at_0(word) || start_at_4(word);
  endfunction

  function automatic logic [LANES-1:0] term_lanes(input word_t word);
    logic [LANES-1:0] lanes;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes[lane] = word.ctrl[lane] && word.data[8*lane+:8] == XGMII_TERM;
    end
    return lanes;
  endfunction

  // lanes before the first terminate
  function automatic logic [LANES-1:0] before_term(input logic [LANES-1:0] term);
    logic [LANES-1:0] lanes;
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      seen = seen | term[lane];
      lanes[lane] = !seen;
    end
    return lanes;
  endfunction

  function automatic index_t next_index(input index_t index);
    return (index == '1) ? index : index + 1'b1;
  endfunction

  // lanes of the frame that runs into the word, which a start in lane 4 ends by lane 3
  function automatic logic [LANES-1:0] older_lanes(input word_t word);
    return start_at_4(word) ? LOW_LANES : '1;
  endfunction

  // a frame runs on past the word's last lane
  function automatic logic open_after(input word_t word, input logic open);
    logic [LANES-1:0] term;
    term = term_lanes(word);
    return start_at_4(word) ? (term >> MIDDLE) == '0 : (open || start_at_0(word)) && term == '0;
  endfunction

  // a word belongs to the frame open at its lane 0, else to the frame that it starts
  function automatic index_t index_after(input word_t next, input word_t word, input logic open,
                                         input index_t index);
    if (start_at_0(next) || (start_at_4(next) && !open_after(word, open))) begin
      return '0;
    end
    return start_at_4(word) ? index_t'(1) : next_index(index);
  endfunction

  function automatic logic late_after(input word_t next, input word_t word, input logic open,
                                      input logic late);
    if (start_at_0(next)) begin
      return 1'b0;
    end
    return (start_at_4(next) && !open_after(word, open)) || start_at_4(word) || late;
  endfunction

  // byte offset of lane 0, with the start in lane 0 or lane 4
  function automatic logic [OFFSET_W-1:0] word_offset(input index_t index, input logic late);
    return {index, LANE_BITS'(0)} - OFFSET_W'(8) - (late ? OFFSET_W'(MIDDLE) : OFFSET_W'(0));
  endfunction

  // input after reset
  logic  skip_r;
  logic  skip_nxt;
  word_t in_word;
  logic  in_start;

  // a first start in lane 4 passes with lanes 0 to 3 idle
  always_comb begin
    in_word  = i_word;
    skip_nxt = skip_r && !is_start(i_word);
    for (int lane = 0; lane < LANES; lane++) begin
      if (skip_r && !start_at_0(i_word) && !(start_at_4(i_word) && lane >= MIDDLE)) begin
        in_word.data[8*lane+:8] = XGMII_IDLE;
        in_word.ctrl[lane] = 1'b1;
      end
    end
  end

  assign in_start = is_start(in_word);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r <= 1'b1;
    end else begin
      skip_r <= skip_nxt;
    end
  end

  // head frame and its request set
  logic               head_own_r;
  logic               head_own;
  tag_t               head_tag_r;
  tag_t               head_tag;
  logic               head_edited_r;
  logic               head_edited;
  index_t             head_index_r;
  index_t             head_index;
  logic               edit_request;
  logic               release_set;
  logic   [SLOTS-1:0] older_held_r;
  logic   [SLOTS-1:0] member_held_r;
  logic   [SLOTS-1:0] held;
  tag_t               free_tag;

  assign edit_request = i_corr_apply || i_ovr_valid || i_spoil || i_spoil_not_ready;

  // a set stays held while its frame has a word at stages 1 to 10, unless the frame is the head
  // and has no edit request, which gives the set back at the next start
  assign release_set = in_start && head_own_r && !head_edited_r;
  assign held = older_held_r | (member_held_r & {SLOTS{head_edited_r}});

  // lowest free set, the last one when none is free
  always_comb begin
    free_tag = tag_t'(SLOTS - 1);
    for (int slot = SLOTS - 2; slot >= 0; slot--) begin
      if (!held[slot]) begin
        free_tag = tag_t'(slot);
      end
    end
  end

  assign head_own = in_start ? held != '1 : head_own_r;
  assign head_tag = in_start ? free_tag : head_tag_r;
  assign head_edited = edit_request || (head_edited_r && !in_start);
  assign head_index = in_start ? '0 : next_index(head_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_own_r    <= 1'b0;
      head_tag_r    <= '0;
      head_edited_r <= 1'b0;
      head_index_r  <= '1;
    end else begin
      head_own_r    <= head_own;
      head_tag_r    <= head_tag;
      head_edited_r <= head_edited;
      head_index_r  <= head_index;
    end
  end

  // delay line, output register last
  word_t [DEPTH:1] line_r;
  word_t           edited;
  logic            out_open_r;
  logic            out_open;

  assign out_open = open_after(line_r[DEPTH], out_open_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r[DEPTH-1:1] <= {(DEPTH - 1) {IDLE_WORD}};
      line_r[DEPTH]     <= out_open ? ERROR_WORD : IDLE_WORD;
      out_open_r        <= 1'b0;
    end else begin
      line_r     <= {edited, line_r[DEPTH-2:1], in_word};
      out_open_r <= out_open;
    end
  end

  assign o_word = line_r[DEPTH];

  // set of each word up to the select stage, and the words of the head frame
  // frame words only, so gap words never hold a set
  logic                                  input_open_r;
  logic                                  input_in_frame;
  logic                                  in_shared;
  logic [                SELECT_STAGE:1] own_r;
  logic [                SELECT_STAGE:1] own;
  logic [TAG_W*(SELECT_STAGE+1)-1:TAG_W] tag_r;
  tag_t [                SELECT_STAGE:1] tag;
  logic [                SELECT_STAGE:1] member_r;
  logic [                     SLOTS-1:0] older_held;
  logic [                     SLOTS-1:0] member_held;
  logic [                  EDIT_STAGE:1] mark_r;
  logic                                  mark_in;

  assign input_in_frame = in_start || input_open_r;
  assign tag = tag_r;

  // a word that ends one frame in lanes 0 to 3 and starts the next in lane 4 keeps the older
  // frame's set, so none of the new frame's requests can reach it
  assign in_shared = start_at_4(in_word) && !start_at_0(in_word) && input_open_r;

  always_comb begin
    for (int stage = 1; stage <= SELECT_STAGE; stage++) begin
      own[stage] = own_r[stage] && !(release_set && member_r[stage]);
    end
  end

  // sets with a word at stages 1 to 10 in the next cycle, split by whether the word's frame
  // will then be the head
  always_comb begin
    older_held  = '0;
    member_held = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      member_held[slot] = head_own && input_in_frame && head_tag == tag_t'(slot);
      for (int stage = 1; stage < SELECT_STAGE; stage++) begin
        if (own[stage] && tag[stage] == tag_t'(slot)) begin
          if (in_start || !member_r[stage]) begin
            older_held[slot] = 1'b1;
          end else begin
            member_held[slot] = 1'b1;
          end
        end
      end
    end
  end

  // a frame without a set marks its words once it has an edit request, so its fcs is inverted
  assign mark_in = !head_own && head_edited;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_open_r  <= 1'b0;
      own_r         <= '0;
      tag_r         <= '0;
      member_r      <= '0;
      older_held_r  <= '0;
      member_held_r <= '0;
      mark_r        <= '0;
    end else begin
      input_open_r <= open_after(in_word, input_open_r);
      own_r <= {
        own[SELECT_STAGE-1:1], in_shared ? head_own_r && head_edited_r : head_own && input_in_frame
      };
      tag_r <= {tag_r[TAG_W*SELECT_STAGE-1:TAG_W], in_shared ? head_tag_r : head_tag};
      member_r <= {member_r[SELECT_STAGE-1:1] & {(SELECT_STAGE - 1) {!in_start}}, !in_shared};
      older_held_r <= older_held;
      member_held_r <= member_held;
      for (int stage = 1; stage < EDIT_STAGE; stage++) begin
        mark_r[stage+1] <= mark_r[stage] || (!head_own && edit_request && !in_start && member_r[stage]);
      end
      mark_r[1] <= in_shared ? !head_own_r && head_edited_r : mark_in;
    end
  end

  // frame positions at the capture and select stages
  word_t  capture_word;
  logic   capture_open_r;
  index_t capture_index_r;
  logic   capture_late_r;
  logic   select_open_r;
  index_t select_index_r;
  logic   select_late_r;
  logic   capture_in_frame;
  logic   decode_open;
  index_t decode_index;
  logic   decode_late;

  assign capture_word = line_r[CAPTURE_STAGE];
  assign capture_in_frame = is_start(capture_word) || capture_open_r;
  assign decode_open = open_after(line_r[SELECT_STAGE], select_open_r);
  assign decode_index = index_after(
      line_r[DECODE_STAGE], line_r[SELECT_STAGE], select_open_r, select_index_r
  );
  assign decode_late = late_after(
      line_r[DECODE_STAGE], line_r[SELECT_STAGE], select_open_r, select_late_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_open_r  <= 1'b0;
      capture_index_r <= '1;
      capture_late_r  <= 1'b0;
      select_open_r   <= 1'b0;
      select_index_r  <= '1;
      select_late_r   <= 1'b0;
    end else begin
      capture_open_r <= open_after(capture_word, capture_open_r);
      capture_index_r <= index_after(
          line_r[CAPTURE_STAGE-1], capture_word, capture_open_r, capture_index_r
      );
      capture_late_r <= late_after(
          line_r[CAPTURE_STAGE-1], capture_word, capture_open_r, capture_late_r
      );
      select_open_r <= decode_open;
      select_index_r <= decode_index;
      select_late_r <= decode_late;
    end
  end

  // per-frame request slots, each edit given as it will stand a cycle later
  logic            [   SLOTS-1:0]       slot_layout_valid;
  fz_edit_layout_t [   SLOTS-1:0]       slot_layout;
  logic            [   SLOTS-1:0]       slot_corr_write;
  fz_corr_t        [   SLOTS-1:0]       slot_corr;
  logic            [   SLOTS-1:0]       slot_ovr_write;
  logic            [   SLOTS-1:0][79:0] slot_ovr;
  logic            [   SLOTS-1:0]       slot_csum_write;
  logic            [   SLOTS-1:0][15:0] slot_csum;
  logic            [   SLOTS-1:0]       slot_trailer_write;
  logic            [   SLOTS-1:0][15:0] slot_trailer;
  logic            [   SLOTS-1:0]       slot_no_trailer;
  logic            [   SLOTS-1:0]       slot_spoil;
  logic            [   SLOTS-1:0]       slot_spoil_not_ready;
  logic            [OFFSET_W-1:0]       capture_offset;
  logic            [   LANES-1:0]       capture_term;
  logic                                 capture_cut;
  logic                                 capture_cut_early;
  logic                                 capture_end;
  logic            [OFFSET_W-1:0]       capture_end_offset;

  // a frame that the next start cuts ends with its word, or with lane 3 for a start in lane 4,
  // as though an fcs followed
  assign capture_offset = word_offset(capture_index_r, capture_late_r);
  assign capture_term = term_lanes(capture_word) & older_lanes(capture_word);
  assign capture_cut_early = capture_term == '0 && start_at_4(capture_word);
  assign capture_cut = capture_term == '0 && !start_at_4(
      capture_word
  ) && start_at_0(
      line_r[CAPTURE_STAGE-1]
  );
  assign capture_end = (capture_term != '0 || capture_cut || capture_cut_early)
      && capture_index_r >= index_t'(FIRST_DATA_WORD);
  assign capture_end_offset = capture_cut ? capture_offset + OFFSET_W'(LANES + FCS_BYTES)
      : capture_cut_early ? capture_offset + OFFSET_W'(MIDDLE + FCS_BYTES)
      : capture_offset + OFFSET_W'($countones(
      before_term(capture_term)
  ));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic head;
    logic capture;
    assign head = head_own && head_tag == tag_t'(slot);
    assign capture = capture_in_frame && own[CAPTURE_STAGE] && tag[CAPTURE_STAGE] == tag_t'(slot);

    fz_edit_frame #(
        .LANES   (LANES),
        .USE_IPV6(USE_IPV6)
    ) u_frame (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_clear             (head && in_start),
        .i_layout_valid      (head && i_layout_valid),
        .i_layout            (i_layout),
        .i_corr_valid        (head && i_corr_valid),
        .i_corr_addend       (i_corr_addend),
        .i_corr_apply        (head && i_corr_apply),
        .i_ovr_valid         (head && i_ovr_valid),
        .i_ovr_value         (i_ovr_value),
        .i_spoil             (head && i_spoil),
        .i_spoil_not_ready   (head && i_spoil_not_ready),
        .i_capture           (capture),
        .i_capture_offset    (capture_offset),
        .i_capture_data      (capture_word.data),
        .i_capture_end       (capture_end),
        .i_capture_end_offset(capture_end_offset),
        .o_layout_valid      (slot_layout_valid[slot]),
        .o_layout            (slot_layout[slot]),
        .o_corr_write        (slot_corr_write[slot]),
        .o_corr              (slot_corr[slot]),
        .o_ovr_write         (slot_ovr_write[slot]),
        .o_ovr               (slot_ovr[slot]),
        .o_csum_write        (slot_csum_write[slot]),
        .o_csum              (slot_csum[slot]),
        .o_trailer_write     (slot_trailer_write[slot]),
        .o_trailer           (slot_trailer[slot]),
        .o_no_trailer        (slot_no_trailer[slot]),
        .o_spoil             (slot_spoil[slot]),
        .o_spoil_not_ready   (slot_spoil_not_ready[slot])
    );
  end

  // decode of the word entering the select stage
  fz_edit_off_t                                               decode_corr_off;
  fz_edit_off_t                                               decode_ovr_off;
  fz_edit_off_t                                               decode_csum_off;
  fz_edit_off_t                                               decode_trailer_off;
  logic                                                       decode_layout_valid;
  word_t                                                      decode_word;
  word_t                                                      after_word;
  tag_t                                                       decode_tag;
  logic                                                       decode_in_frame;
  logic         [   LANES-1:0]                                decode_term;
  logic         [   LANES-1:0]                                decode_end;
  logic         [   LANES-1:0]                                after_term;
  logic         [   LANES-1:0]                                after_end;
  logic         [OFFSET_W-1:0]                                decode_offset;
  logic         [   LANES-1:0]                                data_lanes;
  logic         [   LANES-1:0]                                fcs_lanes;
  logic         [   LANES-1:0][      1:0]                     fcs_byte;
  logic                                                       fcs_whole;
  logic         [   LANES-1:0][SLOTS-1:0][    CORR_BYTES-1:0] corr_select;
  logic         [   LANES-1:0][SLOTS-1:0][EDIT_OVR_BYTES-1:0] ovr_select;
  logic         [   LANES-1:0][SLOTS-1:0][    CSUM_BYTES-1:0] csum_select;
  logic         [   LANES-1:0][SLOTS-1:0][    CSUM_BYTES-1:0] trailer_select;
  logic                                                       first_ovr;

  assign decode_word = line_r[DECODE_STAGE];
  assign decode_tag  = tag[DECODE_STAGE];

  // a tag past the last set, which no frame is given, picks none
  always_comb begin
    decode_corr_off = '0;
    decode_ovr_off = '0;
    decode_csum_off = '0;
    decode_trailer_off = '0;
    decode_layout_valid = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (decode_tag == tag_t'(slot)) begin
        decode_corr_off = slot_layout[slot].corr_off;
        decode_ovr_off = slot_layout[slot].ovr_off;
        decode_csum_off = slot_layout[slot].csum_off;
        decode_trailer_off = slot_layout[slot].trailer_off;
        decode_layout_valid = own[DECODE_STAGE] && slot_layout_valid[slot];
      end
    end
  end
  assign after_word = line_r[DECODE_STAGE-1];
  assign decode_in_frame = is_start(decode_word) || decode_open;
  assign decode_term = term_lanes(decode_word) & older_lanes(decode_word);
  assign decode_end = before_term(decode_term);
  assign after_term = start_at_0(
      after_word
  ) ? '0 : term_lanes(
      after_word
  ) & older_lanes(
      after_word
  );
  assign after_end = before_term(after_term);
  assign decode_offset = word_offset(decode_index, decode_late);

  // the fcs is the four bytes before the terminate, which is in this word or the one after;
  // fcs_whole marks a word that holds all four, past the word of destination address byte 0
  always_comb begin
    data_lanes = '0;
    fcs_lanes  = '0;
    fcs_byte   = '0;
    fcs_whole  = 1'b0;
    if (decode_in_frame && decode_index >= index_t'(FIRST_DATA_WORD)) begin
      if (decode_term != '0) begin
        for (int lane = 0; lane + FCS_BYTES < LANES; lane++) begin
          data_lanes[lane] = decode_end[lane+FCS_BYTES];
        end
        fcs_lanes = decode_end & ~data_lanes;
        fcs_whole = decode_end[FCS_BYTES-1] && decode_index > index_t'(FIRST_DATA_WORD);
        for (int lane = 0; lane < LANES; lane++) begin
          fcs_byte[lane] = 2'(lane - $countones(decode_end) + FCS_BYTES);
        end
      end else if (start_at_4(decode_word)) begin
        data_lanes = older_lanes(decode_word);
      end else if (after_term != '0) begin
        data_lanes = (after_end << (LANES - FCS_BYTES)) | LANES'((1 << (LANES - FCS_BYTES)) - 1);
        fcs_lanes  = ~data_lanes;
        for (int lane = 0; lane < LANES; lane++) begin
          fcs_byte[lane] = 2'(lane - $countones(data_lanes));
        end
      end else begin
        data_lanes = '1;
      end

      // destination address byte 0 is in lane 4 of word 1 after a start in lane 4
      if (decode_late && decode_index == index_t'(FIRST_DATA_WORD)) begin
        data_lanes = data_lanes & ~LOW_LANES;
      end
    end
  end

  // which field byte each data lane would take, and from which slot; lane 0 is placed against
  // each field once, so that every lane compares with constants alone
  logic [OFFSET_W-1:0] corr_base;
  logic [OFFSET_W-1:0] ovr_base;
  logic [OFFSET_W-1:0] csum_base;
  logic [OFFSET_W-1:0] trailer_base;

  assign corr_base = decode_offset - OFFSET_W'(decode_corr_off);
  assign ovr_base = decode_offset - OFFSET_W'(decode_ovr_off);
  assign csum_base = decode_offset - OFFSET_W'(decode_csum_off);
  assign trailer_base = decode_offset - OFFSET_W'(decode_trailer_off);

  always_comb begin
    corr_select = '0;
    ovr_select = '0;
    csum_select = '0;
    trailer_select = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic open;
      open = data_lanes[lane] && !decode_word.ctrl[lane] && decode_layout_valid;
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic slot_open;
        slot_open = open && decode_tag == tag_t'(slot);
        for (int i = 0; i < CORR_BYTES; i++) begin
          corr_select[lane][slot][i] = slot_open && corr_base == OFFSET_W'(i - lane);
        end
        for (int i = 0; i < EDIT_OVR_BYTES; i++) begin
          ovr_select[lane][slot][i] = slot_open && ovr_base == OFFSET_W'(i - lane);
        end
        for (int i = 0; i < CSUM_BYTES; i++) begin
          csum_select[lane][slot][i] = slot_open && csum_base == OFFSET_W'(i - lane);
          trailer_select[lane][slot][i] = slot_open && trailer_base == OFFSET_W'(i - lane);
        end
      end
    end
  end

  always_comb begin
    first_ovr = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        first_ovr = first_ovr | ovr_select[lane][slot][0];
      end
    end
  end

  logic [LANES-1:0]                                data_lanes_r;
  logic [LANES-1:0]                                fcs_lanes_r;
  logic [LANES-1:0][      1:0]                     fcs_byte_r;
  logic [LANES-1:0][SLOTS-1:0][    CORR_BYTES-1:0] corr_select_r;
  logic [LANES-1:0][SLOTS-1:0][EDIT_OVR_BYTES-1:0] ovr_select_r;
  logic [LANES-1:0][SLOTS-1:0][    CSUM_BYTES-1:0] csum_select_r;
  logic [LANES-1:0][SLOTS-1:0][    CSUM_BYTES-1:0] trailer_select_r;
  logic                                            first_ovr_r;
  logic                                            fcs_whole_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_lanes_r     <= '0;
      fcs_lanes_r      <= '0;
      fcs_byte_r       <= '0;
      fcs_whole_r      <= 1'b0;
      corr_select_r    <= '0;
      ovr_select_r     <= '0;
      csum_select_r    <= '0;
      trailer_select_r <= '0;
      first_ovr_r      <= 1'b0;
    end else begin
      data_lanes_r     <= data_lanes;
      fcs_lanes_r      <= fcs_lanes;
      fcs_byte_r       <= fcs_byte;
      fcs_whole_r      <= fcs_whole;
      corr_select_r    <= corr_select;
      ovr_select_r     <= ovr_select;
      csum_select_r    <= csum_select;
      trailer_select_r <= trailer_select;
      first_ovr_r      <= first_ovr;
    end
  end

  // difference from the arriving bytes, a cycle ahead of the edit
  // the slot select is folded into the registered lane selects, so no tag fans out here
  logic [8*LANES-1:0]             select_data;
  tag_t                           select_tag;
  logic                           select_own;
  logic [  LANES-1:0][       7:0] difference;
  logic [  LANES-1:0][FIELDS-1:0] field_hit;

  assign select_data = line_r[SELECT_STAGE].data;
  assign select_tag  = tag[SELECT_STAGE];

  // the set may pass to a new frame in this very cycle, whose requests its outputs already show
  assign select_own  = own[SELECT_STAGE];

  always_comb begin
    difference = '0;
    field_hit  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [7:0] value;
      value = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [7:0] corr_byte;
        logic [7:0] ovr_byte;
        logic [7:0] csum_byte;
        logic [7:0] trailer_byte;
        corr_byte = '0;
        ovr_byte = '0;
        csum_byte = '0;
        trailer_byte = '0;
        for (int i = 0; i < CORR_BYTES; i++) begin
          corr_byte = corr_byte
              | ({8{corr_select_r[lane][slot][i]}} & slot_corr[slot][8*(CORR_BYTES-1-i)+:8]);
        end
        for (int i = 0; i < EDIT_OVR_BYTES; i++) begin
          ovr_byte = ovr_byte
              | ({8{ovr_select_r[lane][slot][i]}} & slot_ovr[slot][8*(EDIT_OVR_BYTES-1-i)+:8]);
        end
        for (int i = 0; i < CSUM_BYTES; i++) begin
          csum_byte = csum_byte
              | ({8{csum_select_r[lane][slot][i]}} & slot_csum[slot][8*(CSUM_BYTES-1-i)+:8]);
          trailer_byte = trailer_byte
              | ({8{trailer_select_r[lane][slot][i]}} & slot_trailer[slot][8*(CSUM_BYTES-1-i)+:8]);
        end
        if (slot_corr_write[slot] && corr_select_r[lane][slot] != '0) begin
          field_hit[lane][FIELD_CORR] = 1'b1;
          value = value | corr_byte;
        end
        if (slot_ovr_write[slot] && ovr_select_r[lane][slot] != '0) begin
          field_hit[lane][FIELD_OVR] = 1'b1;
          value = value | ovr_byte;
        end
        if (slot_csum_write[slot] && csum_select_r[lane][slot] != '0) begin
          field_hit[lane][FIELD_CSUM] = 1'b1;
          value = value | csum_byte;
        end
        if (slot_trailer_write[slot] && trailer_select_r[lane][slot] != '0) begin
          field_hit[lane][FIELD_TRAILER] = 1'b1;
          value = value | trailer_byte;
        end
      end
      if (!select_own) begin
        field_hit[lane] = '0;
      end
      if (field_hit[lane] != '0) begin
        difference[lane] = value ^ select_data[8*lane+:8];
      end
    end
  end

  logic select_spoil;
  logic select_not_ready;
  logic select_no_trailer;

  always_comb begin
    select_spoil = 1'b0;
    select_not_ready = 1'b0;
    select_no_trailer = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (select_tag == tag_t'(slot)) begin
        select_spoil = slot_spoil[slot];
        select_not_ready = slot_spoil_not_ready[slot];
        select_no_trailer = slot_ovr_write[slot] && slot_no_trailer[slot];
      end
    end
  end

  logic [LANES-1:0][7:0] difference_r;
  logic [LANES-1:0]      changed_r;
  logic [LANES-1:0]      edit_data_lanes_r;
  logic [LANES-1:0]      edit_fcs_lanes_r;
  logic [LANES-1:0][1:0] edit_fcs_byte_r;
  logic                  edit_fcs_whole_r;
  logic                  edit_spoil_r;
  logic                  edit_not_ready_r;
  logic                  edit_no_trailer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      difference_r      <= '0;
      changed_r         <= '0;
      edit_data_lanes_r <= '0;
      edit_fcs_lanes_r  <= '0;
      edit_fcs_byte_r   <= '0;
      edit_fcs_whole_r  <= 1'b0;
      edit_spoil_r      <= 1'b0;
      edit_not_ready_r  <= 1'b0;
      edit_no_trailer_r <= 1'b0;
    end else begin
      difference_r <= difference;
      for (int lane = 0; lane < LANES; lane++) begin
        changed_r[lane] <= field_hit[lane] != '0;
      end
      edit_data_lanes_r <= data_lanes_r;
      edit_fcs_lanes_r <= fcs_lanes_r;
      edit_fcs_byte_r <= fcs_byte_r;
      edit_fcs_whole_r <= fcs_whole_r;
      edit_spoil_r <= select_own && select_spoil;
      edit_not_ready_r <= select_own && select_not_ready;
      edit_no_trailer_r <= select_own && first_ovr_r && select_no_trailer;
    end
  end

  // apply the difference and fold it into the fcs
  word_t             edit_word;
  logic  [LANES-1:0] crc_lanes;
  logic  [     31:0] crc_r;
  logic  [     31:0] crc_nxt;
  logic  [     31:0] fcs_mask;

  assign edit_word = line_r[EDIT_STAGE];

  // the first data word after a start in lane 4 has data in lanes 4 to 7 only; the crc is still
  // zero there and so are the differences below lane 4, so the step runs from lane 0
  always_comb begin
    crc_lanes = edit_data_lanes_r;
    if (LANES == 8) begin
      for (int lane = LANES - 2; lane >= 0; lane--) begin
        crc_lanes[lane] = crc_lanes[lane] | crc_lanes[lane+1];
      end
    end
  end

  // one flat crc per byte count, each bit the parity of a constant mask over the state and the
  // differences, so that no byte step waits on the one before
  typedef logic [LANES:1][31:0][32+8*LANES-1:0] crc_masks_t;

  function automatic crc_masks_t crc_masks();
    crc_masks_t masks;
    for (int count = 1; count <= LANES; count++) begin
      for (int column = 0; column < 32 + 8 * LANES; column++) begin
        logic [32+8*LANES-1:0] unit;
        logic [31:0] image;
        unit  = (32 + 8 * LANES)'(1) << column;
        image = fz_crc32_step(unit[31:0], 64'(unit[32+:8*LANES]), 4'(count));
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          masks[count][bit_index][column] = image[bit_index];
        end
      end
    end
    return masks;
  endfunction

  localparam crc_masks_t CRC_MASKS = crc_masks();

  always_comb begin
    edited = edit_word;
    edited.data = edit_word.data ^ difference_r;
    crc_nxt = crc_r;
    for (int count = 1; count <= LANES; count++) begin
      if (crc_lanes == LANES'((1 << count) - 1)) begin
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          crc_nxt[bit_index] = ^(CRC_MASKS[count][bit_index] &{difference_r, crc_r});
        end
      end
    end
    fcs_mask = crc_nxt ^ (edit_spoil_r || mark_r[EDIT_STAGE] ? 32'hFFFF_FFFF : 32'h0);
    for (int lane = 0; lane < LANES; lane++) begin
      if (edit_fcs_lanes_r[lane] && !edit_word.ctrl[lane]) begin
        edited.data[8*lane+:8] = edit_word.data[8*lane+:8] ^ fcs_mask[8*edit_fcs_byte_r[lane]+:8];
      end
    end
  end

  // crc of the difference, restarted by each start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= '0;
    end else begin
      crc_r <= is_start(edit_word) ? '0 : crc_nxt;
    end
  end

  // events, in the word of the first fcs byte
  logic first_fcs;
  logic no_trailer_r;
  logic spoiled_r;
  logic not_ready_r;
  logic refused_r;

  assign first_fcs = edit_fcs_lanes_r != '0 && (term_lanes(edit_word) == '0 || edit_fcs_whole_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_trailer_r <= 1'b0;
      spoiled_r    <= 1'b0;
      not_ready_r  <= 1'b0;
      refused_r    <= 1'b0;
    end else begin
      no_trailer_r <= edit_no_trailer_r;
      spoiled_r    <= first_fcs && edit_spoil_r && !edit_not_ready_r;
      not_ready_r  <= first_fcs && edit_not_ready_r;
      refused_r    <= first_fcs && mark_r[EDIT_STAGE];
    end
  end

  assign o_no_trailer = no_trailer_r;
  assign o_spoiled = spoiled_r;
  assign o_spoiled_not_ready = not_ready_r;
  assign o_refused = refused_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_control_lane_kept :
    assert property (@(posedge i_clk) disable iff (in_reset)
      edit_word.ctrl[lane] |-> edited.data[8*lane+:8] == edit_word.data[8*lane+:8]);
    a_edit_in_data :
    assert property (@(posedge i_clk) disable iff (in_reset)
      changed_r[lane] |-> edit_data_lanes_r[lane]);
    a_fields_apart :
    assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(field_hit[lane]));
  end

  // deadlines of the head frame's requests, in words from its start
  localparam int LAYOUT_LEAD = CAPTURE_STAGE - 1;

  // with a trailer the addend reaches the compensation octets in eight cycles at 4 lanes and in
  // six at 8 lanes, which picks the carry late
  localparam int TRAILER_ADDEND_LEAD = LANES == 8 ? 4 : 2;

  logic head_late_r;
  logic head_late;

  assign head_late = in_start ? start_at_4(in_word) : head_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_late_r <= 1'b0;
    end else begin
      head_late_r <= head_late;
    end
  end

  function automatic index_t word_of(input fz_edit_off_t offset, input logic late);
    return index_t'((OFFSET_W'(offset) + OFFSET_W'(8) + (late ? OFFSET_W'(MIDDLE) : OFFSET_W'(0)))
        >> LANE_BITS);
  endfunction

  logic   head_known;
  logic   head_csum;
  logic   head_trailer;
  logic   head_ovr;
  index_t head_corr_word;
  index_t head_ovr_word;
  index_t head_csum_word;
  index_t head_trailer_word;
  index_t layout_corr_word;
  index_t layout_csum_word;
  index_t layout_trailer_word;
  logic   layout_late;
  logic   layout_changed;
  logic   addend_late;
  logic   apply_late;
  logic   ovr_late;

  assign head_known = head_own && slot_layout_valid[head_tag] && !in_start;
  assign head_csum = slot_layout[head_tag].csum != CSUM_NONE;
  assign head_trailer = slot_layout[head_tag].csum == CSUM_IPV6 && slot_layout[head_tag].trailer;
  assign head_ovr = i_ovr_valid || slot_ovr_write[head_tag];
  assign head_corr_word = word_of(slot_layout[head_tag].corr_off, head_late);
  assign head_ovr_word = word_of(slot_layout[head_tag].ovr_off, head_late);
  assign head_csum_word = word_of(slot_layout[head_tag].csum_off, head_late);
  assign head_trailer_word = word_of(slot_layout[head_tag].trailer_off, head_late);
  assign layout_corr_word = word_of(i_layout.corr_off, head_late);
  assign layout_csum_word = word_of(i_layout.csum_off, head_late);
  assign layout_trailer_word = word_of(i_layout.trailer_off, head_late);

  assign layout_late = !in_start && (head_index > layout_corr_word + index_t'(LAYOUT_LEAD)
      || (i_layout.csum != CSUM_NONE && head_index > layout_csum_word + index_t'(LAYOUT_LEAD)));
  assign layout_changed = i_layout.csum != slot_layout[head_tag].csum
      || i_layout.csum_off != slot_layout[head_tag].csum_off
      || i_layout.corr_off != slot_layout[head_tag].corr_off
      || i_layout.ovr_off != slot_layout[head_tag].ovr_off;
  assign addend_late = head_index > head_corr_word + index_t'(8) || (head_csum && !i_ovr_valid
      && !slot_ovr_write[head_tag] && head_index > head_csum_word + index_t'(6))
      || (head_trailer && head_ovr && head_index > head_trailer_word + index_t'(TRAILER_ADDEND_LEAD));
  assign apply_late = head_index > head_corr_word + index_t'(10)
      || (head_csum && head_index > head_csum_word + index_t'(10))
      || (head_trailer && head_ovr && head_index > head_trailer_word + index_t'(4));
  assign ovr_late = head_index > head_ovr_word + index_t'(10)
      || (head_csum && head_index > head_csum_word + index_t'(10))
      || (head_trailer && head_index > head_trailer_word + index_t'(4));

  // a frame without a set ignores its requests, so their deadlines do not apply
  a_layout_in_time :
  assert property (@(posedge i_clk) disable iff (in_reset)
    i_layout_valid && head_own && !head_known |-> !layout_late);
  a_layout_kept :
  assert property (@(posedge i_clk) disable iff (in_reset)
    i_layout_valid && head_known |-> !layout_changed);
  a_trailer_in_time :
  assert property (@(posedge i_clk) disable iff (in_reset)
    i_layout_valid && i_layout.trailer && head_own && !in_start
      |-> head_index <= layout_trailer_word + index_t'(LAYOUT_LEAD));
  a_addend_in_time :
  assert property (@(posedge i_clk) disable iff (in_reset)
    i_corr_valid && head_known |-> !addend_late);
  a_apply_in_time :
  assert property (@(posedge i_clk) disable iff (in_reset)
    i_corr_apply && head_known |-> !apply_late);
  a_ovr_in_time :
  assert property (@(posedge i_clk) disable iff (in_reset) i_ovr_valid && head_known |-> !ovr_late);

  function automatic logic [8*LANES-1:0] control_bits(input logic [LANES-1:0] ctrl);
    logic [8*LANES-1:0] bits;
    for (int lane = 0; lane < LANES; lane++) begin
      bits[8*lane+:8] = {8{ctrl[lane]}};
    end
    return bits;
  endfunction

  // words taken at the input, a line of its own cleared by reset
  word_t [DEPTH:1] taken_r;
  logic past_rst_n_r;

  always_ff @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      taken_r <= {DEPTH{IDLE_WORD}};
    end else begin
      taken_r <= {taken_r[DEPTH-1:1], in_word};
    end
  end

  a_framing_kept :
  assert property (@(posedge i_clk) past_rst_n_r && i_rst_n
      |-> line_r[DEPTH].ctrl == taken_r[DEPTH].ctrl && (line_r[DEPTH].data & control_bits(
      line_r[DEPTH].ctrl
  )) == (taken_r[DEPTH].data & control_bits(
      line_r[DEPTH].ctrl
  )))
  else $error("fz_edit: control lane or character changed");

  // frames numbered at their start, each with whether it has had a request and an edit request
  // while it was the head; with a start in every cycle, 16 numbers outlast the line
  logic                request_any;
  logic                check_open_r;
  logic                check_in_frame;
  logic                check_shared;
  logic [    3:0]      frame_head_r;
  logic [    3:0]      frame_head;
  logic [   15:0]      frame_requested_r;
  logic [   15:0]      frame_edited_r;
  logic [DEPTH:1][3:0] frame_r;
  logic [DEPTH:1]      gap_r;
  logic [    3:0]      out_frame_r;
  logic                out_requested;
  logic                out_edited;
  int                  unrequested_frames;
  int                  unedited_frames;

  assign request_any = i_layout_valid || i_corr_valid || edit_request;
  assign frame_head = in_start ? frame_head_r + 4'd1 : frame_head_r;
  assign check_in_frame = in_start || check_open_r;
  assign check_shared = start_at_4(in_word) && !start_at_0(in_word) && check_open_r;
  assign out_requested = frame_requested_r[frame_r[DEPTH]];
  assign out_edited = frame_edited_r[frame_r[DEPTH]];

  // frames in the line at reset stay marked as requested, so they are not checked
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_open_r      <= 1'b0;
      frame_head_r      <= '0;
      frame_requested_r <= '1;
      frame_edited_r    <= '1;
      frame_r           <= '0;
      gap_r             <= '1;
      out_frame_r       <= '0;
    end else begin
      check_open_r <= open_after(in_word, check_open_r);
      frame_head_r <= frame_head;
      for (int frame = 0; frame < 16; frame++) begin
        if (4'(frame) == frame_head) begin
          frame_requested_r[frame] <= request_any || (frame_requested_r[frame] && !in_start);
          frame_edited_r[frame] <= edit_request || (frame_edited_r[frame] && !in_start);
        end
      end
      frame_r     <= {frame_r[DEPTH-1:1], check_shared ? frame_head_r : frame_head};
      gap_r       <= {gap_r[DEPTH-1:1], !check_in_frame};
      out_frame_r <= frame_r[DEPTH];
    end
  end

  a_no_edit_delay :
  assert property (@(posedge i_clk) past_rst_n_r && i_rst_n && (gap_r[DEPTH] || !out_edited)
      |-> o_word == taken_r[DEPTH])
  else $error("fz_edit: word of a gap or of a frame with no edit request changed or moved");

  a_unrequested_kept :
  assert property (@(posedge i_clk) past_rst_n_r && i_rst_n && !out_requested
      |-> o_word == taken_r[DEPTH])
  else $error("fz_edit: word of a frame with no request changed");

  // words that hold one set, and the head frame if it holds one, are all of one frame
  logic sets_apart;

  always_comb begin
    sets_apart = 1'b1;
    for (int stage = 1; stage <= SELECT_STAGE; stage++) begin
      if (own[stage] && head_own && tag[stage] == head_tag && frame_r[stage] != frame_head) begin
        sets_apart = 1'b0;
      end
      for (int other = stage + 1; other <= SELECT_STAGE; other++) begin
        if (own[stage] && own[other] && tag[stage] == tag[other]
            && frame_r[stage] != frame_r[other]) begin
          sets_apart = 1'b0;
        end
      end
    end
  end

  a_sets_apart :
  assert property (@(posedge i_clk) disable iff (in_reset) sets_apart)
  else $error("fz_edit: one request set held by two frames");

  // frames whose every word the two checks above took, counted as the frame's number leaves
  initial begin
    unrequested_frames = 0;
    unedited_frames = 0;
  end

  always @(posedge i_clk) begin
    if (past_rst_n_r && i_rst_n && frame_r[DEPTH] != out_frame_r) begin
      if (!frame_requested_r[out_frame_r]) begin
        unrequested_frames <= unrequested_frames + 1;
      end
      if (!frame_edited_r[out_frame_r]) begin
        unedited_frames <= unedited_frames + 1;
      end
    end
  end

  final
    $display(
        "fz_edit: %m checked %0d frames with no edit request and %0d frames with no request",
        unedited_frames,
        unrequested_frames
    );
`endif

endmodule
