package fz_xchg_pkg;

  import fz_pkg::*;

  // schedule and queues
  localparam int SLOT_CYCLES = 8;
  localparam int FOLLOW_UP_CREDITS = 8;
  localparam int LOOKUPS_OUTSTANDING = 4;
  localparam int DESC_DEPTH = 4;
  localparam int MEAS_DEPTH = 16;
  localparam logic [7:0] LOG_INTERVAL_DELAY_REQ = 8'h7F;

  // one-way terms saturate here, in 2^-16 ns
  localparam int TERM_W = 63;
  localparam int SEC_DIFF_LIMIT = 32767;

  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
  } fz_body_ts_t;

  typedef enum logic [1:0] {
    HALF_EMPTY    = 2'd0,
    HALF_WAITING  = 2'd1,
    HALF_COMPLETE = 2'd2
  } fz_half_e;

  // context row
  typedef struct packed {
    fz_role_e    role;
    logic [31:0] sync_due;
    logic [31:0] delay_req_due;
    logic [15:0] sync_seq;
    logic [15:0] delay_req_seq;

    logic        last_valid;
    logic [15:0] last_seq;
    logic [3:0]  pending_age;

    fz_half_e    sync_half;
    fz_ts_t      t2;
    fz_epoch_t   t2_epoch;
    fz_corr_t    sync_corr;
    fz_body_ts_t t1;
    fz_corr_t    follow_up_corr;

    logic        early_valid;
    logic [15:0] early_seq;
    fz_body_ts_t early_origin;
    fz_corr_t    early_corr;

    logic        out_valid;
    logic [15:0] out_seq;
    logic        t3_valid;
    fz_ts_t      t3;
    fz_epoch_t   t3_epoch;
    logic        resp_valid;
    fz_body_ts_t t4;
    fz_corr_t    resp_corr;
  } fz_xchg_ctx_t;

  // store result for a delay request
  typedef struct packed {
    fz_port_t     port;
    fz_tb_t       tb;
    logic [15:0]  sequence_id;
    logic         hit;
    fz_ts_entry_t entry;
  } fz_xchg_t3_t;

  // operands of one one-way term: (a - b) - c1 - c2 + adjust
  typedef struct packed {
    fz_ts_t             a;
    fz_ts_t             b;
    fz_corr_t           c1;
    fz_corr_t           c2;
    logic signed [32:0] adjust;
  } fz_term_in_t;

  typedef struct packed {
    fz_tb_t         tb;
    fz_meas_kind_e  kind;
    fz_epoch_t      epoch;
    fz_term_in_t    master_to_slave;
    fz_term_in_t    slave_to_master;
    fz_link_delay_t link_delay;
  } fz_xchg_job_t;

  // serial-number order modulo 2^16
  function automatic logic fz_seq_ahead(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] diff;
    diff = a - b;
    return (diff != 16'd0) && !diff[15];
  endfunction

  function automatic fz_ts_t fz_body_to_ts(input fz_body_ts_t value);
    return '{sec: value.sec, ns: value.ns, frac: 16'd0};
  endfunction

endpackage
