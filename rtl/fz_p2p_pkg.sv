package fz_p2p_pkg;

  import fz_pkg::*;

  // requests are sent in this time base
  localparam fz_tb_t PEER_TB = '0;
  localparam logic [31:0] MIN_INTERVAL = 32'd1024;
  localparam logic [7:0] LOG_INTERVAL_PEER = 8'h7F;

  // queues and tables
  localparam int LOOKUP_DEPTH = 4;
  localparam int RESP_DEPTH = 4;
  localparam int FOLLOW_UP_DEPTH = 4;
  localparam int RECORDS = 2;
  localparam int RECORD_W = $clog2(RECORDS);

  typedef struct packed {
    logic [47:0] sec;
    logic [31:0] ns;
  } fz_p2p_body_t;

  // lookup in flight
  typedef struct packed {
    logic        response;
    fz_port_t    port;
    fz_tb_t      tb;
    logic [15:0] sequence_id;
  } fz_p2p_tag_t;

  // outstanding request of one port
  typedef struct packed {
    logic         active;
    logic         computed;
    logic [15:0]  sequence_id;
    logic         have_t1;
    fz_corr_t     t1;
    logic         have_resp;
    logic         two_step;
    fz_port_id_t  responder;
    fz_corr_t     t4;
    fz_corr_t     resp_correction;
    fz_p2p_body_t t2;
    logic         have_follow_up;
    fz_corr_t     follow_up_correction;
    fz_p2p_body_t t3;
  } fz_p2p_request_t;

  // complete exchange handed to the delay pipeline
  typedef struct packed {
    fz_port_t     port;
    logic         two_step;
    fz_corr_t     t1;
    fz_corr_t     t4;
    fz_corr_t     resp_correction;
    fz_corr_t     follow_up_correction;
    fz_p2p_body_t t2;
    fz_p2p_body_t t3;
  } fz_p2p_exchange_t;

  // pending two-step answer
  typedef struct packed {
    logic        valid;
    fz_tb_t      tb;
    logic [15:0] sequence_id;
    fz_port_id_t requesting;
    fz_corr_t    correction;
    fz_corr_t    rx_count;
  } fz_p2p_record_t;

endpackage
