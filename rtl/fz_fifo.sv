module fz_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  // arrays up to this size stay in flops
  localparam int FLOP_BITS_MAX = 4096;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_r;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  // no transfer either way while in reset
  assign o_ready = i_rst_n && (count_r != COUNT_W'(DEPTH));
  assign o_count = count_r;

  // occupancy, output stage included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (push != pop) begin
      count_r <= push ? count_r + 1'b1 : count_r - 1'b1;
    end
  end

`ifndef SYNTHESIS
  // a reset released at a clock edge is already high when the checks of that edge are judged,
  // so they also stand down while its sampled value is low
  // verilog_format: off
  let in_reset = !i_rst_n || !$sampled(i_rst_n);
  // verilog_format: on
`endif

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
        end
        if (pop) begin
          rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem[wr_ptr_r] <= i_data;
      end
    end

    assign o_valid = i_rst_n && (count_r != '0);
    assign o_data  = mem[rd_ptr_r];
  end else begin : g_ram
    // two-entry output buffer fed by ram reads, so a pop every cycle keeps up with read latency
    localparam int OUT_DEPTH = 2;

    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [COUNT_W-1:0] ram_count_r;
    logic read_issue;
    logic read_pending_r;
    logic [WIDTH-1:0] ram_rdata;
    logic [OUT_DEPTH-1:0][WIDTH-1:0] out_data_r;
    logic [1:0] out_count_r;
    logic out_push;
    logic [1:0] out_room;

    // a read may start while buffered plus pending entries stay within the buffer
    assign out_room   = OUT_DEPTH[1:0] - out_count_r - {1'b0, read_pending_r} + {1'b0, pop};
    assign read_issue = i_rst_n && (ram_count_r != '0) && (out_room != 2'd0);
    assign out_push   = read_pending_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
        ram_count_r <= '0;
        read_pending_r <= 1'b0;
      end else begin
        if (push) begin
          wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
        end
        if (read_issue) begin
          rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
        end
        if (push != read_issue) begin
          ram_count_r <= push ? ram_count_r + 1'b1 : ram_count_r - 1'b1;
        end
        read_pending_r <= read_issue;
      end
    end

    fz_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (push),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_data),
        .i_re   (read_issue),
        .i_raddr(rd_ptr_r),
        .o_rdata(ram_rdata)
    );

    // output buffer, head in entry 0
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_count_r <= '0;
      end else begin
        out_count_r <= out_count_r + {1'b0, out_push} - {1'b0, pop};
      end
    end

    always_ff @(posedge i_clk) begin
      case ({
        pop, out_push
      })
        2'b01:   out_data_r[out_count_r[0]] <= ram_rdata;
        2'b10:   out_data_r[0] <= out_data_r[1];
        2'b11: begin
          if (out_count_r == 2'd1) begin
            out_data_r[0] <= ram_rdata;
          end else begin
            out_data_r[0] <= out_data_r[1];
            out_data_r[1] <= ram_rdata;
          end
        end
        default: ;
      endcase
    end

    assign o_valid = i_rst_n && (out_count_r != '0);
    assign o_data  = out_data_r[0];

`ifndef SYNTHESIS
    a_out_bound :
    assert property (@(posedge i_clk) disable iff (in_reset)
      (int'(out_count_r) + int'(read_pending_r)) <= OUT_DEPTH)
    else $error("fz_fifo: output buffer overrun");

    a_split_count :
    assert property (@(posedge i_clk) disable iff (in_reset)
      count_r == ram_count_r + COUNT_W'(out_count_r) + COUNT_W'(read_pending_r))
    else $error("fz_fifo: occupancy out of step");
`endif
  end

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) count_r <= COUNT_W'(DEPTH))
  else $error("fz_fifo: count %0d past depth %0d", count_r, DEPTH);

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (in_reset) (count_r == COUNT_W'(DEPTH)) |-> !push)
  else $error("fz_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (in_reset) (count_r == '0) |-> !pop)
  else $error("fz_fifo: pop while empty");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )))
  else $error("fz_fifo: output changed while waiting for ready");

  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_valid && !o_ready))
  else $error("fz_fifo: handshake open in reset");

  a_empty_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (count_r == '0))
  else $error("fz_fifo: not empty after reset");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (in_reset) !$isunknown({i_valid, i_ready}))
  else $error("fz_fifo: unknown valid or ready");

  // reference queue, also proved in the formal harness with one tracked item
  logic [WIDTH-1:0] model_data[DEPTH];
  logic [PTR_W-1:0] model_head_r;
  logic [PTR_W-1:0] model_tail_r;
  logic [COUNT_W-1:0] model_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_head_r  <= '0;
      model_tail_r  <= '0;
      model_count_r <= '0;
    end else begin
      if (push) begin
        model_data[model_tail_r] <= i_data;
        model_tail_r <= (model_tail_r == PTR_W'(DEPTH - 1)) ? '0 : model_tail_r + 1'b1;
      end
      if (pop) begin
        model_head_r <= (model_head_r == PTR_W'(DEPTH - 1)) ? '0 : model_head_r + 1'b1;
      end
      model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  a_order :
  assert property (@(posedge i_clk) disable iff (in_reset) !pop || (o_data === model_data[model_head_r]))
  else $error("fz_fifo: item out of order, lost or repeated");

  a_ready_full :
  assert property (@(posedge i_clk) disable iff (in_reset) o_ready == (model_count_r != COUNT_W'(DEPTH)))
  else $error("fz_fifo: ready differs from the occupancy");
`endif

endmodule
