// Free values for the formal harness

module bn_fv_anyseq (
    output [63:0] value
);

  assign value = $anyseq;

endmodule

module bn_fv_anyconst (
    output [63:0] value
);

  assign value = $anyconst;

endmodule
