package fz_regs_pkg;

  typedef logic [15:0] fz_reg_addr_t;

  // global registers
  localparam fz_reg_addr_t REG_ID = 16'h0000;
  localparam fz_reg_addr_t REG_BUILD = 16'h0004;
  localparam fz_reg_addr_t REG_CONTROL = 16'h0008;
  localparam fz_reg_addr_t REG_DRAIN_STATUS = 16'h000C;
  localparam fz_reg_addr_t REG_IRQ_STATUS = 16'h0010;
  localparam fz_reg_addr_t REG_IRQ_ENABLE = 16'h0014;
  localparam fz_reg_addr_t REG_IRQ_PENDING = 16'h0018;
  localparam fz_reg_addr_t REG_CLOCK_ID_HI = 16'h0020;
  localparam fz_reg_addr_t REG_CLOCK_ID_LO = 16'h0024;
  localparam fz_reg_addr_t REG_AGE = 16'h0028;
  localparam fz_reg_addr_t REG_DRAIN_CYCLES = 16'h002C;
  localparam fz_reg_addr_t REG_FOLLOW_UP_TIMEOUT = 16'h0030;
  localparam fz_reg_addr_t REG_PPS_IN_CTRL = 16'h0034;
  localparam fz_reg_addr_t REG_PPS_WINDOW = 16'h0038;
  localparam fz_reg_addr_t REG_PPS_IN_DELAY = 16'h003C;
  localparam fz_reg_addr_t REG_TB_COMMAND = 16'h0040;
  localparam fz_reg_addr_t REG_TB_STATUS = 16'h0044;
  localparam fz_reg_addr_t REG_SNAP_FREE_SEC_HI = 16'h0050;
  localparam fz_reg_addr_t REG_SNAP_FREE_SEC_LO = 16'h0054;
  localparam fz_reg_addr_t REG_SNAP_FREE_NS = 16'h0058;
  localparam fz_reg_addr_t REG_SNAP_FREE_FRAC = 16'h005C;
  localparam fz_reg_addr_t REG_SNAP_COUNT_NS_HI = 16'h0060;
  localparam fz_reg_addr_t REG_SNAP_COUNT_NS_LO = 16'h0064;
  localparam fz_reg_addr_t REG_SNAP_COUNT_FRAC = 16'h0068;
  localparam fz_reg_addr_t REG_SWQ_DATA = 16'h0080;
  localparam fz_reg_addr_t REG_SWQ_STATUS = 16'h0084;
  localparam fz_reg_addr_t REG_SW_TS = 16'h0090;
  localparam int SW_TS_WORDS = 11;
  localparam fz_reg_addr_t REG_SWTX_SEND = 16'h0100;
  localparam fz_reg_addr_t REG_SWTX_STATUS = 16'h0104;
  localparam fz_reg_addr_t REG_INPUT_TS = 16'h0140;
  localparam int INPUT_TS_WORDS = 21;

  // blocks
  localparam fz_reg_addr_t TB_BASE = 16'h0400;
  localparam int TB_STRIDE = 'h80;
  localparam fz_reg_addr_t PORT_BASE = 16'h0800;
  localparam int PORT_STRIDE = 'h80;
  localparam fz_reg_addr_t CTX_BASE = 16'h0C00;
  localparam int CTX_STRIDE = 'h20;
  localparam fz_reg_addr_t PORT_COUNTER_BASE = 16'h1000;
  localparam int PORT_COUNTER_STRIDE = 'h80;
  localparam fz_reg_addr_t GLOBAL_COUNTER_BASE = 16'h1400;
  localparam fz_reg_addr_t STORE_STATUS_BASE = 16'h1480;
  localparam fz_reg_addr_t SWTX_BASE = 16'h8000;

  // time base offsets
  localparam logic [6:0] TB_MAP = 7'h00;
  localparam logic [6:0] TB_TC_MODE = 7'h04;
  localparam logic [6:0] TB_SERVO_CTRL = 7'h08;
  localparam logic [6:0] TB_SERVO_GAIN = 7'h0C;
  localparam logic [6:0] TB_SERVO_GATE = 7'h10;
  localparam logic [6:0] TB_STEP_THRESHOLD = 7'h14;
  localparam logic [6:0] TB_SLEW_THRESHOLD = 7'h18;
  localparam logic [6:0] TB_LOCK_THRESHOLD = 7'h1C;
  localparam logic [6:0] TB_HOLDOVER_TIMEOUT = 7'h20;
  localparam logic [6:0] TB_SLEW_BOUND = 7'h24;
  localparam logic [6:0] TB_PPS_CTRL = 7'h28;
  localparam logic [6:0] TB_PPS_COMPENSATION = 7'h2C;
  localparam logic [6:0] TB_PPS_WIDTH = 7'h30;
  localparam logic [6:0] TB_EPOCH_LO = 7'h34;
  localparam logic [6:0] TB_EPOCH_HI = 7'h38;
  localparam logic [6:0] TB_SET_SEC_HI = 7'h40;
  localparam logic [6:0] TB_SET_SEC_LO = 7'h44;
  localparam logic [6:0] TB_SET_NS = 7'h48;
  localparam logic [6:0] TB_SET_FRAC = 7'h4C;
  localparam logic [6:0] TB_STEP_SEC_HI = 7'h50;
  localparam logic [6:0] TB_STEP_SEC_LO = 7'h54;
  localparam logic [6:0] TB_STEP_NS = 7'h58;
  localparam logic [6:0] TB_STEP_FRAC = 7'h5C;
  localparam logic [6:0] TB_RATE = 7'h60;
  localparam logic [6:0] TB_SLEW_HI = 7'h64;
  localparam logic [6:0] TB_SLEW_LO = 7'h68;
  localparam logic [6:0] TB_SNAP_SEC_HI = 7'h70;
  localparam logic [6:0] TB_SNAP_SEC_LO = 7'h74;
  localparam logic [6:0] TB_SNAP_NS = 7'h78;
  localparam logic [6:0] TB_SNAP_FRAC = 7'h7C;

  // port offsets
  localparam logic [6:0] PORT_CTRL = 7'h00;
  localparam logic [6:0] PORT_PDELAY_INTERVAL = 7'h04;
  localparam logic [6:0] PORT_RX_LATENCY = 7'h08;
  localparam logic [6:0] PORT_TX_LATENCY = 7'h0C;
  localparam logic [6:0] PORT_ASYMMETRY = 7'h10;
  localparam logic [6:0] PORT_RATE_LIMIT = 7'h14;
  localparam logic [6:0] TPL_CTRL = 7'h18;
  localparam logic [6:0] TPL_OUTER_TAG = 7'h1C;
  localparam logic [6:0] TPL_INNER_TCI = 7'h20;
  localparam logic [6:0] TPL_SRC_MAC_HI = 7'h24;
  localparam logic [6:0] TPL_SRC_MAC_LO = 7'h28;
  localparam logic [6:0] TPL_DST_MAC_HI = 7'h2C;
  localparam logic [6:0] TPL_DST_MAC_LO = 7'h30;
  localparam logic [6:0] TPL_PEER_MAC_HI = 7'h34;
  localparam logic [6:0] TPL_PEER_MAC_LO = 7'h38;
  localparam logic [6:0] TPL_IPV4_SRC = 7'h3C;
  localparam logic [6:0] TPL_IPV4_DST = 7'h40;
  localparam logic [6:0] TPL_IPV4_PEER = 7'h44;
  localparam logic [6:0] TPL_IPV6_SRC = 7'h48;
  localparam logic [6:0] TPL_IPV6_DST = 7'h58;
  localparam logic [6:0] TPL_IPV6_PEER = 7'h68;
  localparam logic [6:0] PORT_PEER_STATUS = 7'h78;
  localparam logic [6:0] PORT_LINK_DELAY = 7'h7C;

  // context offsets
  localparam logic [4:0] CTX_ROLE = 5'h00;
  localparam logic [4:0] CTX_CTRL = 5'h04;
  localparam logic [4:0] CTX_SYNC_INTERVAL = 5'h08;
  localparam logic [4:0] CTX_SYNC_PHASE = 5'h0C;
  localparam logic [4:0] CTX_DELAY_REQ_INTERVAL = 5'h10;
  localparam logic [4:0] CTX_PARENT_CLOCK_HI = 5'h14;
  localparam logic [4:0] CTX_PARENT_CLOCK_LO = 5'h18;
  localparam logic [4:0] CTX_PARENT_PORT = 5'h1C;

  // counters
  localparam int PORT_COUNTERS = 29;
  localparam int GLOBAL_COUNTERS = 11;

  // interrupt bits
  localparam int IRQ_SWQ = 0;
  localparam int IRQ_SW_TS = 1;
  localparam int IRQ_INPUT_TS = 2;
  localparam int IRQ_SWTX_DONE = 3;
  localparam int IRQ_TS_OVERFLOW = 4;
  localparam int IRQ_SW_QUEUE_DROP = 5;
  localparam int IRQ_SERVO_CMD_DROPPED = 6;
  localparam int IRQ_NOTE_OVERFLOW = 7;
  localparam int IRQ_SW_TS_OVERFLOW = 8;
  localparam int IRQ_PPS_REJECTED = 9;
  localparam int IRQ_EVENT_REJECTED = 10;
  localparam int IRQ_DRAIN_DONE = 11;
  localparam int IRQ_LOCKED = 12;
  localparam int IRQ_LOCK_LOST = 16;
  localparam int IRQ_HOLDOVER = 20;
  localparam int IRQ_STEPPED = 24;
  localparam int IRQ_BITS = 28;

  localparam logic [31:0] ID_VALUE = 32'h465A_0100;
  localparam logic [31:0] DRAIN_RESET_CYCLES = 32'h0008_0000;

  // byte lanes of a write
  function automatic logic [31:0] fz_reg_merge(input logic [31:0] old_value,
                                               input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strobe[lane] ? data[lane*8+:8] : old_value[lane*8+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] fz_reg_lanes(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

endpackage
