module fz_regs_counters
  import fz_pkg::*;
  import fz_regs_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  fz_port_events_t   [NUM_PORTS-1:0] i_port_events,
    input  fz_global_events_t                 i_global_events,
    input  logic                              i_clear,
    input  logic              [         15:2] i_addr,
    output logic                              o_hit,
    output logic              [         31:0] o_rdata
);

  logic [NUM_PORTS-1:0][PORT_COUNTERS-1:0] port_pulse;
  logic [GLOBAL_COUNTERS-1:0] global_pulse;
  logic [NUM_PORTS-1:0][PORT_COUNTERS-1:0][31:0] port_count_r;
  logic [GLOBAL_COUNTERS-1:0][31:0] global_count_r;

  // event bits in counter order
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_pulse
    assign port_pulse[port] = {
      i_port_events[port].tx_edit_refused,
      i_port_events[port].rx_edit_refused,
      i_port_events[port].peer.body_discard,
      i_port_events[port].peer.foreign,
      i_port_events[port].peer.follow_up_duplicate,
      i_port_events[port].peer.follow_up_late,
      i_port_events[port].peer.follow_up_lost,
      i_port_events[port].peer.resp_duplicate,
      i_port_events[port].peer.resp_late,
      i_port_events[port].peer.resp_lost,
      i_port_events[port].tx_drained,
      i_port_events[port].tx_no_trailer,
      i_port_events[port].cpu_malformed,
      i_port_events[port].sw_queue_drop,
      i_port_events[port].sw_rate_drop,
      i_port_events[port].ts_aged,
      i_port_events[port].ts_overflow,
      i_port_events[port].ts_duplicate,
      i_port_events[port].rx_drop
    };
  end

  assign global_pulse = {
    i_global_events.delay_req_no_ts,
    i_global_events.sync_no_ts,
    i_global_events.event_rejected,
    i_global_events.pps_rejected,
    i_global_events.sw_ts_overflow,
    i_global_events.note_overflow,
    i_global_events.follow_up_timeout,
    i_global_events.ns_range_discard,
    i_global_events.identity_discard,
    i_global_events.epoch_discard,
    i_global_events.servo_cmd_dropped
  };

  // wrapping counters, a clear wins over an increment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      port_count_r   <= '0;
      global_count_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int index = 0; index < PORT_COUNTERS; index++) begin
          if (port_pulse[port][index]) begin
            port_count_r[port][index] <= port_count_r[port][index] + 32'd1;
          end
        end
      end
      for (int index = 0; index < GLOBAL_COUNTERS; index++) begin
        if (global_pulse[index]) begin
          global_count_r[index] <= global_count_r[index] + 32'd1;
        end
      end
    end
  end

  // read port
  logic port_sel;
  logic global_sel;
  logic [2:0] port_index;
  logic [4:0] port_counter;
  logic [3:0] global_counter;

  assign port_index = i_addr[9:7];
  assign port_counter = i_addr[6:2];
  assign global_counter = i_addr[5:2];
  assign port_sel = (i_addr[15:10] == PORT_COUNTER_BASE[15:10]) && (int'(port_index) < NUM_PORTS)
      && (int'(port_counter) < PORT_COUNTERS);
  assign global_sel = (i_addr[15:6] == GLOBAL_COUNTER_BASE[15:6]) && (int'(global_counter) < GLOBAL_COUNTERS);
  assign o_hit = port_sel || global_sel;

  // read mux as a tree over arrays padded to powers of two
  logic [7:0][31:0][31:0] port_words;
  logic [15:0][31:0] global_words;

  always_comb begin
    port_words   = '0;
    global_words = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < PORT_COUNTERS; index++) begin
        port_words[port][index] = port_count_r[port][index];
      end
    end
    for (int index = 0; index < GLOBAL_COUNTERS; index++) begin
      global_words[index] = global_count_r[index];
    end
  end

  assign o_rdata = port_sel ? port_words[port_index][port_counter] :
      (global_sel ? global_words[global_counter] : '0);

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on

  a_pulses_known :
  assert property (@(posedge i_clk) disable iff (in_reset) !$isunknown({port_pulse, global_pulse}))
  else $error("fz_regs_counters: unknown event pulse");
`endif

endmodule
