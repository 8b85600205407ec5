module fz_rx_ts
  import fz_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit USE_TC = 1'b1,
    parameter bit USE_P2P = 1'b1
) (
    input logic           i_clk,
    input logic           i_rst_n,
    // only this port's fields of the shared structures are read
    /* verilator lint_off UNUSEDSIGNAL */
    input fz_cfg_t        i_cfg,
    input fz_time_bus_t   i_time_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input fz_link_delay_t i_link_delay,

    // start character at the shim input
    input logic i_start,

    // message class from the parser
    input logic        i_type_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input fz_ptp_hdr_t i_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        i_mapped,
    input fz_tb_t      i_tb,
    input logic        i_event,
    input logic        i_header_ok,
    input logic        i_corr_room,

    // end of frame
    input logic i_end,
    input logic i_passed,

    // correction edit
    output logic     o_corr_valid,
    output fz_corr_t o_corr_addend,
    output logic     o_corr_apply,

    // store insertion
    output logic          o_ins_valid,
    output fz_ts_insert_t o_ins
);

  localparam int ADDEND_STAGES = 4;
  localparam int TS_STAGES = 4;
  localparam logic [30:0] NS_WRAP = 31'd1_000_000_000;

  typedef enum logic [1:0] {
    ADDEND_LATENCY,
    ADDEND_ASYMMETRY,
    ADDEND_LINK
  } addend_e;

  // capture vector
  fz_corr_t                    capture_count_r;
  fz_ts_t    [NUM_DOMAINS-1:0] capture_time_r;
  fz_epoch_t [NUM_DOMAINS-1:0] capture_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_count_r <= '0;
      capture_time_r  <= '0;
      capture_epoch_r <= '0;
    end else if (i_start) begin
      capture_count_r <= fz_count_to_corr(i_time_bus.count);
      for (int i = 0; i < NUM_DOMAINS; i++) begin
        capture_time_r[i] <= fz_to_ts(i_time_bus.dom[i]);
      end
      capture_epoch_r <= i_time_bus.epoch;
    end
  end

  // high word less the count and the low word's borrow, in carry-selected halves
  // the sign-extended high word fans out widely, so a full-width carry chain misses the clock
  function automatic logic [31:0] high_less(input logic [31:0] high, input logic [31:0] count,
                                            input logic borrow);
    logic [16:0] low_half;
    logic [15:0] upper_half;
    logic [15:0] upper_half_less;
    low_half = {1'b0, high[15:0]} - {1'b0, count[15:0]} - 17'(borrow);
    upper_half = high[31:16] - count[31:16];
    upper_half_less = high[31:16] + ~count[31:16];
    return {low_half[16] ? upper_half_less : upper_half, low_half[15:0]};
  endfunction

  // addend candidates, amounts added to correctionField
  logic        [ ADDEND_STAGES:1] start_stage_r;
  logic        [            31:0] latency_r;
  logic signed [            33:0] latency_asymmetry_r;
  logic signed [LINK_DELAY_W+1:0] latency_link_r;
  logic        [            32:0] addend_latency_low_r;
  logic        [            32:0] addend_asymmetry_low_r;
  logic        [            32:0] addend_link_low_r;
  logic        [            31:0] latency_asymmetry_high_r;
  logic        [            31:0] latency_link_high_r;
  fz_corr_t                       addend_latency_r;
  fz_corr_t                       addend_asymmetry_r;
  fz_corr_t                       addend_link_r;

  logic signed [            33:0] latency_wide;
  logic signed [            33:0] asymmetry_wide;

  assign latency_wide   = $signed({2'b00, i_cfg.port[PORT].rx_latency});
  assign asymmetry_wide = 34'($signed(i_cfg.port[PORT].asymmetry));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_stage_r <= '0;
    end else begin
      start_stage_r <= {start_stage_r[ADDEND_STAGES-1:1], i_start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_r <= '0;
      latency_asymmetry_r <= '0;
      latency_link_r <= '0;
      addend_latency_low_r <= '0;
      addend_asymmetry_low_r <= '0;
      addend_link_low_r <= '0;
      latency_asymmetry_high_r <= '0;
      latency_link_high_r <= '0;
      addend_latency_r <= '0;
      addend_asymmetry_r <= '0;
      addend_link_r <= '0;
    end else begin
      if (start_stage_r[1]) begin
        latency_r <= i_cfg.port[PORT].rx_latency;
        latency_asymmetry_r <= latency_wide + asymmetry_wide;
      end
      if (start_stage_r[2]) begin
        latency_link_r <= (LINK_DELAY_W + 2)'(latency_asymmetry_r) + (LINK_DELAY_W + 2)'(i_link_delay);
      end
      if (start_stage_r[3]) begin
        addend_latency_low_r <= {1'b0, latency_r} - {1'b0, capture_count_r[31:0]};
        addend_asymmetry_low_r <= {1'b0, latency_asymmetry_r[31:0]} - {1'b0, capture_count_r[31:0]};
        addend_link_low_r <= {1'b0, latency_link_r[31:0]} - {1'b0, capture_count_r[31:0]};
        latency_asymmetry_high_r <= {{30{latency_asymmetry_r[33]}}, latency_asymmetry_r[33:32]};
        latency_link_high_r <= 32'($signed(latency_link_r[LINK_DELAY_W+1:32]));
      end
      if (start_stage_r[4]) begin
        addend_latency_r <= {
          high_less(32'd0, capture_count_r[63:32], addend_latency_low_r[32]),
          addend_latency_low_r[31:0]
        };
        addend_asymmetry_r <= {
          high_less(latency_asymmetry_high_r, capture_count_r[63:32], addend_asymmetry_low_r[32]),
          addend_asymmetry_low_r[31:0]
        };
        addend_link_r <= {
          high_less(latency_link_high_r, capture_count_r[63:32], addend_link_low_r[32]),
          addend_link_low_r[31:0]
        };
      end
    end
  end

  // transparent edit decision
  fz_tc_mode_e tc_mode;
  logic        is_sync;
  logic        is_delay_req;
  logic        edit;
  addend_e     addend_sel;

  assign tc_mode = i_cfg.tb[i_tb].tc_mode;
  assign is_sync = (i_hdr.msg_type == MSG_SYNC);
  assign is_delay_req = (i_hdr.msg_type == MSG_DELAY_REQ);

  always_comb begin
    edit = 1'b0;
    addend_sel = ADDEND_LATENCY;
    if (USE_TC && i_event && i_header_ok) begin
      if (is_sync && tc_mode == TC_P2P) begin
        edit = 1'b1;
        addend_sel = ADDEND_LINK;
      end else if (is_sync && tc_mode == TC_E2E) begin
        edit = 1'b1;
        addend_sel = ADDEND_ASYMMETRY;
      end else if (is_delay_req && tc_mode == TC_E2E) begin
        edit = 1'b1;
      end
    end
  end

  // message class of the frame
  logic     event_r;
  fz_tb_t   tb_r;
  logic     edit_r;
  logic     corr_valid_r;
  logic     corr_apply_r;
  fz_corr_t addend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= 1'b0;
      tb_r <= '0;
      edit_r <= 1'b0;
      corr_valid_r <= 1'b0;
      corr_apply_r <= 1'b0;
      addend_r <= '0;
    end else begin
      corr_valid_r <= i_type_valid && edit;
      corr_apply_r <= i_corr_room && edit_r;
      if (i_type_valid) begin
        event_r <= i_event && i_mapped;
        tb_r <= i_tb;
        edit_r <= edit;
        unique case (addend_sel)
          ADDEND_LINK: addend_r <= addend_link_r;
          ADDEND_ASYMMETRY: addend_r <= addend_asymmetry_r;
          default: addend_r <= addend_latency_r;
        endcase
      end
    end
  end

  // the edit is applied only once four bytes past correctionField have arrived, so that the
  // field never overlaps the fcs of a short frame
  assign o_corr_valid  = corr_valid_r;
  assign o_corr_addend = addend_r;
  assign o_corr_apply  = corr_apply_r;

  // stored count is the amount subtracted
  logic            type_valid_d1_r;
  logic            count_low_stage_r;
  logic     [32:0] count_low_r;
  fz_corr_t        count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      type_valid_d1_r <= 1'b0;
      count_low_stage_r <= 1'b0;
      count_low_r <= '0;
      count_r <= '0;
    end else begin
      type_valid_d1_r   <= i_type_valid;
      count_low_stage_r <= type_valid_d1_r;
      if (type_valid_d1_r) begin
        count_low_r <= {1'b0, ~addend_r[31:0]} + 33'd1;
      end
      if (count_low_stage_r) begin
        count_r <= {~addend_r[63:32] + {31'd0, count_low_r[32]}, count_low_r[31:0]};
      end
    end
  end

  // domain time less the rx latency
  logic      [TS_STAGES:1] ts_stage_r;
  fz_ts_t                  ts_selected_r;
  fz_epoch_t               epoch_r;
  logic                    frac_borrow_r;
  logic      [       15:0] frac_r;
  logic      [       30:0] ns_diff_r;
  logic      [       29:0] ns_r;
  logic                    sec_borrow_r;
  logic      [       31:0] sec_low_r;
  fz_ts_t                  ts_r;
  logic      [       16:0] frac_diff;
  logic      [       30:0] ns_diff;
  logic      [       29:0] ns_fixed;
  logic      [       32:0] sec_low_diff;

  assign frac_diff = {1'b0, ts_selected_r.frac} - {1'b0, latency_r[15:0]};
  // bit 30 of the difference is its sign, because ns stays below 2^30
  assign ns_diff = {1'b0, ts_selected_r.ns} - {15'd0, latency_r[31:16]} - {30'd0, frac_borrow_r};
  assign ns_fixed = ns_diff_r[30] ? 30'(ns_diff_r + NS_WRAP) : 30'(ns_diff_r);
  assign sec_low_diff = {1'b0, ts_selected_r.sec[31:0]} - {32'd0, ns_diff_r[30]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_stage_r <= '0;
      ts_selected_r <= '0;
      epoch_r <= '0;
      frac_borrow_r <= 1'b0;
      frac_r <= '0;
      ns_diff_r <= '0;
      ns_r <= '0;
      sec_borrow_r <= 1'b0;
      sec_low_r <= '0;
      ts_r <= '0;
    end else begin
      ts_stage_r <= {ts_stage_r[TS_STAGES-1:1], i_type_valid};
      if (i_type_valid) begin
        ts_selected_r <= capture_time_r[i_tb];
        epoch_r <= capture_epoch_r[i_tb];
      end
      if (ts_stage_r[1]) begin
        frac_r <= frac_diff[15:0];
        frac_borrow_r <= frac_diff[16];
      end
      if (ts_stage_r[2]) begin
        ns_diff_r <= ns_diff;
      end
      if (ts_stage_r[3]) begin
        ns_r <= ns_fixed;
        sec_low_r <= sec_low_diff[31:0];
        sec_borrow_r <= sec_low_diff[32];
      end
      if (ts_stage_r[4]) begin
        ts_r <= '{
            sec: {ts_selected_r.sec[47:32] - {15'd0, sec_borrow_r}, sec_low_r},
            ns: ns_r,
            frac: frac_r
        };
      end
    end
  end

  // consumer of the timestamp
  fz_msg_type_e msg_type;
  fz_role_e     role;
  logic         consumer;

  assign msg_type = fz_msg_type_e'(i_hdr.msg_type);
  assign role = i_cfg.ctx[PORT][tb_r].role;

  always_comb begin
    consumer = i_cfg.port[PORT].sw_timestamps;
    unique case (msg_type)
      MSG_SYNC: if (role == ROLE_SLAVE) consumer = 1'b1;
      MSG_DELAY_REQ: if (role == ROLE_MASTER) consumer = 1'b1;
      MSG_PDELAY_REQ, MSG_PDELAY_RESP: begin
        if (USE_P2P && i_cfg.port[PORT].peer_enable) consumer = 1'b1;
      end
      default: ;
    endcase
  end

  // insertion
  logic          ins_valid_r;
  fz_ts_insert_t ins_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_valid_r <= 1'b0;
      ins_r <= '0;
    end else begin
      ins_valid_r <= i_passed && event_r && consumer && i_cfg.port[PORT].enable;
      if (i_end) begin
        ins_r <= '{
            key: '{
                tx: 1'b0,
                event_type: fz_event_e'(i_hdr.msg_type[1:0]),
                tb: tb_r,
                sequence_id: i_hdr.sequence_id,
                source: i_hdr.source
            },
            entry: '{ts: ts_r, epoch: epoch_r, tc_edit: edit_r, count: count_r},
            consumer: CONS_STORE
        };
      end
    end
  end

  assign o_ins_valid = ins_valid_r;
  assign o_ins = ins_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  if (!USE_TC) begin : g_no_tc
    a_no_edit_without_tc :
    assert property (@(posedge i_clk) disable iff (in_reset) !o_corr_valid && !o_corr_apply);
  end

  a_ts_normalized :
  assert property (@(posedge i_clk) disable iff (in_reset)
    o_ins_valid |-> o_ins.entry.ts.ns < 30'(NS_PER_SEC));

  a_ins_pipeline_settled :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (i_passed && event_r) |-> (ts_stage_r == '0 && !count_low_stage_r));
`endif

endmodule
