// cells on the proof's own global clock, which read_slang cannot express
module fz_formal_past (
    input      i_value,
    output reg o_past
);
  initial o_past = 1'b0;
  always @($global_clock) o_past <= i_value;
endmodule

module fz_formal_free (
    output o_value
);
  assign o_value = $anyseq;
endmodule
