module fz_regs_config
  import fz_pkg::*;
  import fz_regs_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter bit USE_TC    = 1'b1,
    parameter bit USE_P2P   = 1'b1,
    parameter bit USE_IPV6  = 1'b1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic          [           15:2] i_addr,
    input  logic                            i_write,
    input  logic          [           31:0] i_wdata,
    input  logic          [            3:0] i_wstrb,
    output logic                            o_hit,
    output logic          [           31:0] o_rdata,
    output fz_cfg_t                         o_cfg,
    output fz_tb_shadow_t [NUM_DOMAINS-1:0] o_shadow,
    input  fz_time_t      [NUM_DOMAINS-1:0] i_snapshot_dom,
    output logic          [NUM_DOMAINS-1:0] o_drain_restart,
    output logic          [NUM_DOMAINS-1:0] o_pps_enable_nxt
);

  function automatic fz_cfg_t config_reset();
    fz_cfg_t value;
    value = fz_cfg_t'(0);
    value.global_cfg.age_tick = 16'd31250;
    value.global_cfg.age_limit = 4'd10;
    value.global_cfg.drain_cycles = DRAIN_RESET_CYCLES;
    value.global_cfg.follow_up_timeout = 32'h0008_0000;
    value.global_cfg.pps_filter = 8'd4;
    value.global_cfg.pps_window = 30'd100_000;
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      value.tb[tb].domain = 8'(tb);
      value.tb[tb].slew_bound = 31'h1000_0000;
      value.tb[tb].servo.window = 7'd32;
      value.tb[tb].servo.interval_log2 = 5'd12;
      value.tb[tb].servo.kp = 16'd2294;
      value.tb[tb].servo.ki = 16'd10276;
      value.tb[tb].servo.gate = 32'd1000;
      value.tb[tb].servo.step_threshold = 32'd5000;
      value.tb[tb].servo.slew_threshold = 32'd1000;
      value.tb[tb].servo.lock_threshold = 16'd50;
      value.tb[tb].servo.holdover_timeout = 32'd65536;
      value.tb[tb].pps_width = 32'd31_250_000;
    end
    for (int port = 0; port < MAX_PORTS; port++) begin
      value.port[port].pdelay_interval = 32'd312_500_000;
      value.port[port].rate_period = 24'd3125;
      value.port[port].rate_burst = 8'd16;
      value.port[port].template_hdr.encap = ENCAP_L2;
      value.port[port].template_hdr.outer_tpid = TPID_CTAG;
      value.port[port].template_hdr.dst_mac = 48'h01_1B_19_00_00_00;
      value.port[port].template_hdr.dst_mac_peer = 48'h01_80_C2_00_00_0E;
      value.port[port].template_hdr.ipv4_dst = 32'hE000_0181;
      value.port[port].template_hdr.ipv4_dst_peer = 32'hE000_006B;
      if (USE_IPV6) begin
        value.port[port].template_hdr.ipv6_dst = 128'hFF0E_0000_0000_0000_0000_0000_0000_0181;
        value.port[port].template_hdr.ipv6_dst_peer = 128'hFF02_0000_0000_0000_0000_0000_0000_006B;
      end
      value.port[port].template_hdr.ttl = 8'd1;
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        value.ctx[port][tb].sync_interval = 32'd39_062_500;
        value.ctx[port][tb].delay_req_interval = 32'd312_500_000;
        value.ctx[port][tb].log_sync_interval = 8'hFD;
        value.ctx[port][tb].pending_limit = 4'd4;
      end
    end
    return value;
  endfunction

  localparam fz_cfg_t CONFIG_RESET = config_reset();

  fz_cfg_t cfg_r;
  fz_tb_shadow_t [NUM_DOMAINS-1:0] shadow_r;

  // address decode
  logic global_sel;
  logic tb_sel;
  logic port_sel;
  logic ctx_sel;
  logic [5:0] global_offset;
  logic [6:0] block_offset;
  logic [4:0] ctx_offset;
  fz_tb_t tb_index;
  fz_port_t port_index;
  fz_tb_t ctx_tb;
  logic global_hit;
  logic tb_hit;
  logic port_hit;
  logic ctx_hit;
  logic [31:0] global_data;
  logic [31:0] tb_data;
  logic [31:0] port_data;
  logic [31:0] ctx_data;
  logic [31:0] image;
  logic [1:0] ipv6_word;

  assign global_sel = (i_addr[15:6] == 10'h000) && (i_addr[5:2] >= 4'h8);
  assign tb_sel = (i_addr[15:9] == TB_BASE[15:9]);
  assign port_sel = (i_addr[15:10] == PORT_BASE[15:10]) && (int'(i_addr[9:7]) < NUM_PORTS);
  assign ctx_sel = (i_addr[15:10] == CTX_BASE[15:10]) && (int'(i_addr[9:7]) < NUM_PORTS);
  assign global_offset = {i_addr[5:2], 2'b00};
  assign block_offset = {i_addr[6:2], 2'b00};
  assign ctx_offset = {i_addr[4:2], 2'b00};
  assign tb_index = i_addr[8:7];
  assign port_index = i_addr[9:7];
  assign ctx_tb = i_addr[6:5];
  assign ipv6_word = block_offset[3:2] - 2'd2;

  // read images, shared by reads and by the byte merge of writes
  always_comb begin
    fz_global_cfg_t global_cfg;
    global_cfg  = cfg_r.global_cfg;
    global_hit  = 1'b1;
    global_data = '0;
    case (global_offset)
      6'h20: global_data = global_cfg.clock_id[63:32];
      6'h24: global_data = global_cfg.clock_id[31:0];
      6'h28: global_data = {12'h0, global_cfg.age_limit, global_cfg.age_tick};
      6'h2C: global_data = global_cfg.drain_cycles;
      6'h30: global_data = global_cfg.follow_up_timeout;
      6'h34:
      global_data = {
        16'h0, global_cfg.pps_filter, 5'h0, global_cfg.event_enable, global_cfg.pps_in_enable
      };
      6'h38: global_data = {2'b00, global_cfg.pps_window};
      6'h3C: global_data = global_cfg.pps_in_delay;
      default: global_hit = 1'b0;
    endcase
  end

  always_comb begin
    fz_tb_cfg_t tb_cfg;
    fz_tb_shadow_t shadow;
    fz_time_t snap;
    tb_cfg = cfg_r.tb[tb_index];
    shadow = shadow_r[tb_index];
    snap = i_snapshot_dom[tb_index];
    tb_hit = 1'b1;
    tb_data = '0;
    case (block_offset)
      TB_MAP: tb_data = {23'h0, tb_cfg.map_valid, tb_cfg.domain};
      TB_TC_MODE: tb_data = {30'h0, tb_cfg.tc_mode};
      TB_SERVO_CTRL: begin
        tb_data = {
          11'h0,
          tb_cfg.servo.interval_log2,
          1'b0,
          tb_cfg.servo.window,
          1'b0,
          tb_cfg.source_port,
          2'b00,
          tb_cfg.source_pps,
          tb_cfg.servo_enable
        };
      end
      TB_SERVO_GAIN: tb_data = {tb_cfg.servo.ki, tb_cfg.servo.kp};
      TB_SERVO_GATE: tb_data = tb_cfg.servo.gate;
      TB_STEP_THRESHOLD: tb_data = tb_cfg.servo.step_threshold;
      TB_SLEW_THRESHOLD: tb_data = tb_cfg.servo.slew_threshold;
      TB_LOCK_THRESHOLD: tb_data = {16'h0, tb_cfg.servo.lock_threshold};
      TB_HOLDOVER_TIMEOUT: tb_data = tb_cfg.servo.holdover_timeout;
      TB_SLEW_BOUND: tb_data = {1'b0, tb_cfg.slew_bound};
      TB_PPS_CTRL: tb_data = {31'h0, tb_cfg.pps_enable};
      TB_PPS_COMPENSATION: tb_data = {2'b00, tb_cfg.pps_compensation};
      TB_PPS_WIDTH: tb_data = tb_cfg.pps_width;
      TB_SET_SEC_HI: tb_data = {16'h0, shadow.set_value.sec[47:32]};
      TB_SET_SEC_LO: tb_data = shadow.set_value.sec[31:0];
      TB_SET_NS: tb_data = {2'b00, shadow.set_value.ns};
      TB_SET_FRAC: tb_data = shadow.set_value.frac;
      TB_STEP_SEC_HI: tb_data = {shadow.step_value.neg, 15'h0, shadow.step_value.sec[47:32]};
      TB_STEP_SEC_LO: tb_data = shadow.step_value.sec[31:0];
      TB_STEP_NS: tb_data = {2'b00, shadow.step_value.ns};
      TB_STEP_FRAC: tb_data = shadow.step_value.frac;
      TB_RATE: tb_data = shadow.rate_word;
      TB_SLEW_HI: tb_data = shadow.slew_value[63:32];
      TB_SLEW_LO: tb_data = shadow.slew_value[31:0];
      TB_SNAP_SEC_HI: tb_data = {16'h0, snap.sec[47:32]};
      TB_SNAP_SEC_LO: tb_data = snap.sec[31:0];
      TB_SNAP_NS: tb_data = {2'b00, snap.ns};
      TB_SNAP_FRAC: tb_data = snap.frac;
      default: tb_hit = 1'b0;
    endcase
  end

  always_comb begin
    fz_port_cfg_t port_cfg;
    fz_template_t template_hdr;
    port_cfg = cfg_r.port[port_index];
    template_hdr = port_cfg.template_hdr;
    port_hit = 1'b1;
    port_data = '0;
    case (block_offset)
      PORT_CTRL: begin
        port_data = {
          28'h0,
          port_cfg.peer_two_step,
          port_cfg.peer_enable,
          port_cfg.sw_timestamps,
          port_cfg.enable
        };
      end
      PORT_PDELAY_INTERVAL: port_data = port_cfg.pdelay_interval;
      PORT_RX_LATENCY: port_data = port_cfg.rx_latency;
      PORT_TX_LATENCY: port_data = port_cfg.tx_latency;
      PORT_ASYMMETRY: port_data = port_cfg.asymmetry;
      PORT_RATE_LIMIT: port_data = {port_cfg.rate_burst, port_cfg.rate_period};
      TPL_CTRL: begin
        port_data = {
          8'h0, template_hdr.ttl, 6'h0, template_hdr.dscp, template_hdr.vlans, template_hdr.encap
        };
      end
      TPL_OUTER_TAG: port_data = {template_hdr.outer_tpid, template_hdr.outer_tci};
      TPL_INNER_TCI: port_data = {16'h0, template_hdr.inner_tci};
      TPL_SRC_MAC_HI: port_data = {16'h0, template_hdr.src_mac[47:32]};
      TPL_SRC_MAC_LO: port_data = template_hdr.src_mac[31:0];
      TPL_DST_MAC_HI: port_data = {16'h0, template_hdr.dst_mac[47:32]};
      TPL_DST_MAC_LO: port_data = template_hdr.dst_mac[31:0];
      TPL_PEER_MAC_HI: port_data = {16'h0, template_hdr.dst_mac_peer[47:32]};
      TPL_PEER_MAC_LO: port_data = template_hdr.dst_mac_peer[31:0];
      TPL_IPV4_SRC: port_data = template_hdr.ipv4_src;
      TPL_IPV4_DST: port_data = template_hdr.ipv4_dst;
      TPL_IPV4_PEER: port_data = template_hdr.ipv4_dst_peer;
      TPL_IPV6_SRC, TPL_IPV6_SRC + 7'h04, TPL_IPV6_SRC + 7'h08, TPL_IPV6_SRC + 7'h0C: begin
        port_data = template_hdr.ipv6_src[127-32*ipv6_word-:32];
      end
      TPL_IPV6_DST, TPL_IPV6_DST + 7'h04, TPL_IPV6_DST + 7'h08, TPL_IPV6_DST + 7'h0C: begin
        port_data = template_hdr.ipv6_dst[127-32*ipv6_word-:32];
      end
      TPL_IPV6_PEER, TPL_IPV6_PEER + 7'h04, TPL_IPV6_PEER + 7'h08, TPL_IPV6_PEER + 7'h0C: begin
        port_data = template_hdr.ipv6_dst_peer[127-32*ipv6_word-:32];
      end
      default: port_hit = 1'b0;
    endcase
  end

  always_comb begin
    fz_ctx_cfg_t ctx_cfg;
    ctx_cfg  = cfg_r.ctx[port_index][ctx_tb];
    ctx_hit  = 1'b1;
    ctx_data = '0;
    case (ctx_offset)
      CTX_ROLE: ctx_data = {30'h0, ctx_cfg.role};
      CTX_CTRL: begin
        ctx_data = {
          4'h0,
          ctx_cfg.pending_limit,
          ctx_cfg.log_delay_req_interval,
          ctx_cfg.log_sync_interval,
          7'h0,
          ctx_cfg.two_step
        };
      end
      CTX_SYNC_INTERVAL: ctx_data = ctx_cfg.sync_interval;
      CTX_SYNC_PHASE: ctx_data = ctx_cfg.sync_phase;
      CTX_DELAY_REQ_INTERVAL: ctx_data = ctx_cfg.delay_req_interval;
      CTX_PARENT_CLOCK_HI: ctx_data = ctx_cfg.parent.clock_id[63:32];
      CTX_PARENT_CLOCK_LO: ctx_data = ctx_cfg.parent.clock_id[31:0];
      CTX_PARENT_PORT: ctx_data = {16'h0, ctx_cfg.parent.port_num};
      default: ctx_hit = 1'b0;
    endcase
  end

  always_comb begin
    o_hit   = 1'b0;
    o_rdata = '0;
    if (global_sel) begin
      o_hit   = global_hit;
      o_rdata = global_data;
    end else if (tb_sel) begin
      o_hit   = tb_hit;
      o_rdata = tb_data;
    end else if (port_sel) begin
      o_hit   = port_hit;
      o_rdata = port_data;
    end else if (ctx_sel) begin
      o_hit   = ctx_hit;
      o_rdata = ctx_data;
    end
  end

  assign image = fz_reg_merge(o_rdata, i_wdata, i_wstrb);

  // register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CONFIG_RESET;
      shadow_r <= '0;
    end else if (i_write && global_sel) begin
      case (global_offset)
        6'h20:   cfg_r.global_cfg.clock_id[63:32] <= image;
        6'h24:   cfg_r.global_cfg.clock_id[31:0] <= image;
        6'h28: begin
          cfg_r.global_cfg.age_tick  <= image[15:0];
          cfg_r.global_cfg.age_limit <= image[19:16];
        end
        6'h2C:   cfg_r.global_cfg.drain_cycles <= image;
        6'h30:   cfg_r.global_cfg.follow_up_timeout <= image;
        6'h34: begin
          cfg_r.global_cfg.pps_in_enable <= image[0];
          cfg_r.global_cfg.event_enable <= image[2:1];
          cfg_r.global_cfg.pps_filter <= image[15:8];
        end
        6'h38:   cfg_r.global_cfg.pps_window <= image[29:0];
        6'h3C:   cfg_r.global_cfg.pps_in_delay <= image;
        default: ;
      endcase
    end else if (i_write && tb_sel) begin
      case (block_offset)
        TB_MAP: begin
          cfg_r.tb[tb_index].domain <= image[7:0];
          cfg_r.tb[tb_index].map_valid <= image[8];
        end
        TB_TC_MODE: begin
          if (USE_TC) begin
            cfg_r.tb[tb_index].tc_mode <= fz_tc_mode_e'(image[1:0]);
          end
        end
        TB_SERVO_CTRL: begin
          cfg_r.tb[tb_index].servo_enable <= image[0];
          cfg_r.tb[tb_index].source_pps <= image[1];
          cfg_r.tb[tb_index].source_port <= image[6:4];
          cfg_r.tb[tb_index].servo.window <= image[14:8];
          cfg_r.tb[tb_index].servo.interval_log2 <= image[20:16];
        end
        TB_SERVO_GAIN: begin
          cfg_r.tb[tb_index].servo.kp <= image[15:0];
          cfg_r.tb[tb_index].servo.ki <= image[31:16];
        end
        TB_SERVO_GATE: cfg_r.tb[tb_index].servo.gate <= image;
        TB_STEP_THRESHOLD: cfg_r.tb[tb_index].servo.step_threshold <= image;
        TB_SLEW_THRESHOLD: cfg_r.tb[tb_index].servo.slew_threshold <= image;
        TB_LOCK_THRESHOLD: cfg_r.tb[tb_index].servo.lock_threshold <= image[15:0];
        TB_HOLDOVER_TIMEOUT: cfg_r.tb[tb_index].servo.holdover_timeout <= image;
        TB_SLEW_BOUND: cfg_r.tb[tb_index].slew_bound <= image[30:0];
        TB_PPS_CTRL: cfg_r.tb[tb_index].pps_enable <= image[0];
        TB_PPS_COMPENSATION: cfg_r.tb[tb_index].pps_compensation <= image[29:0];
        TB_PPS_WIDTH: cfg_r.tb[tb_index].pps_width <= image;
        TB_SET_SEC_HI: shadow_r[tb_index].set_value.sec[47:32] <= image[15:0];
        TB_SET_SEC_LO: shadow_r[tb_index].set_value.sec[31:0] <= image;
        TB_SET_NS: shadow_r[tb_index].set_value.ns <= image[29:0];
        TB_SET_FRAC: shadow_r[tb_index].set_value.frac <= image;
        TB_STEP_SEC_HI: begin
          shadow_r[tb_index].step_value.sec[47:32] <= image[15:0];
          shadow_r[tb_index].step_value.neg <= image[31];
        end
        TB_STEP_SEC_LO: shadow_r[tb_index].step_value.sec[31:0] <= image;
        TB_STEP_NS: shadow_r[tb_index].step_value.ns <= image[29:0];
        TB_STEP_FRAC: shadow_r[tb_index].step_value.frac <= image;
        TB_RATE: shadow_r[tb_index].rate_word <= image;
        TB_SLEW_HI: shadow_r[tb_index].slew_value[63:32] <= image;
        TB_SLEW_LO: shadow_r[tb_index].slew_value[31:0] <= image;
        default: ;
      endcase
    end else if (i_write && port_sel) begin
      case (block_offset)
        PORT_CTRL: begin
          cfg_r.port[port_index].enable <= image[0];
          cfg_r.port[port_index].sw_timestamps <= image[1];
          if (USE_P2P) begin
            cfg_r.port[port_index].peer_enable   <= image[2];
            cfg_r.port[port_index].peer_two_step <= image[3];
          end
        end
        PORT_PDELAY_INTERVAL: cfg_r.port[port_index].pdelay_interval <= image;
        PORT_RX_LATENCY: cfg_r.port[port_index].rx_latency <= image;
        PORT_TX_LATENCY: cfg_r.port[port_index].tx_latency <= image;
        PORT_ASYMMETRY: cfg_r.port[port_index].asymmetry <= image;
        PORT_RATE_LIMIT: begin
          cfg_r.port[port_index].rate_period <= image[23:0];
          cfg_r.port[port_index].rate_burst  <= image[31:24];
        end
        TPL_CTRL: begin
          cfg_r.port[port_index].template_hdr.encap <= fz_encap_e'(image[1:0]);
          cfg_r.port[port_index].template_hdr.vlans <= image[3:2];
          cfg_r.port[port_index].template_hdr.dscp  <= image[9:4];
          cfg_r.port[port_index].template_hdr.ttl   <= image[23:16];
        end
        TPL_OUTER_TAG: begin
          cfg_r.port[port_index].template_hdr.outer_tci  <= image[15:0];
          cfg_r.port[port_index].template_hdr.outer_tpid <= image[31:16];
        end
        TPL_INNER_TCI: cfg_r.port[port_index].template_hdr.inner_tci <= image[15:0];
        TPL_SRC_MAC_HI: cfg_r.port[port_index].template_hdr.src_mac[47:32] <= image[15:0];
        TPL_SRC_MAC_LO: cfg_r.port[port_index].template_hdr.src_mac[31:0] <= image;
        TPL_DST_MAC_HI: cfg_r.port[port_index].template_hdr.dst_mac[47:32] <= image[15:0];
        TPL_DST_MAC_LO: cfg_r.port[port_index].template_hdr.dst_mac[31:0] <= image;
        TPL_PEER_MAC_HI: cfg_r.port[port_index].template_hdr.dst_mac_peer[47:32] <= image[15:0];
        TPL_PEER_MAC_LO: cfg_r.port[port_index].template_hdr.dst_mac_peer[31:0] <= image;
        TPL_IPV4_SRC: cfg_r.port[port_index].template_hdr.ipv4_src <= image;
        TPL_IPV4_DST: cfg_r.port[port_index].template_hdr.ipv4_dst <= image;
        TPL_IPV4_PEER: cfg_r.port[port_index].template_hdr.ipv4_dst_peer <= image;
        TPL_IPV6_SRC, TPL_IPV6_SRC + 7'h04, TPL_IPV6_SRC + 7'h08, TPL_IPV6_SRC + 7'h0C: begin
          if (USE_IPV6) begin
            cfg_r.port[port_index].template_hdr.ipv6_src[127-32*ipv6_word-:32] <= image;
          end
        end
        TPL_IPV6_DST, TPL_IPV6_DST + 7'h04, TPL_IPV6_DST + 7'h08, TPL_IPV6_DST + 7'h0C: begin
          if (USE_IPV6) begin
            cfg_r.port[port_index].template_hdr.ipv6_dst[127-32*ipv6_word-:32] <= image;
          end
        end
        TPL_IPV6_PEER, TPL_IPV6_PEER + 7'h04, TPL_IPV6_PEER + 7'h08, TPL_IPV6_PEER + 7'h0C: begin
          if (USE_IPV6) begin
            cfg_r.port[port_index].template_hdr.ipv6_dst_peer[127-32*ipv6_word-:32] <= image;
          end
        end
        default: ;
      endcase
    end else if (i_write && ctx_sel) begin
      case (ctx_offset)
        CTX_ROLE: cfg_r.ctx[port_index][ctx_tb].role <= fz_role_e'(image[1:0]);
        CTX_CTRL: begin
          cfg_r.ctx[port_index][ctx_tb].two_step <= image[0];
          cfg_r.ctx[port_index][ctx_tb].log_sync_interval <= image[15:8];
          cfg_r.ctx[port_index][ctx_tb].log_delay_req_interval <= image[23:16];
          cfg_r.ctx[port_index][ctx_tb].pending_limit <= image[27:24];
        end
        CTX_SYNC_INTERVAL: cfg_r.ctx[port_index][ctx_tb].sync_interval <= image;
        CTX_SYNC_PHASE: cfg_r.ctx[port_index][ctx_tb].sync_phase <= image;
        CTX_DELAY_REQ_INTERVAL: cfg_r.ctx[port_index][ctx_tb].delay_req_interval <= image;
        CTX_PARENT_CLOCK_HI: cfg_r.ctx[port_index][ctx_tb].parent.clock_id[63:32] <= image;
        CTX_PARENT_CLOCK_LO: cfg_r.ctx[port_index][ctx_tb].parent.clock_id[31:0] <= image;
        CTX_PARENT_PORT: cfg_r.ctx[port_index][ctx_tb].parent.port_num <= image[15:0];
        default: ;
      endcase
    end
  end

  // a write of the transparent mode or of a role starts the time base's drain window
  always_comb begin
    o_drain_restart = '0;
    // the mode register is read-only without the transparent clock, so its write changes nothing
    if (USE_TC && i_write && tb_sel && block_offset == TB_TC_MODE) begin
      o_drain_restart[tb_index] = 1'b1;
    end
    if (i_write && ctx_sel && ctx_offset == CTX_ROLE) begin
      o_drain_restart[ctx_tb] = 1'b1;
    end
  end

  // 1pps enables as they stand after this cycle
  always_comb begin
    for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
      o_pps_enable_nxt[tb] = cfg_r.tb[tb].pps_enable;
    end
    if (i_write && tb_sel && block_offset == TB_PPS_CTRL && i_wstrb[0]) begin
      o_pps_enable_nxt[tb_index] = i_wdata[0];
    end
    if (!i_rst_n) o_pps_enable_nxt = '0;
  end

  assign o_cfg = cfg_r;
  assign o_shadow = shadow_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_one_block :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(
      {global_sel, tb_sel, port_sel, ctx_sel}
  ))
  else $error("fz_regs_config: address decodes to two blocks");

  a_write_known :
  assert property (@(posedge i_clk) disable iff (in_reset) i_write |-> !$isunknown(
      {i_addr, i_wstrb}
  ))
  else $error("fz_regs_config: write with unknown address or strobes");

  for (genvar tb = 0; tb < NUM_DOMAINS; tb++) begin : g_check
    a_pps_enable_next :
    assert property (@(posedge i_clk) disable iff (in_reset) cfg_r.tb[tb].pps_enable == $past(
        o_pps_enable_nxt[tb]
    ))
    else $error("fz_regs_config: 1pps enable differs from its next value of the cycle before");
  end
`endif

endmodule
