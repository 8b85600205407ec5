package fz_cover_pkg;

  import fz_pkg::*;
  import fz_frame_pkg::*;
  import fz_env_pkg::*;
  import fz_model_pkg::*;
  import fz_top_env_pkg::*;
  import fz_regmap_pkg::*;

  // exchange events
  localparam int XCHG_WRAP_RX = 0;
  localparam int XCHG_WRAP_RESPONSE = 1;
  localparam int XCHG_LATE_FOLLOW_UP = 2;
  localparam int XCHG_LOST_FOLLOW_UP = 3;
  localparam int XCHG_OTHER_REQUESTER = 4;
  localparam int XCHG_NS_RANGE = 5;
  localparam int XCHG_EPOCH = 6;
  localparam int XCHG_FOLLOW_UP_TIMEOUT = 7;

  // store events
  localparam int STORE_HIT = 0;
  localparam int STORE_MISS = 1;
  localparam int STORE_DUPLICATE = 2;
  localparam int STORE_OVERFLOW = 3;
  localparam int STORE_AGED = 4;
  localparam int STORE_FLUSH = 5;
  localparam int STORE_FULL = 6;
  localparam int STORE_RX_TX_SAME_CYCLE = 7;
  localparam int STORE_LOOKUP_BEHIND_INSERT = 8;

  // servo decisions
  localparam int SERVO_STEP = 0;
  localparam int SERVO_SLEW = 1;
  localparam int SERVO_RATE = 2;
  localparam int SERVO_LOCKED = 3;
  localparam int SERVO_OUTLIER = 4;
  localparam int SERVO_HOLDOVER_IN = 5;
  localparam int SERVO_HOLDOVER_OUT = 6;
  localparam int SERVO_WINDOW_CLEAR = 7;

  // time base roles
  localparam int ROLE_ONE_STEP_MASTER = 0;
  localparam int ROLE_TWO_STEP_MASTER = 1;
  localparam int ROLE_SLAVE_PORT = 2;
  localparam int ROLE_E2E_TC = 3;
  localparam int ROLE_P2P_TC = 4;

  // checksum handling of the TX shim
  localparam int CSUM_INCREMENTAL_IPV4 = 0;
  localparam int CSUM_INCREMENTAL_IPV6 = 1;
  localparam int CSUM_IPV4_ZEROED = 2;
  localparam int CSUM_IPV4_ARRIVING_ZERO = 3;
  localparam int CSUM_IPV6_TRAILER = 4;
  localparam int CSUM_IPV6_NO_TRAILER = 5;

  // 1PPS and event inputs
  localparam int INPUT_PPS_ACCEPTED = 0;
  localparam int INPUT_PPS_REJECTED = 1;
  localparam int INPUT_GLITCH = 2;
  localparam int INPUT_EVENT0 = 3;
  localparam int INPUT_EVENT1 = 4;
  localparam int INPUT_EVENT_REJECTED = 5;

  // generated-frame classes in priority order
  localparam int CLASS_FOLLOW_UP = 0;
  localparam int CLASS_RESPONSE = 1;
  localparam int CLASS_EVENT = 2;
  localparam int CLASS_SOFTWARE = 3;

  // interfaces that a reset can cut
  localparam int IF_PCS_RX = 0;
  localparam int IF_MAC_TX = 1;
  localparam int IF_MAC_RX = 2;
  localparam int IF_PCS_TX = 3;
  localparam int IF_CPU_IN = 4;
  localparam int IF_CPU_OUT = 5;
  localparam int IF_AXIL = 6;

  localparam int DEPTH_BANK = 64;

  typedef struct {
    fz_drop_e drop;
    fz_encap_e encap;
    longint unsigned cycle;
  } fz_drop_seen_t;

  class fz_cover;
    fz_top_env env;
    fz_cfg_t cfg;
    fz_rx_model parser;
    fz_tx_model tx_model;

    // sampled values
    int drop_encap;
    int tags;
    int encap;
    int event_type;
    int port;
    int role;
    int csum_case;
    int store_event;
    int xchg_event;
    int tb;
    int decision;
    int input_event;
    int held_index;
    int class_pair;
    int irq_bit;
    int irq_action;
    int irq_pin;
    int interface_cut;

    covergroup cg_rx_drop;
      cp_drop_encap: coverpoint drop_encap {
        bins xgmii_l2 = {DROP_XGMII * 4 + ENCAP_L2};
        bins xgmii_ipv4 = {DROP_XGMII * 4 + ENCAP_IPV4};
        bins xgmii_ipv6 = {DROP_XGMII * 4 + ENCAP_IPV6};
        bins fcs_l2 = {DROP_FCS * 4 + ENCAP_L2};
        bins fcs_ipv4 = {DROP_FCS * 4 + ENCAP_IPV4};
        bins fcs_ipv6 = {DROP_FCS * 4 + ENCAP_IPV6};
        bins version_l2 = {DROP_VERSION * 4 + ENCAP_L2};
        bins version_ipv4 = {DROP_VERSION * 4 + ENCAP_IPV4};
        bins version_ipv6 = {DROP_VERSION * 4 + ENCAP_IPV6};
        bins len_frame_l2 = {DROP_LEN_FRAME * 4 + ENCAP_L2};
        bins len_frame_ipv4 = {DROP_LEN_FRAME * 4 + ENCAP_IPV4};
        bins len_frame_ipv6 = {DROP_LEN_FRAME * 4 + ENCAP_IPV6};
        bins len_type_l2 = {DROP_LEN_TYPE * 4 + ENCAP_L2};
        bins len_type_ipv4 = {DROP_LEN_TYPE * 4 + ENCAP_IPV4};
        bins len_type_ipv6 = {DROP_LEN_TYPE * 4 + ENCAP_IPV6};
        bins domain_l2 = {DROP_DOMAIN * 4 + ENCAP_L2};
        bins domain_ipv4 = {DROP_DOMAIN * 4 + ENCAP_IPV4};
        bins domain_ipv6 = {DROP_DOMAIN * 4 + ENCAP_IPV6};
        bins ipv4_opt_ipv4 = {DROP_IPV4_OPT * 4 + ENCAP_IPV4};
        bins ipv4_frag_ipv4 = {DROP_IPV4_FRAG * 4 + ENCAP_IPV4};
        bins udp_len_ipv4 = {DROP_UDP_LEN * 4 + ENCAP_IPV4};
        bins udp_len_ipv6 = {DROP_UDP_LEN * 4 + ENCAP_IPV6};
        bins ipv6_ext_ipv6 = {DROP_IPV6_EXT * 4 + ENCAP_IPV6};
      }
    endgroup

    covergroup cg_rx_shim_tags;
      cp_tags: coverpoint tags {bins untagged = {0}; bins one = {1}; bins two = {2};}
      cp_encap: coverpoint encap {bins l2 = {ENCAP_L2}; bins ipv4 = {ENCAP_IPV4}; bins ipv6 = {ENCAP_IPV6};}
      cp_event: coverpoint event_type {
        bins sync = {MSG_SYNC};
        bins delay_req = {MSG_DELAY_REQ};
        bins pdelay_req = {MSG_PDELAY_REQ};
        bins pdelay_resp = {MSG_PDELAY_RESP};
      }
      x_tags_encap_event: cross cp_tags, cp_encap, cp_event;
    endgroup

    covergroup cg_tx_shim_tags;
      cp_tags: coverpoint tags {bins untagged = {0}; bins one = {1}; bins two = {2};}
      cp_encap: coverpoint encap {bins l2 = {ENCAP_L2}; bins ipv4 = {ENCAP_IPV4}; bins ipv6 = {ENCAP_IPV6};}
      cp_event: coverpoint event_type {
        bins sync = {MSG_SYNC};
        bins delay_req = {MSG_DELAY_REQ};
        bins pdelay_req = {MSG_PDELAY_REQ};
        bins pdelay_resp = {MSG_PDELAY_RESP};
      }
      x_tags_encap_event: cross cp_tags, cp_encap, cp_event;
    endgroup

    covergroup cg_role;
      cp_port: coverpoint port {bins port[] = {[0:7]};}
      cp_role: coverpoint role {
        bins one_step_master = {ROLE_ONE_STEP_MASTER};
        bins two_step_master = {ROLE_TWO_STEP_MASTER};
        bins slave = {ROLE_SLAVE_PORT};
        bins e2e_tc = {ROLE_E2E_TC};
        bins p2p_tc = {ROLE_P2P_TC};
      }
      x_port_role: cross cp_port, cp_role;
    endgroup

    covergroup cg_tx_checksum;
      cp_case: coverpoint csum_case {
        bins incremental_ipv4 = {CSUM_INCREMENTAL_IPV4};
        bins incremental_ipv6 = {CSUM_INCREMENTAL_IPV6};
        bins ipv4_zeroed = {CSUM_IPV4_ZEROED};
        bins ipv4_arriving_zero = {CSUM_IPV4_ARRIVING_ZERO};
        bins ipv6_trailer = {CSUM_IPV6_TRAILER};
        bins ipv6_no_trailer = {CSUM_IPV6_NO_TRAILER};
      }
    endgroup

    covergroup cg_store;
      cp_event: coverpoint store_event {
        bins hit = {STORE_HIT};
        bins miss = {STORE_MISS};
        bins duplicate = {STORE_DUPLICATE};
        bins overflow = {STORE_OVERFLOW};
        bins aged = {STORE_AGED};
        bins flush = {STORE_FLUSH};
        bins full_bank = {STORE_FULL};
        bins rx_tx_same_cycle = {STORE_RX_TX_SAME_CYCLE};
        bins lookup_behind_insert = {STORE_LOOKUP_BEHIND_INSERT};
      }
    endgroup

    covergroup cg_exchange;
      cp_event: coverpoint xchg_event {
        bins sequence_wrap_rx = {XCHG_WRAP_RX};
        bins sequence_wrap_response = {XCHG_WRAP_RESPONSE};
        bins late_follow_up = {XCHG_LATE_FOLLOW_UP};
        bins lost_follow_up = {XCHG_LOST_FOLLOW_UP};
        bins other_requester = {XCHG_OTHER_REQUESTER};
        bins ns_range = {XCHG_NS_RANGE};
        bins epoch_mismatch = {XCHG_EPOCH};
        bins follow_up_timeout = {XCHG_FOLLOW_UP_TIMEOUT};
      }
    endgroup

    covergroup cg_servo;
      cp_tb: coverpoint tb {bins tb[] = {[0:3]};}
      cp_decision: coverpoint decision {
        bins step = {SERVO_STEP};
        bins slew = {SERVO_SLEW};
        bins rate = {SERVO_RATE};
        bins locked = {SERVO_LOCKED};
        bins outlier = {SERVO_OUTLIER};
        bins holdover_in = {SERVO_HOLDOVER_IN};
        bins holdover_out = {SERVO_HOLDOVER_OUT};
        bins window_clear = {SERVO_WINDOW_CLEAR};
      }
      x_tb_decision: cross cp_tb, cp_decision;
    endgroup

    covergroup cg_pps_input;
      cp_event: coverpoint input_event {
        bins pps_accepted = {INPUT_PPS_ACCEPTED};
        bins pps_rejected = {INPUT_PPS_REJECTED};
        bins glitch = {INPUT_GLITCH};
        bins event0 = {INPUT_EVENT0};
        bins event1 = {INPUT_EVENT1};
        bins event_rejected = {INPUT_EVENT_REJECTED};
      }
    endgroup

    covergroup cg_gen_held;
      cp_index: coverpoint held_index {bins position[] = {[0:15]}; bins beyond = {[16:$]};}
    endgroup

    // a higher class leaving right behind a lower one
    covergroup cg_gen_preempt;
      cp_pair: coverpoint class_pair {
        bins follow_up_after_response = {CLASS_FOLLOW_UP * 4 + CLASS_RESPONSE};
        bins follow_up_after_event = {CLASS_FOLLOW_UP * 4 + CLASS_EVENT};
        bins follow_up_after_software = {CLASS_FOLLOW_UP * 4 + CLASS_SOFTWARE};
        bins response_after_event = {CLASS_RESPONSE * 4 + CLASS_EVENT};
        bins response_after_software = {CLASS_RESPONSE * 4 + CLASS_SOFTWARE};
        bins event_after_software = {CLASS_EVENT * 4 + CLASS_SOFTWARE};
      }
    endgroup

    covergroup cg_swq;
      cp_port: coverpoint port {bins rate_drop = {[0:7]};}
    endgroup

    covergroup cg_irq;
      cp_bit: coverpoint irq_bit {
        bins swq = {0};
        bins sw_ts = {1};
        bins input_ts = {2};
        bins swtx_done = {3};
        bins ts_overflow = {4};
        bins sw_queue_drop = {5};
        bins servo_cmd_dropped = {6};
        bins sw_ts_overflow = {8};
        bins pps_rejected = {9};
        bins event_rejected = {10};
        bins drain_done = {11};
        bins locked = {12};
        bins lock_lost = {13};
        bins holdover = {14};
        bins stepped = {15};
      }
      cp_action: coverpoint irq_action {bins raised = {1}; bins cleared = {0};}
      x_bit_action: cross cp_bit, cp_action;
    endgroup

    covergroup cg_irq_pin;
      cp_level: coverpoint irq_pin {bins rise = {1}; bins fall = {0};}
    endgroup

    covergroup cg_reset_cut;
      cp_interface: coverpoint interface_cut {
        bins pcs_rx = {IF_PCS_RX};
        bins mac_tx = {IF_MAC_TX};
        bins mac_rx = {IF_MAC_RX};
        bins pcs_tx = {IF_PCS_TX};
        bins cpu_in = {IF_CPU_IN};
        bins cpu_out = {IF_CPU_OUT};
        bins axil = {IF_AXIL};
      }
    endgroup

    // progress through the monitors' lists
    int rx_in_done[PORTS];
    int tx_in_done[PORTS];
    int mac_rx_done[PORTS];
    int pcs_tx_done[PORTS];
    int host_done;
    int cpu_out_done;
    fz_xgmii_frame tx_in_by_start[PORTS][longint unsigned];

    // register reads as last seen
    logic [31:0] port_count[PORTS][PORT_COUNTERS];
    logic [31:0] global_count[GLOBAL_COUNTERS];
    logic [31:0] irq_seen;
    logic [31:0] irq_clear_written;
    logic [3:0] holdover_seen;
    int occupancy_seen[PORTS];
    bit flush_armed[PORTS];

    // frames that a counter will confirm
    fz_drop_seen_t drops_pending[PORTS][$];
    int other_requester_pending;
    int ns_range_pending;

    // servo configuration and time bus history
    bit servo_enable[NUM_DOMAINS];
    int servo_port[NUM_DOMAINS];
    bit servo_pps[NUM_DOMAINS];
    int servo_window[NUM_DOMAINS];
    longint servo_gate[NUM_DOMAINS];
    longint unsigned sw_command_edge;
    bit sw_command_seen;
    fz_time_bus_t bus_last;
    bit bus_last_valid;
    s128_t increment_last[NUM_DOMAINS];
    bit slew_running[NUM_DOMAINS];
    int slew_tail[NUM_DOMAINS];
    s128_t one_way[NUM_DOMAINS][$];

    // exchange state of slave ports, per port and time base
    bit sync_seen[PORTS][NUM_DOMAINS];
    logic [15:0] sync_sequence[PORTS][NUM_DOMAINS];
    bit sync_waiting[PORTS][NUM_DOMAINS];
    s128_t sync_arrival[PORTS][NUM_DOMAINS];
    bit response_seen[PORTS];
    logic [15:0] response_sequence[PORTS];

    // insert cycles per port, for the same-cycle and lookup bins
    longint unsigned rx_insert_cycles[PORTS][$];
    longint unsigned tx_insert_cycles[PORTS][$];

    // pins
    bit pps_level;
    longint unsigned pps_rise_edge;
    int pps_filter = 4;
    bit pps_enable;
    bit irq_last;
    bit rst_last;
    bit cpu_in_open;
    bit cpu_out_open;
    int cpu_out_beats;
    int cpu_in_port;
    longint unsigned cpu_in_ends[PORTS][$];
    int last_class = -1;
    longint unsigned last_class_end;

    // +cover_log lists every sample in cover_samples.txt of the test's folder, in either simulator
    int log_file;
    int log_lines[string];

    function new(fz_top_env env, string outdir);
      this.env = env;
      if ($test$plusargs("cover_log")) log_file = $fopen({outdir, "/cover_samples.txt"}, "w");
      parser = new();
      tx_model = new();
      cg_rx_drop = new();
      cg_rx_shim_tags = new();
      cg_tx_shim_tags = new();
      cg_role = new();
      cg_tx_checksum = new();
      cg_store = new();
      cg_exchange = new();
      cg_servo = new();
      cg_pps_input = new();
      cg_gen_held = new();
      cg_gen_preempt = new();
      cg_swq = new();
      cg_irq = new();
      cg_irq_pin = new();
      cg_reset_cut = new();
      restart();
    endfunction

    // what a reset clears in the block clears here too
    function void restart();
      cfg = '0;
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        cfg.tb[t].domain = 8'(t);
        servo_enable[t] = 0;
        servo_pps[t] = 0;
        servo_port[t] = 0;
        servo_window[t] = 32;
        servo_gate[t] = 1000;
        increment_last[t] = 0;
        slew_running[t] = 0;
        slew_tail[t] = 0;
        one_way[t].delete();
      end
      cfg.global_cfg.drain_cycles = 32'h0008_0000;
      foreach (port_count[p, k]) port_count[p][k] = 0;
      foreach (global_count[k]) global_count[k] = 0;
      foreach (drops_pending[p]) drops_pending[p].delete();
      foreach (occupancy_seen[p]) begin
        occupancy_seen[p] = 0;
        flush_armed[p] = 0;
        response_seen[p] = 0;
        rx_insert_cycles[p].delete();
        tx_insert_cycles[p].delete();
      end
      foreach (sync_seen[p, t]) begin
        sync_seen[p][t] = 0;
        sync_waiting[p][t] = 0;
      end
      irq_seen = 0;
      irq_clear_written = 0;
      holdover_seen = 0;
      other_requester_pending = 0;
      ns_range_pending = 0;
      pps_filter = 4;
      pps_enable = 0;
      bus_last_valid = 0;
      cpu_out_open = 0;
      cpu_out_beats = 0;
      last_class = -1;
      foreach (cpu_in_ends[p]) cpu_in_ends[p].delete();
    endfunction

    function void log_sample(string line);
      if (log_file == 0) return;
      if (!log_lines.exists(line)) log_lines[line] = 0;
      log_lines[line]++;
    endfunction

    function void close();
      if (log_file == 0) return;
      foreach (log_lines[line]) $fwrite(log_file, "%s %0d\n", line, log_lines[line]);
      $fclose(log_file);
      log_file = 0;
    endfunction

    function void sample_store(int event_id);
      store_event = event_id;
      cg_store.sample();
      log_sample($sformatf("cg_store %0d", store_event));
    endfunction

    function void sample_exchange(int event_id);
      xchg_event = event_id;
      cg_exchange.sample();
      log_sample($sformatf("cg_exchange %0d", xchg_event));
    endfunction

    function void sample_servo(int time_base, int event_id);
      tb = time_base;
      decision = event_id;
      cg_servo.sample();
      log_sample($sformatf("cg_servo %0d %0d", tb, decision));
    endfunction

    function void sample_input(int event_id);
      input_event = event_id;
      cg_pps_input.sample();
      log_sample($sformatf("cg_pps_input %0d", input_event));
    endfunction

    function void sample_role(int port_index, int role_id);
      port = port_index;
      role = role_id;
      cg_role.sample();
      log_sample($sformatf("cg_role %0d %0d", port, role));
    endfunction

    // called at every clock edge after the environment has taken the block's outputs
    function void step(fz_top_out_t outs, fz_time_bus_t bus, bit rst_n, bit cpu_in_beat, bit cpu_in_last,
                       logic [3:0] cpu_in_user, bit cpu_out_valid, bit cpu_out_ready, bit cpu_out_last, bit pps_pin);
      longint unsigned edge_number = env.edge_count;

      // reset, and what it cut
      if (rst_last && !rst_n) begin
        for (int p = 0; p < env.num_ports; p++) begin
          if (env.rx_in_mon[p].current != null) cut(IF_PCS_RX);
          if (env.tx_in_mon[p].current != null) cut(IF_MAC_TX);
          if (env.mac_rx_mon[p].current != null) cut(IF_MAC_RX);
          if (env.pcs_tx_mon[p].current != null) cut(IF_PCS_TX);
        end
        if (cpu_in_open) cut(IF_CPU_IN);
        if (cpu_out_open) cut(IF_CPU_OUT);
        if (env.host.busy_op) cut(IF_AXIL);
      end
      if (!rst_n) begin
        if (rst_last) restart();
        cpu_in_open = 0;
        cpu_out_open = 0;
        rst_last = rst_n;
        irq_last = 0;
        catch_up();
        return;
      end
      rst_last = rst_n;
      if (cpu_in_beat && cpu_in_user[3]) cpu_in_port = int'(cpu_in_user[2:0]);
      if (cpu_in_beat) cpu_in_open = !cpu_in_last;
      if (cpu_in_beat && cpu_in_last) trapped_end(cpu_in_port, edge_number);

      registers();
      rx_inputs();
      tx_inputs();
      rx_outputs();
      tx_outputs();
      generated(cpu_out_valid, cpu_out_ready, cpu_out_last, edge_number);
      time_bus(bus, edge_number);
      pins(outs.irq, pps_pin, edge_number);
    endfunction

    function void cut(int which);
      interface_cut = which;
      cg_reset_cut.sample();
      log_sample($sformatf("cg_reset_cut %0d", interface_cut));
    endfunction

    // lists filled during reset hold nothing that the block did
    function void catch_up();
      for (int p = 0; p < PORTS; p++) begin
        rx_in_done[p] = env.rx_in_mon[p].frames.size();
        tx_in_done[p] = env.tx_in_mon[p].frames.size();
        mac_rx_done[p] = env.mac_rx_mon[p].frames.size();
        pcs_tx_done[p] = env.pcs_tx_mon[p].frames.size();
        tx_in_by_start[p].delete();
      end
      host_done = env.host.done.size();
      cpu_out_done = env.cpu_out.frames.size();
    endfunction

    function void registers();
      while (host_done < env.host.done.size()) begin
        fz_axil_done_t access = env.host.done[host_done];
        host_done++;
        if (access.resp !== 2'b00) continue;
        if (access.op.write) written(access.op.addr, access.op.data, access.cycle);
        else read(access.op.addr, access.rdata);
      end
    endfunction

    function void written(logic [15:0] addr, logic [31:0] data, longint unsigned cycle);
      env.apply_write(cfg, addr, data);
      if (addr == REG_CONTROL && data[0]) begin
        foreach (port_count[p, k]) port_count[p][k] = 0;
        foreach (global_count[k]) global_count[k] = 0;
      end
      if (addr == REG_IRQ_STATUS) irq_clear_written |= data;
      if (addr == REG_TB_COMMAND && data[15:0] != 0) begin
        sw_command_edge = cycle;
        sw_command_seen = 1;
      end
      if (addr == REG_PPS_IN_CTRL) begin
        pps_enable = data[0];
        pps_filter = (data[15:8] == 0) ? 1 : int'(data[15:8]);
      end
      for (int t = 0; t < NUM_DOMAINS; t++) begin
        if (addr == tb_reg(t, 16'h08)) begin
          servo_enable[t] = data[0];
          servo_pps[t] = data[1];
          servo_port[t] = int'(data[6:4]);
          servo_window[t] = (data[14:8] == 0) ? 1 : int'(data[14:8]);
        end
        if (addr == tb_reg(t, 16'h10)) servo_gate[t] = longint'(data);
      end
      for (int p = 0; p < env.num_ports; p++)
        if (addr == port_reg(p, 16'h00) && !data[0] && occupancy_seen[p] > 0) flush_armed[p] = 1;
    endfunction

    function void read(logic [15:0] addr, logic [31:0] data);
      for (int p = 0; p < env.num_ports; p++) begin
        if (addr >= port_counter(p, 0) && addr < port_counter(p, PORT_COUNTERS)) begin
          int k = (addr - port_counter(p, 0)) / 4;
          logic [31:0] gained = data - port_count[p][k];
          port_count[p][k] = data;
          if (gained != 0) port_counted(p, k);
        end
        if (addr == store_occupancy(p)) begin
          if (data[7:0] == DEPTH_BANK) sample_store(STORE_FULL);
          if (data[7:0] == 0 && flush_armed[p]) sample_store(STORE_FLUSH);
          if (data[7:0] != 0 || flush_armed[p]) flush_armed[p] = 0;
          occupancy_seen[p] = int'(data[7:0]);
        end
      end
      if (addr >= global_counter(0) && addr < global_counter(GLOBAL_COUNTERS)) begin
        int k = (addr - global_counter(0)) / 4;
        logic [31:0] gained = data - global_count[k];
        global_count[k] = data;
        if (gained != 0) global_counted(k);
      end
      if (addr == REG_IRQ_STATUS) irq_read(data);
      if (addr == REG_TB_STATUS) begin
        for (int t = 0; t < NUM_DOMAINS; t++) begin
          if (data[4+t] && !holdover_seen[t]) sample_servo(t, SERVO_HOLDOVER_IN);
          if (!data[4+t] && holdover_seen[t]) sample_servo(t, SERVO_HOLDOVER_OUT);
          if (data[t]) sample_servo(t, SERVO_LOCKED);
        end
        holdover_seen = data[7:4];
      end
      if (addr == REG_INPUT_TS && data[31]) begin
        case (data[1:0])
          2'd0: sample_input(INPUT_PPS_ACCEPTED);
          2'd1: sample_input(INPUT_EVENT0);
          2'd2: sample_input(INPUT_EVENT1);
          default: ;
        endcase
      end
    endfunction

    // a drop counter confirms the frames that the reference parser gave its reason
    function void port_counted(int p, int k);
      if (k >= int'(DROP_XGMII) && k <= int'(DROP_IPV6_EXT)) begin
        bit [3:0] encaps = 0;
        for (int i = drops_pending[p].size() - 1; i >= 0; i--) begin
          if (int'(drops_pending[p][i].drop) != k) continue;
          encaps[drops_pending[p][i].encap] = 1;
          drops_pending[p].delete(i);
        end
        for (int e = 1; e < 4; e++) begin
          if (!encaps[e]) continue;
          drop_encap = 4 * k + e;
          cg_rx_drop.sample();
          log_sample($sformatf("cg_rx_drop %0d %0d", drop_encap / 4, drop_encap % 4));
        end
      end
      case (k)
        CNT_TS_DUPLICATE: sample_store(STORE_DUPLICATE);
        CNT_TS_OVERFLOW: sample_store(STORE_OVERFLOW);
        CNT_TS_AGED: sample_store(STORE_AGED);
        CNT_SW_RATE_DROP: begin
          port = p;
          cg_swq.sample();
          log_sample($sformatf("cg_swq %0d", port));
        end
        default: ;
      endcase
    endfunction

    function void global_counted(int k);
      case (k)
        GCNT_EPOCH_DISCARD: sample_exchange(XCHG_EPOCH);
        GCNT_IDENTITY_DISCARD: if (other_requester_pending > 0) begin
          sample_exchange(XCHG_OTHER_REQUESTER);
          other_requester_pending = 0;
        end
        GCNT_NS_RANGE_DISCARD: if (ns_range_pending > 0) begin
          sample_exchange(XCHG_NS_RANGE);
          ns_range_pending = 0;
        end
        GCNT_FOLLOW_UP_TIMEOUT: sample_exchange(XCHG_FOLLOW_UP_TIMEOUT);
        GCNT_PPS_REJECTED: sample_input(INPUT_PPS_REJECTED);
        GCNT_EVENT_REJECTED: sample_input(INPUT_EVENT_REJECTED);
        GCNT_SYNC_NO_TS, GCNT_DELAY_REQ_NO_TS: sample_store(STORE_MISS);
        default: ;
      endcase
    endfunction

    // a bit counts as cleared when a read finds it low after a read found it high and a one was
    // written to it in between
    function void irq_read(logic [31:0] data);
      for (int b = 0; b < 28; b++) begin
        irq_bit = (b < 12) ? b : 12 + (b - 12) / 4;
        if (data[b]) begin
          irq_action = 1;
          cg_irq.sample();
          log_sample($sformatf("cg_irq %0d %0d", irq_bit, irq_action));
          if (b >= 20 && b < 24) sample_servo(b - 20, SERVO_HOLDOVER_IN);
          if (b >= 12 && b < 16) sample_servo(b - 12, SERVO_LOCKED);
          irq_seen[b] = 1;
          irq_clear_written[b] = 0;
        end else if (irq_seen[b] && irq_clear_written[b]) begin
          irq_action = 0;
          cg_irq.sample();
          log_sample($sformatf("cg_irq %0d %0d", irq_bit, irq_action));
          irq_seen[b] = 0;
          irq_clear_written[b] = 0;
        end
      end
    endfunction

    static function int tag_depth(const ref fz_bytes_t data);
      if (data.size() < 18) return 0;
      if (!(get16(data, 12) inside {16'h8100, 16'h88A8})) return 0;
      return (get16(data, 16) == 16'h8100) ? 2 : 1;
    endfunction

    static function fz_bytes_t received(fz_xgmii_frame frame);
      fz_bytes_t data = frame.data;
      if (frame.error_index >= 0) while (data.size() > frame.error_index) void'(data.pop_back());
      return data;
    endfunction

    function void rx_inputs();
      for (int p = 0; p < env.num_ports; p++) begin
        while (rx_in_done[p] < env.rx_in_mon[p].frames.size()) begin
          fz_xgmii_frame frame = env.rx_in_mon[p].frames[rx_in_done[p]];
          fz_bytes_t data = received(frame);
          fz_rx_result result;
          rx_in_done[p]++;
          // a frame that ends on an error character instead of a terminate is still a drop
          if (!frame.terminated && !frame.error_char) continue;
          result = parser.parse(data, frame.error_char, cfg);
          if (!result.is_ptp) continue;
          if (result.drop != DROP_NONE) begin
            fz_drop_seen_t seen = '{drop: result.drop, encap: result.encap, cycle: frame.term_cycle};
            if (drops_pending[p].size() > 256) void'(drops_pending[p].pop_front());
            drops_pending[p].push_back(seen);
            continue;
          end
          if (result.tb < 0) continue;
          if (result.event_msg && rx_inserts(p, result)) note_insert(p, frame.term_cycle + 4, 1);
          slave_exchange(p, result, frame);
        end
      end
    endfunction

    function bit rx_inserts(int p, fz_rx_result result);
      fz_role_e context_role = cfg.ctx[p][result.tb].role;
      if (!cfg.port[p].enable) return 0;
      case (result.ptp.msg_type)
        MSG_SYNC: return context_role == ROLE_SLAVE || cfg.port[p].sw_timestamps;
        MSG_DELAY_REQ: return context_role == ROLE_MASTER || cfg.port[p].sw_timestamps;
        default: return (env.use_p2p && cfg.port[p].peer_enable) || cfg.port[p].sw_timestamps;
      endcase
    endfunction

    // an RX and a TX insert of one bank in the same cycle
    function void note_insert(int p, longint unsigned cycle, bit rx);
      if (rx) begin
        for (int i = 0; i < tx_insert_cycles[p].size(); i++) if (tx_insert_cycles[p][i] == cycle) sample_store(STORE_RX_TX_SAME_CYCLE);
        rx_insert_cycles[p].push_back(cycle);
        if (rx_insert_cycles[p].size() > 16) void'(rx_insert_cycles[p].pop_front());
      end else begin
        for (int i = 0; i < rx_insert_cycles[p].size(); i++) if (rx_insert_cycles[p][i] == cycle) sample_store(STORE_RX_TX_SAME_CYCLE);
        tx_insert_cycles[p].push_back(cycle);
        if (tx_insert_cycles[p].size() > 16) void'(tx_insert_cycles[p].pop_front());
      end
      for (int i = 0; i < cpu_in_ends[p].size(); i++) if (behind_insert(cpu_in_ends[p][i], cycle)) sample_store(STORE_LOOKUP_BEHIND_INSERT);
    endfunction

    // a trapped frame is decided four cycles after its last beat and looks up its timestamp after that
    static function bit behind_insert(longint unsigned frame_end, longint unsigned insert_cycle);
      return insert_cycle >= frame_end + 4 && insert_cycle <= frame_end + 8;
    endfunction

    function void trapped_end(int p, longint unsigned cycle);
      if (p >= env.num_ports) return;
      for (int i = 0; i < rx_insert_cycles[p].size(); i++) if (behind_insert(cycle, rx_insert_cycles[p][i])) sample_store(STORE_LOOKUP_BEHIND_INSERT);
      for (int i = 0; i < tx_insert_cycles[p].size(); i++) if (behind_insert(cycle, tx_insert_cycles[p][i])) sample_store(STORE_LOOKUP_BEHIND_INSERT);
      cpu_in_ends[p].push_back(cycle);
      if (cpu_in_ends[p].size() > 4) void'(cpu_in_ends[p].pop_front());
    endfunction

    // sequence and Follow_Up order at a slave context, and the one-way term that the servo gates
    function void slave_exchange(int p, fz_rx_result result, fz_xgmii_frame frame);
      int t = result.tb;
      fz_ptp_msg msg = result.ptp;
      if (cfg.ctx[p][t].role != ROLE_SLAVE) return;
      if (msg.ts_ns >= 32'd1_000_000_000 && msg.msg_type inside {MSG_SYNC, MSG_FOLLOW_UP, MSG_DELAY_RESP})
        ns_range_pending++;
      if (msg.msg_type == MSG_DELAY_RESP && {msg.req_clock_id, msg.req_port_num} != {cfg.global_cfg.clock_id, 16'(p + 1)})
        other_requester_pending++;
      if (msg.msg_type == MSG_SYNC) begin
        if (sync_seen[p][t] && sync_sequence[p][t] == 16'hFFFF && msg.sequence_id == 16'h0000)
          sample_exchange(XCHG_WRAP_RX);
        if (sync_waiting[p][t]) sample_exchange(XCHG_LOST_FOLLOW_UP);
        sync_seen[p][t] = 1;
        sync_sequence[p][t] = msg.sequence_id;
        sync_waiting[p][t] = msg.two_step();
        if (env.time_bus.has(frame.start_cycle))
          sync_arrival[p][t] = time_units(env.time_bus.at(frame.start_cycle).dom[t]) - s128_t'(cfg.port[p].rx_latency);
        else sync_arrival[p][t] = 0;
        if (!msg.two_step() && sync_arrival[p][t] != 0) one_way_term(p, t, msg, msg);
      end
      if (msg.msg_type == MSG_FOLLOW_UP && sync_seen[p][t]) begin
        if (seq_ahead(sync_sequence[p][t], msg.sequence_id)) sample_exchange(XCHG_LATE_FOLLOW_UP);
        if (msg.sequence_id == sync_sequence[p][t] && sync_waiting[p][t]) begin
          sync_waiting[p][t] = 0;
          if (sync_arrival[p][t] != 0) one_way_term(p, t, msg, msg);
        end
      end
    endfunction

    // master-to-slave term in 2^-16 ns against the minimum of the last window of terms
    function void one_way_term(int p, int t, fz_ptp_msg origin, fz_ptp_msg corrected);
      s128_t origin_units = (s128_t'(origin.ts_sec) * 1_000_000_000 + s128_t'(origin.ts_ns)) * 65536;
      s128_t term = sync_arrival[p][t] - origin_units - s128_t'(corrected.correction);
      s128_t least;
      if (!servo_enable[t] || servo_pps[t] || servo_port[t] != p) return;
      if (one_way[t].size() != 0 && servo_gate[t] != 0) begin
        least = one_way[t][0];
        for (int i = 0; i < one_way[t].size(); i++) if (one_way[t][i] < least) least = one_way[t][i];
        if (term - least > s128_t'(servo_gate[t]) * 65536) begin
          sample_servo(t, SERVO_OUTLIER);
          return;
        end
      end
      one_way[t].push_back(term);
      while (one_way[t].size() > servo_window[t]) void'(one_way[t].pop_front());
    endfunction

    function void tx_inputs();
      for (int p = 0; p < env.num_ports; p++) begin
        while (tx_in_done[p] < env.tx_in_mon[p].frames.size()) begin
          fz_xgmii_frame frame = env.tx_in_mon[p].frames[tx_in_done[p]];
          tx_in_done[p]++;
          if (frame.terminated) tx_in_by_start[p][frame.start_cycle] = frame;
        end
      end
    endfunction

    function void rx_outputs();
      for (int p = 0; p < env.num_ports; p++) begin
        while (mac_rx_done[p] < env.mac_rx_mon[p].frames.size()) begin
          fz_xgmii_frame frame = env.mac_rx_mon[p].frames[mac_rx_done[p]];
          mac_rx_done[p]++;
          if (frame.terminated && !frame.error_char) shim_tags(frame.data, 1);
        end
      end
    endfunction

    function void shim_tags(fz_bytes_t data, bit rx);
      fz_rx_result result = parser.parse(data, 0, cfg);
      if (!result.is_ptp || !result.event_msg || result.drop != DROP_NONE) return;
      tags = tag_depth(data);
      encap = int'(result.encap);
      event_type = int'(result.ptp.msg_type);
      if (rx) cg_rx_shim_tags.sample();
      else cg_tx_shim_tags.sample();
      log_sample($sformatf("%s %0d %0d %0d", rx ? "cg_rx_shim_tags" : "cg_tx_shim_tags", tags, encap, event_type));
    endfunction

    function void tx_outputs();
      for (int p = 0; p < env.num_ports; p++) begin
        while (pcs_tx_done[p] < env.pcs_tx_mon[p].frames.size()) begin
          fz_xgmii_frame frame = env.pcs_tx_mon[p].frames[pcs_tx_done[p]];
          fz_xgmii_frame sent;
          pcs_tx_done[p]++;
          if (!frame.terminated || frame.error_char) continue;
          if (!tx_in_by_start[p].exists(frame.start_cycle - SHIM_LATENCY)) continue;
          sent = tx_in_by_start[p][frame.start_cycle-SHIM_LATENCY];
          tx_in_by_start[p].delete(frame.start_cycle - SHIM_LATENCY);
          // a frame spoiled in a drain window is judged as it entered the shim
          shim_tags(received(sent), 0);
          egress(p, sent, frame);
        end
      end
    endfunction

    // what the TX shim did to one frame, from the frame before and after it
    function void egress(int p, fz_xgmii_frame sent, fz_xgmii_frame frame);
      fz_bytes_t sent_bytes = received(sent);
      fz_bytes_t out_bytes = frame.data;
      fz_rx_result result = parser.parse(sent_bytes, sent.error_char, cfg);
      fz_tx_result tx;
      fz_ptp_msg msg;
      bit own;
      bit corrected = 0;
      bit stamped = 0;
      int t;
      if (!result.is_ptp || result.tb < 0 || sent_bytes.size() != out_bytes.size()) return;
      msg = result.ptp;
      t = result.tb;
      own = {msg.clock_id, msg.port_num} == {cfg.global_cfg.clock_id, 16'(p + 1)};
      if (result.ptp_off + 44 <= sent_bytes.size()) begin
        for (int i = 8; i < 16; i++) corrected |= sent_bytes[result.ptp_off+i] != out_bytes[result.ptp_off+i];
        for (int i = 34; i < 44; i++) stamped |= sent_bytes[result.ptp_off+i] != out_bytes[result.ptp_off+i];
      end

      // roles
      if (own && msg.msg_type == MSG_SYNC && !msg.two_step() && stamped) sample_role(p, ROLE_ONE_STEP_MASTER);
      if (own && msg.msg_type == MSG_FOLLOW_UP) begin
        sample_role(p, ROLE_TWO_STEP_MASTER);
        sample_store(STORE_HIT);
      end
      if (own && msg.msg_type == MSG_DELAY_REQ && cfg.ctx[p][t].role == ROLE_SLAVE) sample_role(p, ROLE_SLAVE_PORT);
      if (own && msg.msg_type == MSG_DELAY_RESP) sample_store(STORE_HIT);
      if (!own && corrected && msg.msg_type inside {MSG_SYNC, MSG_DELAY_REQ}) begin
        if (cfg.tb[t].tc_mode == TC_E2E) sample_role(p, ROLE_E2E_TC);
        if (cfg.tb[t].tc_mode == TC_P2P && msg.msg_type == MSG_SYNC) sample_role(p, ROLE_P2P_TC);
      end

      // a master's answers follow the requester's sequenceId across its wrap
      if (own && msg.msg_type == MSG_DELAY_RESP) begin
        if (response_seen[p] && response_sequence[p] == 16'hFFFF && msg.sequence_id == 16'h0000)
          sample_exchange(XCHG_WRAP_RESPONSE);
        response_seen[p] = 1;
        response_sequence[p] = msg.sequence_id;
      end

      // egress insert
      if (result.event_msg) begin
        fz_time_bus_t capture = '0;
        fz_drain_t drain = '0;
        tx = tx_model.predict(p, sent_bytes, sent.error_char, cfg, capture, drain);
        if (tx.insert && tx.consumer != CONS_SW) note_insert(p, sent.term_cycle + 3, 0);
      end

      // checksum upkeep
      if (result.event_msg && (corrected || stamped) && result.encap != ENCAP_L2 && result.udp_off >= 0) begin
        logic [15:0] checksum_before = get16(sent_bytes, result.udp_off + 6);
        logic [15:0] checksum_after = get16(out_bytes, result.udp_off + 6);
        int udp_length = get16(sent_bytes, result.udp_off + 4);
        int message_length = get16(sent_bytes, result.ptp_off + 2);
        if (result.encap == ENCAP_IPV4) begin
          if (checksum_before == 0 && checksum_after == 0) csum_case = CSUM_IPV4_ARRIVING_ZERO;
          else if (stamped && checksum_after == 0) csum_case = CSUM_IPV4_ZEROED;
          else csum_case = CSUM_INCREMENTAL_IPV4;
        end else begin
          if (!stamped) csum_case = CSUM_INCREMENTAL_IPV6;
          else if (udp_length >= message_length + 10) csum_case = CSUM_IPV6_TRAILER;
          else csum_case = CSUM_IPV6_NO_TRAILER;
        end
        cg_tx_checksum.sample();
        log_sample($sformatf("cg_tx_checksum %0d", csum_case));
      end
    endfunction

    static function int frame_class(fz_parsed parsed, bit own);
      if (!own || !parsed.ok || !parsed.is_ptp) return CLASS_SOFTWARE;
      case (parsed.ptp.msg_type)
        MSG_FOLLOW_UP: return CLASS_FOLLOW_UP;
        MSG_PDELAY_RESP_FU, MSG_DELAY_RESP, MSG_PDELAY_RESP: return CLASS_RESPONSE;
        MSG_SYNC, MSG_DELAY_REQ, MSG_PDELAY_REQ: return CLASS_EVENT;
        default: return CLASS_SOFTWARE;
      endcase
    endfunction

    function void generated(bit valid, bit ready, bit last, longint unsigned edge_number);
      if (valid && !ready) begin
        held_index = cpu_out_beats;
        cg_gen_held.sample();
        log_sample($sformatf("cg_gen_held %0d", held_index));
      end
      if (valid && ready) begin
        cpu_out_open = !last;
        cpu_out_beats = last ? 0 : cpu_out_beats + 1;
      end
      while (cpu_out_done < env.cpu_out.frames.size()) begin
        fz_stream_frame frame = env.cpu_out.frames[cpu_out_done];
        fz_bytes_t body = frame.data;
        fz_parsed parsed = parse_frame(body);
        bit own = parsed.ok && parsed.is_ptp && parsed.ptp.clock_id == cfg.global_cfg.clock_id &&
            parsed.ptp.port_num == 16'(frame.port + 1);
        int this_class = frame_class(parsed, own);
        cpu_out_done++;
        if (last_class > this_class && frame.first_cycle <= last_class_end + 1) begin
          class_pair = 4 * this_class + last_class;
          cg_gen_preempt.sample();
          log_sample($sformatf("cg_gen_preempt %0d %0d", class_pair / 4, class_pair % 4));
        end
        last_class = this_class;
        last_class_end = frame.last_cycle;
      end
    endfunction

    // a bus time in 2^-32 ns, which the rate word and the slew need
    static function s128_t exact_units(fz_time_t value);
      return s128_t'(((u128_t'(value.sec) * 1_000_000_000 + u128_t'(value.ns)) << 32) + u128_t'(value.frac));
    endfunction

    // servo decisions as the time bus shows them. A phase change within 40 cycles of a software
    // command is taken as the command's.
    function void time_bus(fz_time_bus_t bus, longint unsigned edge_number);
      bit software = sw_command_seen && edge_number - sw_command_edge < 40;
      if (bus_last_valid) begin
        s128_t free_step = exact_units(bus.free_time) - exact_units(bus_last.free_time);
        for (int t = 0; t < NUM_DOMAINS; t++) begin
          s128_t increment = exact_units(bus.dom[t]) - exact_units(bus_last.dom[t]) - free_step;
          if (slew_tail[t] > 0) slew_tail[t]--;
          if (bus.epoch[t] != bus_last.epoch[t]) begin
            bit stepped = increment > (s128_t'(1) <<< 32) || increment < -(s128_t'(1) <<< 32);
            one_way[t].delete();
            if (servo_enable[t]) sample_servo(t, SERVO_WINDOW_CLEAR);
            if (servo_enable[t] && !software) sample_servo(t, stepped ? SERVO_STEP : SERVO_SLEW);
            slew_running[t] = !stepped;
            increment_last[t] = stepped ? increment_last[t] : increment;
          end else if (increment != increment_last[t]) begin
            if (slew_running[t]) begin
              slew_running[t] = 0;
              slew_tail[t] = 2;
            end else if (slew_tail[t] == 0 && servo_enable[t] && !software) begin
              sample_servo(t, SERVO_RATE);
            end
            increment_last[t] = increment;
          end
        end
      end
      bus_last = bus;
      bus_last_valid = 1;
    endfunction

    function void pins(bit irq, bit pps_pin, longint unsigned edge_number);
      if (irq != irq_last) begin
        irq_pin = irq;
        cg_irq_pin.sample();
        log_sample($sformatf("cg_irq_pin %0d", irq_pin));
      end
      irq_last = irq;
      if (pps_pin && !pps_level) pps_rise_edge = edge_number;
      if (!pps_pin && pps_level && pps_enable && edge_number - pps_rise_edge < pps_filter) sample_input(INPUT_GLITCH);
      pps_level = pps_pin;
    endfunction
  endclass

endpackage
