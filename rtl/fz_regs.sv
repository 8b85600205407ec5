module fz_regs
  import fz_pkg::*;
  import fz_regs_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter bit USE_TC    = 1'b1,
    parameter bit USE_P2P   = 1'b1,
    parameter bit USE_IPV6  = 1'b1,
    parameter int unsigned RESET_DRAIN_CYCLES = 32'h0008_0000
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_axil_awvalid,
    output logic                                o_axil_awready,
    input  logic              [           15:0] i_axil_awaddr,
    input  logic              [            2:0] i_axil_awprot,
    input  logic                                i_axil_wvalid,
    output logic                                o_axil_wready,
    input  logic              [           31:0] i_axil_wdata,
    input  logic              [            3:0] i_axil_wstrb,
    output logic                                o_axil_bvalid,
    input  logic                                i_axil_bready,
    output logic              [            1:0] o_axil_bresp,
    input  logic                                i_axil_arvalid,
    output logic                                o_axil_arready,
    input  logic              [           15:0] i_axil_araddr,
    input  logic              [            2:0] i_axil_arprot,
    output logic                                o_axil_rvalid,
    input  logic                                i_axil_rready,
    output logic              [           31:0] o_axil_rdata,
    output logic              [            1:0] o_axil_rresp,
    output logic                                o_irq,
    output fz_cfg_t                             o_cfg,
    output logic              [NUM_DOMAINS-1:0] o_pps_enable_nxt,
    output fz_drain_t                           o_drain,
    output fz_tb_cmd_t                          o_sw_cmd,
    output fz_tb_shadow_t     [NUM_DOMAINS-1:0] o_shadow,
    input  fz_snapshot_t                        i_snapshot,
    input  fz_time_bus_t                        i_time_bus,
    input  fz_servo_status_t                    i_servo_status,
    input  fz_port_events_t   [  NUM_PORTS-1:0] i_port_events,
    input  logic              [  NUM_PORTS-1:0] i_link_delay_valid,
    input  logic              [  NUM_PORTS-1:0] i_link_saturated,
    input  fz_link_delay_t    [  NUM_PORTS-1:0] i_link_delay,
    input  fz_result_count_t  [  NUM_PORTS-1:0] i_link_count,
    input  fz_global_events_t                   i_global_events,
    input  fz_ts_occupancy_t  [  NUM_PORTS-1:0] i_store_occupancy,
    input  logic                                i_swq_valid,
    output logic                                o_swq_ready,
    input  logic              [           31:0] i_swq_data,
    input  logic                                i_sw_ts_valid,
    output logic                                o_sw_ts_ready,
    input  fz_ts_sw_t                           i_sw_ts,
    input  logic                                i_input_ts_valid,
    output logic                                o_input_ts_ready,
    input  fz_input_ts_t                        i_input_ts,
    output logic                                o_swtx_write,
    output logic              [            7:0] o_swtx_addr,
    output logic              [           31:0] o_swtx_data,
    output logic                                o_swtx_send_valid,
    input  logic                                i_swtx_send_ready,
    output logic                                o_swtx_send_buffer,
    output logic              [            9:0] o_swtx_send_length,
    output fz_port_t                            o_swtx_send_port,
    input  logic              [            1:0] i_swtx_busy
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam fz_reg_addr_t SW_TS_LAST = REG_SW_TS + 16'(4 * (SW_TS_WORDS - 1));
  localparam fz_reg_addr_t INPUT_TS_LAST = REG_INPUT_TS + 16'(4 * (INPUT_TS_WORDS - 1));
  localparam int PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  // a one-port build masks the one-bit index of a one-entry array to zero, to keep its reads in range
  localparam logic [PORT_INDEX_W-1:0] PORT_INDEX_MASK = (NUM_PORTS > 1) ? '1 : '0;

  // write address and data, taken in either order
  logic aw_held_r;
  logic [15:2] aw_addr_r;
  logic w_held_r;
  logic [31:0] w_data_r;
  logic [3:0] w_strb_r;
  logic bvalid_r;
  logic [1:0] bresp_r;

  // read address and data
  logic ar_held_r;
  logic [15:2] ar_addr_r;
  logic rvalid_r;
  logic [31:0] rdata_r;
  logic [1:0] rresp_r;

  // execution, one access per cycle with reads first
  logic read_exec;
  logic write_exec;
  logic [15:2] exec_addr;
  fz_reg_addr_t exec_byte_addr;
  logic [31:0] write_lanes;
  logic [IRQ_BITS-1:0] write_merged;
  logic write_refused;

  // local registers
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic irq_r;
  logic [NUM_DOMAINS-1:0] locked_r;
  logic [NUM_DOMAINS-1:0] holdover_r;
  logic [NUM_DOMAINS-1:0] stepped_r;
  logic [1:0] swtx_busy_r;
  logic drain_all_prev_r;
  logic [31:0] drain_all_count_r;
  logic [NUM_DOMAINS-1:0][31:0] drain_tb_count_r;
  logic [NUM_DOMAINS-1:0] drain_restart;
  logic sw_ts_full_r;
  fz_ts_sw_t sw_ts_r;
  logic input_ts_full_r;
  fz_input_ts_t input_ts_r;
  logic send_valid_r;
  logic send_buffer_r;
  logic [9:0] send_length_r;
  fz_port_t send_port_r;

  // read sources
  logic local_hit;
  logic [31:0] local_data;
  logic config_hit;
  logic [31:0] config_data;
  logic counter_hit;
  logic [31:0] counter_data;
  logic exec_hit;
  logic [31:0] exec_data;
  logic [SW_TS_WORDS-1:0][31:0] sw_ts_words;
  logic [INPUT_TS_WORDS-1:0][31:0] input_ts_words;
  logic counter_clear;

  // step epochs, the high word held by a read of the low word
  fz_tb_t epoch_tb;
  logic epoch_lo_read;
  logic [NUM_DOMAINS-1:0][31:0] epoch_hi_r;

  // channel handshakes, closed in reset
  assign o_axil_awready = i_rst_n && !aw_held_r;
  assign o_axil_wready = i_rst_n && !w_held_r;
  assign o_axil_arready = i_rst_n && !ar_held_r && !rvalid_r;
  assign o_axil_bvalid = i_rst_n && bvalid_r;
  assign o_axil_bresp = bresp_r;
  assign o_axil_rvalid = i_rst_n && rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = rresp_r;

  assign read_exec = ar_held_r;
  assign write_exec = aw_held_r && w_held_r && !bvalid_r && !ar_held_r;
  assign exec_addr = read_exec ? ar_addr_r : aw_addr_r;
  assign exec_byte_addr = {exec_addr, 2'b00};
  assign write_lanes = fz_reg_lanes(w_strb_r);
  assign write_merged = IRQ_BITS'(fz_reg_merge(exec_data, w_data_r, w_strb_r));
  assign write_refused = (exec_byte_addr == REG_SWTX_SEND) && send_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      if (i_axil_awvalid && o_axil_awready) begin
        aw_held_r <= 1'b1;
        aw_addr_r <= i_axil_awaddr[15:2];
      end else if (write_exec) begin
        aw_held_r <= 1'b0;
      end
      if (i_axil_wvalid && o_axil_wready) begin
        w_held_r <= 1'b1;
        w_data_r <= i_axil_wdata;
        w_strb_r <= i_axil_wstrb;
      end else if (write_exec) begin
        w_held_r <= 1'b0;
      end
      if (write_exec) begin
        bvalid_r <= 1'b1;
        bresp_r  <= (exec_hit && !write_refused) ? RESP_OKAY : RESP_SLVERR;
      end else if (i_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
      rvalid_r  <= 1'b0;
      rresp_r   <= RESP_OKAY;
      rdata_r   <= '0;
    end else begin
      if (i_axil_arvalid && o_axil_arready) begin
        ar_held_r <= 1'b1;
        ar_addr_r <= i_axil_araddr[15:2];
      end else if (read_exec) begin
        ar_held_r <= 1'b0;
      end
      if (read_exec) begin
        rvalid_r <= 1'b1;
        rdata_r  <= exec_data;
        rresp_r  <= exec_hit ? RESP_OKAY : RESP_SLVERR;
      end else if (i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  // configuration, shadows and counters
  fz_regs_config #(
      .NUM_PORTS(NUM_PORTS),
      .USE_TC   (USE_TC),
      .USE_P2P  (USE_P2P),
      .USE_IPV6 (USE_IPV6)
  ) u_config (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_addr          (exec_addr),
      .i_write         (write_exec),
      .i_wdata         (w_data_r),
      .i_wstrb         (w_strb_r),
      .o_hit           (config_hit),
      .o_rdata         (config_data),
      .o_cfg           (o_cfg),
      .o_shadow        (o_shadow),
      .i_snapshot_dom  (i_snapshot.dom),
      .o_drain_restart (drain_restart),
      .o_pps_enable_nxt(o_pps_enable_nxt)
  );

  assign counter_clear = write_exec && (exec_byte_addr == REG_CONTROL) && w_strb_r[0] && w_data_r[0];

  fz_regs_counters #(
      .NUM_PORTS(NUM_PORTS)
  ) u_counters (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_port_events  (i_port_events),
      .i_global_events(i_global_events),
      .i_clear        (counter_clear),
      .i_addr         (exec_addr),
      .o_hit          (counter_hit),
      .o_rdata        (counter_data)
  );

  // timestamp record words
  always_comb begin
    sw_ts_words = '0;
    if (sw_ts_full_r) begin
      sw_ts_words[0] = {
        1'b1,
        sw_ts_r.port,
        sw_ts_r.key.tx,
        sw_ts_r.key.event_type,
        sw_ts_r.key.tb,
        sw_ts_r.entry.epoch[1:0],
        sw_ts_r.entry.tc_edit,
        4'h0,
        sw_ts_r.key.sequence_id
      };
      sw_ts_words[1] = sw_ts_r.key.source.clock_id[63:32];
      sw_ts_words[2] = sw_ts_r.key.source.clock_id[31:0];
      sw_ts_words[3] = {sw_ts_r.key.source.port_num, sw_ts_r.entry.ts.sec[47:32]};
      sw_ts_words[4] = sw_ts_r.entry.ts.sec[31:0];
      sw_ts_words[5] = {2'b00, sw_ts_r.entry.ts.ns};
      sw_ts_words[6] = {16'h0, sw_ts_r.entry.ts.frac};
      sw_ts_words[7] = sw_ts_r.entry.epoch[63:32];
      sw_ts_words[8] = sw_ts_r.entry.epoch[31:0];
      sw_ts_words[9] = sw_ts_r.entry.count[63:32];
      sw_ts_words[10] = sw_ts_r.entry.count[31:0];
    end
  end

  always_comb begin
    input_ts_words = '0;
    if (input_ts_full_r) begin
      input_ts_words[0] = {1'b1, 29'h0, input_ts_r.source};
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        input_ts_words[1+3*tb]  = {input_ts_r.ts[tb].frac, input_ts_r.ts[tb].sec[47:32]};
        input_ts_words[2+3*tb]  = input_ts_r.ts[tb].sec[31:0];
        input_ts_words[3+3*tb]  = {2'b00, input_ts_r.ts[tb].ns};
        input_ts_words[13+2*tb] = input_ts_r.epoch[tb][63:32];
        input_ts_words[14+2*tb] = input_ts_r.epoch[tb][31:0];
      end
    end
  end

  assign epoch_tb = TB_W'(exec_addr[8:7]);
  assign epoch_lo_read = read_exec && (exec_addr[15:9] == TB_BASE[15:9])
                         && ({exec_addr[6:2], 2'b00} == TB_EPOCH_LO);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_hi_r <= '0;
    end else if (epoch_lo_read) begin
      epoch_hi_r[epoch_tb] <= i_time_bus.epoch[epoch_tb][63:32];
    end
  end

  // record words padded to a power of two for the read mux
  logic [15:0][31:0] sw_ts_padded;
  logic [31:0][31:0] input_ts_padded;

  assign sw_ts_padded = 512'(sw_ts_words);
  assign input_ts_padded = 1024'(input_ts_words);

  // port of a peer status read, only used below NUM_PORTS
  logic [PORT_INDEX_W-1:0] peer_port;

  assign peer_port = PORT_INDEX_W'(exec_addr[9:7]);

  // port of a store status read
  logic [PORT_INDEX_W-1:0] store_port;

  assign store_port = PORT_INDEX_W'(exec_addr[4:2]);

  // local read image
  always_comb begin
    local_hit  = 1'b1;
    local_data = '0;
    case (exec_byte_addr)
      REG_ID: local_data = ID_VALUE;
      REG_BUILD: begin
        local_data = {12'h0, 4'(NUM_DOMAINS), 5'h0, USE_IPV6, USE_P2P, USE_TC, 8'(NUM_PORTS)};
      end
      REG_CONTROL: local_data = '0;
      REG_DRAIN_STATUS: local_data = {24'h0, o_drain.tb, 3'h0, o_drain.all};
      REG_IRQ_STATUS: local_data = 32'(irq_status_r);
      REG_IRQ_ENABLE: local_data = 32'(irq_enable_r);
      REG_IRQ_PENDING: local_data = 32'(irq_status_r & irq_enable_r);
      REG_TB_COMMAND: local_data = '0;
      REG_TB_STATUS: begin
        local_data = {
          16'h0,
          i_time_bus.epoch[3][1:0],
          i_time_bus.epoch[2][1:0],
          i_time_bus.epoch[1][1:0],
          i_time_bus.epoch[0][1:0],
          i_servo_status.holdover,
          i_servo_status.locked
        };
      end
      REG_SNAP_FREE_SEC_HI: local_data = {16'h0, i_snapshot.free_time.sec[47:32]};
      REG_SNAP_FREE_SEC_LO: local_data = i_snapshot.free_time.sec[31:0];
      REG_SNAP_FREE_NS: local_data = {2'b00, i_snapshot.free_time.ns};
      REG_SNAP_FREE_FRAC: local_data = i_snapshot.free_time.frac;
      REG_SNAP_COUNT_NS_HI: local_data = {16'h0, i_snapshot.count.ns[47:32]};
      REG_SNAP_COUNT_NS_LO: local_data = i_snapshot.count.ns[31:0];
      REG_SNAP_COUNT_FRAC: local_data = i_snapshot.count.frac;
      REG_SWQ_DATA: local_data = i_swq_valid ? i_swq_data : '0;
      REG_SWQ_STATUS: local_data = {31'h0, i_swq_valid};
      REG_SWTX_SEND: begin
        local_data = {send_valid_r, 12'h0, send_port_r, 3'h0, send_buffer_r, 2'b00, send_length_r};
      end
      REG_SWTX_STATUS: local_data = {30'h0, i_swtx_busy};
      default: begin
        local_hit = 1'b0;
        if (exec_byte_addr >= REG_SW_TS && exec_byte_addr <= SW_TS_LAST) begin
          local_hit  = 1'b1;
          local_data = sw_ts_padded[exec_addr[5:2]-REG_SW_TS[5:2]];
        end
        if (exec_byte_addr >= REG_INPUT_TS && exec_byte_addr <= INPUT_TS_LAST) begin
          local_hit  = 1'b1;
          local_data = input_ts_padded[5'(exec_addr[7:2]-REG_INPUT_TS[7:2])];
        end
        if (exec_addr[15:9] == TB_BASE[15:9]) begin
          if ({exec_addr[6:2], 2'b00} == TB_EPOCH_LO) begin
            local_hit  = 1'b1;
            local_data = i_time_bus.epoch[epoch_tb][31:0];
          end
          if ({exec_addr[6:2], 2'b00} == TB_EPOCH_HI) begin
            local_hit  = 1'b1;
            local_data = epoch_hi_r[epoch_tb];
          end
        end
        if (exec_addr[15:10] == SWTX_BASE[15:10]) begin
          local_hit = 1'b1;
        end
        if ((exec_addr[15:10] == PORT_BASE[15:10]) && (int'(exec_addr[9:7]) < NUM_PORTS)
            && ({exec_addr[6:2], 2'b00} == PORT_PEER_STATUS)) begin
          local_hit = 1'b1;
          if (USE_P2P) begin
            local_data = {
              i_link_delay[peer_port&PORT_INDEX_MASK][39:32],
              8'h0,
              i_link_count[peer_port&PORT_INDEX_MASK],
              6'h0,
              i_link_saturated[peer_port&PORT_INDEX_MASK],
              i_link_delay_valid[peer_port&PORT_INDEX_MASK]
            };
          end
        end
        if ((exec_addr[15:10] == PORT_BASE[15:10]) && (int'(exec_addr[9:7]) < NUM_PORTS)
            && ({exec_addr[6:2], 2'b00} == PORT_LINK_DELAY)) begin
          local_hit = 1'b1;
          if (USE_P2P) local_data = i_link_delay[peer_port&PORT_INDEX_MASK][31:0];
        end
        if ((exec_addr[15:5] == STORE_STATUS_BASE[15:5]) && (int'(exec_addr[4:2]) < NUM_PORTS)) begin
          local_hit  = 1'b1;
          local_data = 32'(i_store_occupancy[store_port&PORT_INDEX_MASK]);
        end
      end
    endcase
  end

  assign exec_hit  = local_hit || config_hit || counter_hit;
  assign exec_data = local_hit ? local_data : (config_hit ? config_data : counter_data);

  // interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_SWQ] = i_swq_valid;
    irq_set[IRQ_SW_TS] = sw_ts_full_r;
    irq_set[IRQ_INPUT_TS] = input_ts_full_r;
    irq_set[IRQ_SWTX_DONE] = |(swtx_busy_r & ~i_swtx_busy);
    for (int port = 0; port < NUM_PORTS; port++) begin
      irq_set[IRQ_TS_OVERFLOW] |= i_port_events[port].ts_overflow;
      irq_set[IRQ_SW_QUEUE_DROP] |= i_port_events[port].sw_queue_drop;
    end
    irq_set[IRQ_SERVO_CMD_DROPPED] = i_global_events.servo_cmd_dropped;
    irq_set[IRQ_NOTE_OVERFLOW] = i_global_events.note_overflow;
    irq_set[IRQ_SW_TS_OVERFLOW] = i_global_events.sw_ts_overflow;
    irq_set[IRQ_PPS_REJECTED] = i_global_events.pps_rejected;
    irq_set[IRQ_EVENT_REJECTED] = i_global_events.event_rejected;
    irq_set[IRQ_DRAIN_DONE] = drain_all_prev_r && !o_drain.all;
    irq_set[IRQ_LOCKED+:NUM_DOMAINS] = i_servo_status.locked & ~locked_r;
    irq_set[IRQ_LOCK_LOST+:NUM_DOMAINS] = ~i_servo_status.locked & locked_r;
    irq_set[IRQ_HOLDOVER+:NUM_DOMAINS] = i_servo_status.holdover & ~holdover_r;
    irq_set[IRQ_STEPPED+:NUM_DOMAINS] = i_servo_status.stepped & ~stepped_r;
  end

  assign irq_clear = (write_exec && exec_byte_addr == REG_IRQ_STATUS) ?
      IRQ_BITS'(w_data_r & write_lanes) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      locked_r <= '0;
      holdover_r <= '0;
      stepped_r <= '0;
      swtx_busy_r <= '0;
      drain_all_prev_r <= 1'b1;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (write_exec && exec_byte_addr == REG_IRQ_ENABLE) begin
        irq_enable_r <= write_merged;
      end
      irq_r <= |(irq_status_r & irq_enable_r);
      locked_r <= i_servo_status.locked;
      holdover_r <= i_servo_status.holdover;
      stepped_r <= i_servo_status.stepped;
      swtx_busy_r <= i_swtx_busy;
      drain_all_prev_r <= o_drain.all;
    end
  end

  assign o_irq = i_rst_n && irq_r;

  // drain windows, a load wins over the count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_all_count_r <= 32'(RESET_DRAIN_CYCLES);
      drain_tb_count_r  <= '0;
    end else begin
      if (drain_all_count_r != '0) begin
        drain_all_count_r <= drain_all_count_r - 32'd1;
      end
      for (int tb = 0; tb < NUM_DOMAINS; tb++) begin
        if (drain_restart[tb]) begin
          drain_tb_count_r[tb] <= o_cfg.global_cfg.drain_cycles;
        end else if (drain_tb_count_r[tb] != '0) begin
          drain_tb_count_r[tb] <= drain_tb_count_r[tb] - 32'd1;
        end
      end
    end
  end

  // the post-reset window covers the reset cycles themselves
  assign o_drain.all = !i_rst_n || (drain_all_count_r != '0);
  for (genvar tb = 0; tb < NUM_DOMAINS; tb++) begin : g_drain
    assign o_drain.tb[tb] = i_rst_n && (drain_tb_count_r[tb] != '0);
  end

  // time-base command strobe
  always_comb begin
    logic [16:0] bits;
    bits = (write_exec && exec_byte_addr == REG_TB_COMMAND) ? 17'(w_data_r & write_lanes) : '0;
    o_sw_cmd.set_time = bits[3:0];
    o_sw_cmd.step = bits[7:4];
    o_sw_cmd.rate = bits[11:8];
    o_sw_cmd.slew = bits[15:12];
    o_sw_cmd.snapshot = bits[16];
  end

  // software receive queue window
  assign o_swq_ready = i_rst_n && read_exec && (exec_byte_addr == REG_SWQ_DATA);

  // timestamp record buffers, loaded when empty and emptied by a read of the last word
  assign o_sw_ts_ready = i_rst_n && !sw_ts_full_r;
  assign o_input_ts_ready = i_rst_n && !input_ts_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_ts_full_r <= 1'b0;
      input_ts_full_r <= 1'b0;
    end else begin
      if (i_sw_ts_valid && o_sw_ts_ready) begin
        sw_ts_full_r <= 1'b1;
        sw_ts_r <= i_sw_ts;
      end else if (read_exec && exec_byte_addr == SW_TS_LAST) begin
        sw_ts_full_r <= 1'b0;
      end
      if (i_input_ts_valid && o_input_ts_ready) begin
        input_ts_full_r <= 1'b1;
        input_ts_r <= i_input_ts;
      end else if (read_exec && exec_byte_addr == INPUT_TS_LAST) begin
        input_ts_full_r <= 1'b0;
      end
    end
  end

  // software transmit buffer and send request
  assign o_swtx_write = write_exec && (exec_addr[15:10] == SWTX_BASE[15:10]);
  assign o_swtx_addr  = exec_addr[9:2];
  assign o_swtx_data  = w_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_valid_r  <= 1'b0;
      send_buffer_r <= 1'b0;
      send_length_r <= '0;
      send_port_r   <= '0;
    end else begin
      if (write_exec && exec_byte_addr == REG_SWTX_SEND && !send_valid_r) begin
        send_valid_r  <= 1'b1;
        send_length_r <= write_merged[9:0];
        send_buffer_r <= write_merged[12];
        send_port_r   <= write_merged[18:16];
      end else if (i_swtx_send_ready) begin
        send_valid_r <= 1'b0;
      end
    end
  end

  assign o_swtx_send_valid  = i_rst_n && send_valid_r;
  assign o_swtx_send_buffer = send_buffer_r;
  assign o_swtx_send_length = send_length_r;
  assign o_swtx_send_port   = send_port_r;

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_one_access :
  assert property (@(posedge i_clk) disable iff (in_reset) !(read_exec && write_exec))
  else $error("fz_regs: read and write executed together");

  a_one_source :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(
      {local_hit, config_hit, counter_hit}
  ))
  else $error("fz_regs: address mapped twice");

  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_axil_bvalid && !i_axil_bready) |=> (o_axil_bvalid && $stable(
      o_axil_bresp
  )))
  else $error("fz_regs: write response dropped before ready");

  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_axil_rvalid && !i_axil_rready) |=> (o_axil_rvalid && $stable(
      {o_axil_rdata, o_axil_rresp}
  )))
  else $error("fz_regs: read data changed before ready");

  a_send_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_swtx_send_valid && !i_swtx_send_ready) |=>
      (o_swtx_send_valid && $stable(
      {o_swtx_send_buffer, o_swtx_send_length, o_swtx_send_port}
  )))
  else $error("fz_regs: send request changed before ready");

  a_closed_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_axil_awready || o_axil_wready || o_axil_arready || o_axil_bvalid || o_axil_rvalid
                   || o_swq_ready || o_sw_ts_ready || o_input_ts_ready || o_swtx_send_valid || o_irq))
  else $error("fz_regs: handshake open in reset");

  a_command_one_cycle :
  assert property (@(posedge i_clk) disable iff (in_reset) (o_sw_cmd != '0) |=> (o_sw_cmd == '0))
  else $error("fz_regs: command held for more than one cycle");

  a_epoch_hi_held :
  assert property (@(posedge i_clk) disable iff (in_reset) !epoch_lo_read |=> $stable(epoch_hi_r))
  else $error("fz_regs: high epoch word changed without a read of the low word");

  a_sw_ts_epoch_bits :
  assert property (@(posedge i_clk) disable iff (in_reset)
    sw_ts_full_r |-> sw_ts_words[0][22:21] == sw_ts_words[8][1:0])
  else $error("fz_regs: two-bit epoch of the transmit record differs from its full epoch");

  // requests taken and not yet answered, and how long a whole one waits
  logic [1:0] aw_open_r;
  logic [1:0] w_open_r;
  logic [1:0] ar_open_r;
  logic [2:0] write_wait_r;
  logic [2:0] read_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r    <= '0;
      w_open_r     <= '0;
      ar_open_r    <= '0;
      write_wait_r <= '0;
      read_wait_r  <= '0;
    end else begin
      aw_open_r <= aw_open_r + 2'(i_axil_awvalid && o_axil_awready) - 2'(o_axil_bvalid && i_axil_bready);
      w_open_r <= w_open_r + 2'(i_axil_wvalid && o_axil_wready) - 2'(o_axil_bvalid && i_axil_bready);
      ar_open_r <= ar_open_r + 2'(i_axil_arvalid && o_axil_arready) - 2'(o_axil_rvalid && i_axil_rready);
      write_wait_r <= (aw_open_r != '0 && w_open_r != '0 && !o_axil_bvalid) ? write_wait_r + 3'd1 : '0;
      read_wait_r <= (ar_open_r != '0 && !o_axil_rvalid) ? read_wait_r + 3'd1 : '0;
    end
  end

  a_one_response :
  assert property (@(posedge i_clk) disable iff (in_reset)
    aw_open_r <= 2'd2 && w_open_r <= 2'd2 && ar_open_r <= 2'd1 && write_wait_r <= 3'd2 && read_wait_r <= 3'd1)
  else $error("fz_regs: request lost, answered twice or left waiting");

  a_no_unrequested :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (!o_axil_bvalid || (aw_open_r != '0 && w_open_r != '0)) && (!o_axil_rvalid || ar_open_r != '0))
  else $error("fz_regs: response without a request");
`endif

endmodule
