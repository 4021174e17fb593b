// Free value in every step

module bn_fv_anyseq (
    output [63:0] value
);

  assign value = $anyseq;

endmodule
