package fz_pkg;

  // sizes
  localparam int MAX_PORTS = 8;
  localparam int NUM_DOMAINS = 4;
  localparam int PORT_W = 3;
  localparam int TB_W = 2;
  // never wraps between resets, so equal epochs mean no phase change lies between two timestamps
  localparam int EPOCH_W = 64;
  localparam int NUM_LOOKUPS = 3;
  localparam int SHIM_LATENCY = 12;
  localparam longint unsigned NS_PER_SEC = 64'd1_000_000_000;

  typedef logic [PORT_W-1:0] fz_port_t;
  typedef logic [TB_W-1:0] fz_tb_t;
  typedef logic [EPOCH_W-1:0] fz_epoch_t;

  // xgmii
  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [7:0] XGMII_SEQ = 8'h9C;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  ctrl;
  } fz_xgmii_t;

  localparam fz_xgmii_t XGMII_IDLE_WORD = '{data: 32'h0707_0707, ctrl: 4'hF};

  // wide ports
  localparam int WIDE_LANES = 8;
  localparam int WIDE_SAMPLE_PERIOD = 16;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  ctrl;
  } fz_xgmii_wide_t;

  localparam fz_xgmii_wide_t XGMII_IDLE_WIDE_WORD = '{data: 64'h0707_0707_0707_0707, ctrl: 8'hFF};

  // ptp constants
  localparam logic [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] UDP_PORT_EVENT = 16'd319;
  localparam logic [15:0] UDP_PORT_GENERAL = 16'd320;

  typedef enum logic [3:0] {
    MSG_SYNC           = 4'h0,
    MSG_DELAY_REQ      = 4'h1,
    MSG_PDELAY_REQ     = 4'h2,
    MSG_PDELAY_RESP    = 4'h3,
    MSG_FOLLOW_UP      = 4'h8,
    MSG_DELAY_RESP     = 4'h9,
    MSG_PDELAY_RESP_FU = 4'hA,
    MSG_ANNOUNCE       = 4'hB,
    MSG_SIGNALING      = 4'hC,
    MSG_MANAGEMENT     = 4'hD
  } fz_msg_type_e;

  // ptp header offsets
  localparam int PTP_OFF_TYPE = 0;
  localparam int PTP_OFF_VERSION = 1;
  localparam int PTP_OFF_LENGTH = 2;
  localparam int PTP_OFF_DOMAIN = 4;
  localparam int PTP_OFF_FLAGS = 6;
  localparam int PTP_OFF_CORRECTION = 8;
  localparam int PTP_OFF_RESERVED = 16;
  localparam int PTP_OFF_SOURCE = 20;
  localparam int PTP_OFF_SEQUENCE = 30;
  localparam int PTP_OFF_CONTROL = 32;
  localparam int PTP_OFF_LOG_INTERVAL = 33;
  localparam int PTP_OFF_BODY = 34;
  localparam int PTP_HEADER_LEN = 34;

  localparam int FLAG_TWO_STEP = 9;

  function automatic logic [15:0] fz_min_msg_len(input logic [3:0] msg_type);
    case (msg_type)
      MSG_SYNC, MSG_DELAY_REQ, MSG_FOLLOW_UP: return 16'd44;
      MSG_PDELAY_REQ, MSG_PDELAY_RESP, MSG_DELAY_RESP, MSG_PDELAY_RESP_FU: return 16'd54;
      MSG_ANNOUNCE: return 16'd64;
      MSG_SIGNALING: return 16'd44;
      MSG_MANAGEMENT: return 16'd48;
      default: return 16'd34;
    endcase
  endfunction

  function automatic logic fz_is_event(input logic [3:0] msg_type);
    return msg_type[3:2] == 2'b00;
  endfunction

  // time
  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } fz_time_t;

  typedef struct packed {
    logic        neg;
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } fz_stime_t;

  typedef struct packed {
    logic [47:0] ns;
    logic [31:0] frac;
  } fz_count_t;

  // a time or count in 32-bit pieces, for the wide domain's copy of the time bus: frac, then ns
  // (or the count's ns[31:0]), seconds[31:0] (or the count's ns[47:32]), seconds[47:32]
  typedef struct packed {
    logic [15:0] p3;
    logic [31:0] p2;
    logic [31:0] p1;
    logic [31:0] p0;
  } fz_wide_value_t;

  typedef struct packed {
    fz_time_t                    free_time;
    fz_count_t                   count;
    fz_time_t [NUM_DOMAINS-1:0]  dom;
    fz_epoch_t [NUM_DOMAINS-1:0] epoch;
  } fz_time_bus_t;

  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [15:0] frac;
  } fz_ts_t;

  typedef logic [63:0] fz_corr_t;

  function automatic fz_ts_t fz_to_ts(input fz_time_t value);
    return '{sec: value.sec, ns: value.ns, frac: value.frac[31:16]};
  endfunction

  function automatic fz_corr_t fz_count_to_corr(input fz_count_t value);
    return {value.ns, value.frac[31:16]};
  endfunction

  // time-base commands
  typedef struct packed {
    fz_time_t           set_value;
    fz_stime_t          step_value;
    logic signed [31:0] rate_word;
    logic signed [63:0] slew_value;
  } fz_tb_shadow_t;

  typedef struct packed {
    logic [NUM_DOMAINS-1:0] set_time;
    logic [NUM_DOMAINS-1:0] step;
    logic [NUM_DOMAINS-1:0] rate;
    logic [NUM_DOMAINS-1:0] slew;
    logic                   snapshot;
  } fz_tb_cmd_t;

  typedef struct packed {
    logic               valid;
    fz_tb_t             tb;
    logic               step;
    logic               rate;
    logic               slew;
    fz_stime_t          step_value;
    logic signed [31:0] rate_word;
    logic signed [63:0] slew_value;
  } fz_servo_cmd_t;

  typedef struct packed {
    fz_time_t                   free_time;
    fz_count_t                  count;
    fz_time_t [NUM_DOMAINS-1:0] dom;
  } fz_snapshot_t;

  // port identity
  typedef struct packed {
    logic [63:0] clock_id;
    logic [15:0] port_num;
  } fz_port_id_t;

  // header walk
  typedef enum logic [1:0] {
    ENCAP_NONE = 2'd0,
    ENCAP_L2   = 2'd1,
    ENCAP_IPV4 = 2'd2,
    ENCAP_IPV6 = 2'd3
  } fz_encap_e;

  typedef struct packed {
    fz_encap_e   encap;
    logic [1:0]  vlans;
    logic        event_port;
    logic [7:0]  udp_off;
    logic [7:0]  ptp_off;
    logic [15:0] ip_len;
    logic [15:0] udp_len;
    logic [15:0] udp_csum;
    logic [3:0]  msg_type;
    logic [3:0]  version;
    logic [15:0] msg_len;
    logic [7:0]  domain;
    logic [15:0] flags;
    fz_corr_t    correction;
    fz_port_id_t source;
    logic [15:0] sequence_id;
    logic [7:0]  log_interval;
  } fz_ptp_hdr_t;

  typedef enum logic [3:0] {
    DROP_NONE      = 4'd0,
    DROP_XGMII     = 4'd1,
    DROP_FCS       = 4'd2,
    DROP_VERSION   = 4'd3,
    DROP_LEN_FRAME = 4'd4,
    DROP_LEN_TYPE  = 4'd5,
    DROP_DOMAIN    = 4'd6,
    DROP_IPV4_OPT  = 4'd7,
    DROP_IPV4_FRAG = 4'd8,
    DROP_UDP_LEN   = 4'd9,
    DROP_IPV6_EXT  = 4'd10
  } fz_drop_e;

  localparam int NUM_DROP = 11;

  // edit engine
  localparam int EDIT_OFF_W = 11;
  localparam int EDIT_OVR_BYTES = 10;

  typedef logic [EDIT_OFF_W-1:0] fz_edit_off_t;

  typedef enum logic [1:0] {
    CSUM_NONE = 2'd0,
    CSUM_IPV4 = 2'd1,
    CSUM_IPV6 = 2'd2
  } fz_csum_e;

  typedef struct packed {
    fz_csum_e     csum;
    fz_edit_off_t csum_off;
    fz_edit_off_t corr_off;
    fz_edit_off_t ovr_off;
    logic         trailer;
    fz_edit_off_t trailer_off;
  } fz_edit_layout_t;

  // timestamp store
  typedef enum logic [1:0] {
    EV_SYNC        = 2'd0,
    EV_DELAY_REQ   = 2'd1,
    EV_PDELAY_REQ  = 2'd2,
    EV_PDELAY_RESP = 2'd3
  } fz_event_e;

  typedef struct packed {
    logic        tx;
    fz_event_e   event_type;
    fz_tb_t      tb;
    logic [15:0] sequence_id;
    fz_port_id_t source;
  } fz_ts_key_t;

  typedef struct packed {
    fz_ts_t    ts;
    fz_epoch_t epoch;
    logic      tc_edit;
    fz_corr_t  count;
  } fz_ts_entry_t;

  typedef enum logic [1:0] {
    CONS_STORE = 2'd0,
    CONS_XCHG  = 2'd1,
    CONS_P2P   = 2'd2,
    CONS_SW    = 2'd3
  } fz_consumer_e;

  typedef struct packed {
    fz_ts_key_t   key;
    fz_ts_entry_t entry;
    fz_consumer_e consumer;
  } fz_ts_insert_t;

  typedef struct packed {
    fz_port_t   port;
    fz_ts_key_t key;
  } fz_ts_lookup_t;

  typedef struct packed {
    logic         hit;
    fz_ts_entry_t entry;
  } fz_ts_result_t;

  typedef struct packed {
    fz_port_t   port;
    fz_ts_key_t key;
  } fz_ts_note_t;

  typedef struct packed {
    fz_port_t     port;
    fz_ts_key_t   key;
    fz_ts_entry_t entry;
  } fz_ts_sw_t;

  // entries in use in one store bank
  localparam int TS_OCCUPANCY_W = 8;
  typedef logic [TS_OCCUPANCY_W-1:0] fz_ts_occupancy_t;

  localparam int LOOKUP_MSG_RX = 0;
  localparam int LOOKUP_XCHG = 1;
  localparam int LOOKUP_P2P = 2;

  // messages from the cpu stream
  typedef struct packed {
    fz_port_t     port;
    fz_tb_t       tb;
    logic [3:0]   msg_type;
    logic [15:0]  sequence_id;
    fz_port_id_t  source;
    logic [15:0]  flags;
    fz_corr_t     correction;
    logic [7:0]   log_interval;
    logic [47:0]  body_sec;
    logic [31:0]  body_ns;
    fz_port_id_t  requesting;
    logic         rx_valid;
    fz_ts_entry_t rx;
  } fz_msg_t;

  // frame descriptors
  typedef enum logic [2:0] {
    GEN_SYNC           = 3'd0,
    GEN_DELAY_REQ      = 3'd1,
    GEN_PDELAY_REQ     = 3'd2,
    GEN_PDELAY_RESP    = 3'd3,
    GEN_FOLLOW_UP      = 3'd4,
    GEN_DELAY_RESP     = 3'd5,
    GEN_PDELAY_RESP_FU = 3'd6
  } fz_gen_kind_e;

  typedef struct packed {
    fz_gen_kind_e kind;
    fz_port_t     port;
    fz_tb_t       tb;
    logic [15:0]  sequence_id;
    logic         two_step;
    logic [7:0]   log_interval;
    fz_corr_t     correction;
    fz_corr_t     count;
    fz_ts_t       timestamp;
    fz_port_id_t  requesting;
  } fz_gen_desc_t;

  // servo measurements
  typedef enum logic [1:0] {
    MEAS_E2E = 2'd0,
    MEAS_P2P = 2'd1,
    MEAS_PPS = 2'd2
  } fz_meas_kind_e;

  typedef struct packed {
    fz_tb_t             tb;
    fz_meas_kind_e      kind;
    fz_epoch_t          epoch;
    logic               saturated;
    logic signed [63:0] master_to_slave;
    logic signed [63:0] slave_to_master;
    logic signed [63:0] delay;
    logic signed [63:0] offset;
  } fz_meas_t;

  // configuration
  typedef enum logic [1:0] {
    ROLE_DISABLED = 2'd0,
    ROLE_MASTER   = 2'd1,
    ROLE_SLAVE    = 2'd2
  } fz_role_e;

  typedef enum logic [1:0] {
    TC_OFF = 2'd0,
    TC_E2E = 2'd1,
    TC_P2P = 2'd2
  } fz_tc_mode_e;

  typedef struct packed {
    fz_role_e    role;
    logic        two_step;
    logic [31:0] sync_interval;
    logic [31:0] sync_phase;
    logic [31:0] delay_req_interval;
    logic [7:0]  log_sync_interval;
    logic [7:0]  log_delay_req_interval;
    logic [3:0]  pending_limit;
    fz_port_id_t parent;
  } fz_ctx_cfg_t;

  typedef struct packed {
    fz_encap_e    encap;
    logic [1:0]   vlans;
    logic [15:0]  outer_tpid;
    logic [15:0]  outer_tci;
    logic [15:0]  inner_tci;
    logic [47:0]  src_mac;
    logic [47:0]  dst_mac;
    logic [47:0]  dst_mac_peer;
    logic [31:0]  ipv4_src;
    logic [31:0]  ipv4_dst;
    logic [31:0]  ipv4_dst_peer;
    logic [127:0] ipv6_src;
    logic [127:0] ipv6_dst;
    logic [127:0] ipv6_dst_peer;
    logic [5:0]   dscp;
    logic [7:0]   ttl;
  } fz_template_t;

  typedef struct packed {
    logic         enable;
    logic         sw_timestamps;
    logic         peer_enable;
    logic         peer_two_step;
    logic [31:0]  pdelay_interval;
    logic [31:0]  rx_latency;
    logic [31:0]  tx_latency;
    logic [31:0]  asymmetry;
    logic [23:0]  rate_period;
    logic [7:0]   rate_burst;
    fz_template_t template_hdr;
  } fz_port_cfg_t;

  typedef struct packed {
    logic [6:0]  window;
    logic [4:0]  interval_log2;
    logic [15:0] kp;
    logic [15:0] ki;
    logic [31:0] gate;
    logic [31:0] step_threshold;
    logic [31:0] slew_threshold;
    logic [15:0] lock_threshold;
    logic [31:0] holdover_timeout;
  } fz_servo_cfg_t;

  typedef struct packed {
    logic          map_valid;
    logic [7:0]    domain;
    fz_tc_mode_e   tc_mode;
    logic          servo_enable;
    logic          source_pps;
    fz_port_t      source_port;
    logic [30:0]   slew_bound;
    fz_servo_cfg_t servo;
    logic          pps_enable;
    logic [29:0]   pps_compensation;
    logic [31:0]   pps_width;
  } fz_tb_cfg_t;

  typedef struct packed {
    logic [63:0] clock_id;
    logic [15:0] age_tick;
    logic [3:0]  age_limit;
    logic [31:0] drain_cycles;
    logic [31:0] follow_up_timeout;
    logic        pps_in_enable;
    logic [1:0]  event_enable;
    logic [7:0]  pps_filter;
    logic [29:0] pps_window;
    logic [31:0] pps_in_delay;
  } fz_global_cfg_t;

  typedef struct packed {
    fz_global_cfg_t                               global_cfg;
    fz_tb_cfg_t [NUM_DOMAINS-1:0]                 tb;
    fz_port_cfg_t [MAX_PORTS-1:0]                 port;
    fz_ctx_cfg_t [MAX_PORTS-1:0][NUM_DOMAINS-1:0] ctx;
  } fz_cfg_t;

  typedef struct packed {
    logic                   all;
    logic [NUM_DOMAINS-1:0] tb;
  } fz_drain_t;

  // peer link delay, signed, 2^-16 ns, saturated at 1 ms either way
  localparam int LINK_DELAY_W = 40;
  typedef logic signed [LINK_DELAY_W-1:0] fz_link_delay_t;
  localparam fz_link_delay_t LINK_DELAY_LIMIT = 40'sd65_536_000_000;
  localparam int RESULT_COUNT_W = 8;
  typedef logic [RESULT_COUNT_W-1:0] fz_result_count_t;

  // peer-delay discards of one port
  typedef struct packed {
    logic body_discard;
    logic foreign;
    logic follow_up_duplicate;
    logic follow_up_late;
    logic follow_up_lost;
    logic resp_duplicate;
    logic resp_late;
    logic resp_lost;
  } fz_peer_events_t;

  // event pulses for counters
  typedef struct packed {
    logic                tx_edit_refused;
    logic                rx_edit_refused;
    fz_peer_events_t     peer;
    logic [NUM_DROP-1:0] rx_drop;
    logic                ts_duplicate;
    logic                ts_overflow;
    logic                ts_aged;
    logic                sw_rate_drop;
    logic                sw_queue_drop;
    logic                cpu_malformed;
    logic                tx_no_trailer;
    logic                tx_drained;
  } fz_port_events_t;

  typedef struct packed {
    logic servo_cmd_dropped;
    logic epoch_discard;
    logic identity_discard;
    logic ns_range_discard;
    logic follow_up_timeout;
    logic note_overflow;
    logic sw_ts_overflow;
    logic pps_rejected;
    logic event_rejected;
    logic sync_no_ts;
    logic delay_req_no_ts;
  } fz_global_events_t;

  typedef struct packed {
    logic [NUM_DOMAINS-1:0] locked;
    logic [NUM_DOMAINS-1:0] holdover;
    logic [NUM_DOMAINS-1:0] stepped;
  } fz_servo_status_t;

  typedef struct packed {
    fz_epoch_t [NUM_DOMAINS-1:0] epoch;
    logic [1:0]                  source;
    fz_ts_t [NUM_DOMAINS-1:0]    ts;
  } fz_input_ts_t;

endpackage
