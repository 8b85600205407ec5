// A long gate-level run of tb_e2e prints its cycle count at a fixed interval, so that a run stopped
// at its time limit still shows how far it got.
module fz_gate_progress #(
    parameter longint unsigned INTERVAL = 16384
) (
    input logic i_clk
);

  longint unsigned cycles = 0;

  always @(posedge i_clk) begin
    cycles++;
    if (cycles % INTERVAL == 0) $display("fz_gate_progress: cycle %0d at %0t", cycles, $time);
  end

endmodule

bind tb_e2e fz_gate_progress u_progress (.i_clk(clk));
