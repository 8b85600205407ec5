module fz_edit
  import fz_pkg::*;
  import fz_util_pkg::*;
#(
    parameter bit USE_IPV6 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // xgmii in and out, 12 cycles apart
    input  fz_xgmii_t i_word,
    output fz_xgmii_t o_word,

    // requests for the frame whose start was last at the input
    input logic                   i_layout_valid,
    input fz_edit_layout_t        i_layout,
    input logic                   i_corr_valid,
    input fz_corr_t               i_corr_addend,
    input logic                   i_corr_apply,
    input logic                   i_ovr_valid,
    input logic            [79:0] i_ovr_value,
    input logic                   i_spoil,

    // events
    output logic o_no_trailer,
    output logic o_spoiled
);

  localparam int DEPTH = SHIM_LATENCY;
  localparam int CAPTURE_STAGE = 2;
  localparam int EDIT_STAGE = DEPTH - 1;
  localparam int LANES = 4;
  localparam int SLOTS = 2;
  localparam int INDEX_W = 10;
  localparam int OFFSET_W = EDIT_OFF_W + 1;
  localparam int CORR_BYTES = 8;
  localparam int CSUM_BYTES = 2;
  localparam fz_xgmii_t XGMII_ERROR_WORD = '{data: 32'hFEFE_FEFE, ctrl: 4'hF};

  typedef logic [INDEX_W-1:0] index_t;

  function automatic logic is_start(input fz_xgmii_t word);
    return word.ctrl[0] && word.data[7:0] == XGMII_START;
  endfunction

  function automatic logic [LANES-1:0] term_lanes(input fz_xgmii_t word);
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

  // input after reset
  logic      skip_r;
  logic      skip_nxt;
  fz_xgmii_t in_word;
  logic      in_start;

  always_comb begin
    in_word  = i_word;
    skip_nxt = skip_r && !is_start(i_word);
    if (skip_nxt) begin
      in_word = XGMII_IDLE_WORD;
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

  // head frame
  logic   head_tag_r;
  logic   head_tag;
  index_t head_index_r;
  index_t head_index;

  assign head_tag   = in_start ? ~head_tag_r : head_tag_r;
  assign head_index = in_start ? '0 : next_index(head_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_tag_r   <= 1'b0;
      head_index_r <= '1;
    end else begin
      head_tag_r   <= head_tag;
      head_index_r <= head_index;
    end
  end

  // delay line, output register last
  fz_xgmii_t [DEPTH:1] line_r;
  logic      [DEPTH:1] tag_r;
  fz_xgmii_t           edited;
  logic                out_open_r;
  logic                out_open;
  logic                out_start;
  logic                out_term;

  assign out_start = is_start(line_r[DEPTH]);
  assign out_term  = term_lanes(line_r[DEPTH]) != '0;
  assign out_open  = (out_start || out_open_r) && !out_term;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r[DEPTH-1:1] <= {(DEPTH - 1) {XGMII_IDLE_WORD}};
      line_r[DEPTH]     <= out_open ? XGMII_ERROR_WORD : XGMII_IDLE_WORD;
      tag_r             <= '0;
      out_open_r        <= 1'b0;
    end else begin
      line_r     <= {edited, line_r[DEPTH-2:1], in_word};
      tag_r      <= {tag_r[DEPTH-1:1], head_tag};
      out_open_r <= out_open;
    end
  end

  assign o_word = line_r[DEPTH];

  // frame positions at the capture and edit stages
  logic   capture_open_r;
  index_t capture_index_r;
  logic   edit_open_r;
  index_t edit_index_r;
  logic   capture_in_frame;
  logic   edit_in_frame;

  assign capture_in_frame = is_start(line_r[CAPTURE_STAGE]) || capture_open_r;
  assign edit_in_frame = is_start(line_r[EDIT_STAGE]) || edit_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_open_r  <= 1'b0;
      capture_index_r <= '1;
      edit_open_r     <= 1'b0;
      edit_index_r    <= '1;
    end else begin
      capture_open_r  <= capture_in_frame && term_lanes(line_r[CAPTURE_STAGE]) == '0;
      capture_index_r <= is_start(line_r[CAPTURE_STAGE-1]) ? '0 : next_index(capture_index_r);
      edit_open_r     <= edit_in_frame && term_lanes(line_r[EDIT_STAGE]) == '0;
      edit_index_r    <= is_start(line_r[EDIT_STAGE-1]) ? '0 : next_index(edit_index_r);
    end
  end

  // per-frame request slots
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
  logic            [OFFSET_W-1:0]       capture_offset;
  logic            [   LANES-1:0]       capture_term;
  logic                                 capture_end;
  logic            [OFFSET_W-1:0]       capture_end_offset;

  assign capture_offset = {capture_index_r, 2'b00} - OFFSET_W'(8);
  assign capture_term = term_lanes(line_r[CAPTURE_STAGE]);
  assign capture_end = capture_term != '0 && capture_index_r >= index_t'(2);
  assign capture_end_offset = capture_offset + OFFSET_W'($countones(before_term(capture_term)));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic head;
    assign head = head_tag == 1'(slot);

    fz_edit_frame #(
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
        .i_capture           (capture_in_frame && tag_r[CAPTURE_STAGE] == 1'(slot)),
        .i_capture_offset    (capture_offset),
        .i_capture_data      (line_r[CAPTURE_STAGE].data),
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
        .o_spoil             (slot_spoil[slot])
    );
  end

  // lanes of the word entering the edit stage, decoded a cycle ahead
  fz_edit_off_t                     next_corr_off;
  fz_edit_off_t                     next_ovr_off;
  fz_edit_off_t                     next_csum_off;
  fz_edit_off_t                     next_trailer_off;
  fz_xgmii_t                        next_word;
  logic                             next_start;
  logic                             next_in_frame;
  index_t                           next_index_value;
  logic         [   LANES-1:0]      next_term;
  logic         [   LANES-1:0]      after_term;
  logic         [OFFSET_W-1:0]      next_offset;
  logic         [   LANES-1:0]      data_lanes;
  logic         [   LANES-1:0]      fcs_lanes;
  logic         [   LANES-1:0][1:0] fcs_byte;
  logic         [   LANES-1:0][7:0] corr_select;
  logic         [   LANES-1:0][9:0] ovr_select;
  logic         [   LANES-1:0][1:0] csum_select;
  logic         [   LANES-1:0][1:0] trailer_select;
  logic         [   LANES-1:0]      data_lanes_r;
  logic         [   LANES-1:0]      fcs_lanes_r;
  logic         [   LANES-1:0][1:0] fcs_byte_r;
  logic         [   LANES-1:0][7:0] corr_select_r;
  logic         [   LANES-1:0][9:0] ovr_select_r;
  logic         [   LANES-1:0][1:0] csum_select_r;
  logic         [   LANES-1:0][1:0] trailer_select_r;
  logic                             first_ovr_r;

  assign next_word = line_r[EDIT_STAGE-1];
  assign next_start = is_start(next_word);
  assign next_in_frame = next_start || (edit_in_frame && term_lanes(line_r[EDIT_STAGE]) == '0);
  assign next_index_value = next_start ? '0 : next_index(edit_index_r);
  assign next_term = term_lanes(next_word);
  assign after_term = term_lanes(line_r[EDIT_STAGE-2]);
  assign next_offset = {next_index_value, 2'b00} - OFFSET_W'(8);
  assign next_corr_off = slot_layout[tag_r[EDIT_STAGE-1]].corr_off;
  assign next_ovr_off = slot_layout[tag_r[EDIT_STAGE-1]].ovr_off;
  assign next_csum_off = slot_layout[tag_r[EDIT_STAGE-1]].csum_off;
  assign next_trailer_off = slot_layout[tag_r[EDIT_STAGE-1]].trailer_off;

  // the fcs is the four bytes before the terminate, which is in this word or the one after
  always_comb begin
    data_lanes = '0;
    fcs_lanes  = '0;
    fcs_byte   = '0;
    if (next_in_frame && next_index_value >= index_t'(2)) begin
      if (next_term != '0) begin
        fcs_lanes = before_term(next_term);
        for (int lane = 0; lane < LANES; lane++) begin
          fcs_byte[lane] = 2'(lane - $countones(before_term(next_term)) + LANES);
        end
      end else if (after_term != '0) begin
        data_lanes = before_term(after_term);
        fcs_lanes  = ~data_lanes;
        for (int lane = 0; lane < LANES; lane++) begin
          fcs_byte[lane] = 2'(lane - $countones(data_lanes));
        end
      end else begin
        data_lanes = '1;
      end
    end
  end

  // which field byte each data lane would take
  always_comb begin
    corr_select = '0;
    ovr_select = '0;
    csum_select = '0;
    trailer_select = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [OFFSET_W-1:0] offset;
      logic [OFFSET_W-1:0] corr_index;
      logic [OFFSET_W-1:0] ovr_index;
      logic [OFFSET_W-1:0] csum_index;
      logic [OFFSET_W-1:0] trailer_index;
      offset = next_offset + OFFSET_W'(lane);
      corr_index = offset - OFFSET_W'(next_corr_off);
      ovr_index = offset - OFFSET_W'(next_ovr_off);
      csum_index = offset - OFFSET_W'(next_csum_off);
      trailer_index = offset - OFFSET_W'(next_trailer_off);
      if (data_lanes[lane] && !next_word.ctrl[lane] && slot_layout_valid[tag_r[EDIT_STAGE-1]]) begin
        for (int i = 0; i < CORR_BYTES; i++) begin
          corr_select[lane][i] = corr_index == OFFSET_W'(i);
        end
        for (int i = 0; i < EDIT_OVR_BYTES; i++) begin
          ovr_select[lane][i] = ovr_index == OFFSET_W'(i);
        end
        for (int i = 0; i < CSUM_BYTES; i++) begin
          csum_select[lane][i] = csum_index == OFFSET_W'(i);
          trailer_select[lane][i] = trailer_index == OFFSET_W'(i);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_lanes_r     <= '0;
      fcs_lanes_r      <= '0;
      fcs_byte_r       <= '0;
      corr_select_r    <= '0;
      ovr_select_r     <= '0;
      csum_select_r    <= '0;
      trailer_select_r <= '0;
      first_ovr_r      <= 1'b0;
    end else begin
      data_lanes_r <= data_lanes;
      fcs_lanes_r <= fcs_lanes;
      fcs_byte_r <= fcs_byte;
      corr_select_r <= corr_select;
      ovr_select_r <= ovr_select;
      csum_select_r <= csum_select;
      trailer_select_r <= trailer_select;
      first_ovr_r <= ovr_select[0][0] || ovr_select[1][0] || ovr_select[2][0] || ovr_select[3][0];
    end
  end

  // field edits
  fz_xgmii_t             edit_word;
  logic                  edit_tag;
  logic      [LANES-1:0] changed;
  logic      [     31:0] crc_r;
  logic      [     31:0] crc_nxt;
  logic      [     31:0] fcs_mask;
  logic      [     31:0] difference;

  assign edit_word = line_r[EDIT_STAGE];
  assign edit_tag  = tag_r[EDIT_STAGE];

  always_comb begin
    edited  = edit_word;
    changed = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 0; i < CORR_BYTES; i++) begin
        if (slot_corr_write[edit_tag] && corr_select_r[lane][i]) begin
          edited.data[8*lane+:8] = slot_corr[edit_tag][8*(CORR_BYTES-1-i)+:8];
          changed[lane] = 1'b1;
        end
      end
      for (int i = 0; i < EDIT_OVR_BYTES; i++) begin
        if (slot_ovr_write[edit_tag] && ovr_select_r[lane][i]) begin
          edited.data[8*lane+:8] = slot_ovr[edit_tag][8*(EDIT_OVR_BYTES-1-i)+:8];
          changed[lane] = 1'b1;
        end
      end
      for (int i = 0; i < CSUM_BYTES; i++) begin
        if (slot_csum_write[edit_tag] && csum_select_r[lane][i]) begin
          edited.data[8*lane+:8] = slot_csum[edit_tag][8*(CSUM_BYTES-1-i)+:8];
          changed[lane] = 1'b1;
        end
        if (slot_trailer_write[edit_tag] && trailer_select_r[lane][i]) begin
          edited.data[8*lane+:8] = slot_trailer[edit_tag][8*(CSUM_BYTES-1-i)+:8];
          changed[lane] = 1'b1;
        end
      end
    end

    // fcs of the edited data, spoiled on request
    // one flat crc per byte count, so no byte step waits on the select of the one before
    difference = edited.data ^ edit_word.data;
    unique case (data_lanes_r)
      4'b0001: crc_nxt = fz_crc32_step(crc_r, {32'h0, difference}, 4'd1);
      4'b0011: crc_nxt = fz_crc32_step(crc_r, {32'h0, difference}, 4'd2);
      4'b0111: crc_nxt = fz_crc32_step(crc_r, {32'h0, difference}, 4'd3);
      4'b1111: crc_nxt = fz_crc32_step(crc_r, {32'h0, difference}, 4'd4);
      default: crc_nxt = crc_r;
    endcase
    fcs_mask = crc_nxt ^ (slot_spoil[edit_tag] ? 32'hFFFF_FFFF : 32'h0);
    for (int lane = 0; lane < LANES; lane++) begin
      if (fcs_lanes_r[lane] && !edit_word.ctrl[lane]) begin
        edited.data[8*lane+:8] = edit_word.data[8*lane+:8] ^ fcs_mask[8*fcs_byte_r[lane]+:8];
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

  // events
  logic first_fcs;
  logic no_trailer_r;
  logic spoiled_r;

  assign first_fcs = fcs_lanes_r != '0 && term_lanes(edit_word) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_trailer_r <= 1'b0;
      spoiled_r    <= 1'b0;
    end else begin
      no_trailer_r <= first_ovr_r && slot_ovr_write[edit_tag] && slot_no_trailer[edit_tag];
      spoiled_r    <= first_fcs && slot_spoil[edit_tag];
    end
  end

  assign o_no_trailer = no_trailer_r;
  assign o_spoiled = spoiled_r;

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_control_lane_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      edit_word.ctrl[lane] |-> edited.data[8*lane+:8] == edit_word.data[8*lane+:8]);
    a_edit_in_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) changed[lane] |-> data_lanes_r[lane]);
  end

  // deadlines of the head frame's requests, in words from its start
  function automatic index_t word_of(input fz_edit_off_t offset);
    return index_t'(2) + index_t'(offset >> 2);
  endfunction

  logic   head_known;
  logic   head_csum;
  index_t head_corr_word;
  index_t head_ovr_word;
  index_t head_csum_word;
  index_t layout_corr_word;
  index_t layout_csum_word;
  index_t layout_trailer_word;
  logic   layout_late;
  logic   layout_changed;
  logic   addend_late;
  logic   apply_late;
  logic   ovr_late;

  assign head_known = slot_layout_valid[head_tag] && !in_start;
  assign head_csum = slot_layout[head_tag].csum != CSUM_NONE;
  assign head_corr_word = word_of(slot_layout[head_tag].corr_off);
  assign head_ovr_word = word_of(slot_layout[head_tag].ovr_off);
  assign head_csum_word = word_of(slot_layout[head_tag].csum_off);
  assign layout_corr_word = word_of(i_layout.corr_off);
  assign layout_csum_word = word_of(i_layout.csum_off);
  assign layout_trailer_word = word_of(i_layout.trailer_off);

  assign layout_late = !in_start && (head_index > layout_corr_word + 1'b1
      || (i_layout.csum != CSUM_NONE && head_index > layout_csum_word + 1'b1));
  assign layout_changed = i_layout.csum != slot_layout[head_tag].csum
      || i_layout.csum_off != slot_layout[head_tag].csum_off
      || i_layout.corr_off != slot_layout[head_tag].corr_off
      || i_layout.ovr_off != slot_layout[head_tag].ovr_off;
  assign addend_late = head_index > head_corr_word + index_t'(8) || (head_csum && !i_ovr_valid
      && !slot_ovr_write[head_tag] && head_index > head_csum_word + index_t'(6));
  assign apply_late = head_index > head_corr_word + index_t'(10)
      || (head_csum && head_index > head_csum_word + index_t'(10));
  assign ovr_late = head_index > head_ovr_word + index_t'(10)
      || (head_csum && head_index > head_csum_word + index_t'(10));

  a_layout_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layout_valid && !head_known |-> !layout_late);
  a_layout_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layout_valid && head_known |-> !layout_changed);
  a_trailer_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_layout_valid && i_layout.trailer && !in_start |-> head_index <= layout_trailer_word + 1'b1);
  a_addend_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_corr_valid && head_known |-> !addend_late);
  a_apply_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_corr_apply && head_known |-> !apply_late);
  a_ovr_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ovr_valid && head_known |-> !ovr_late);
`endif

endmodule
