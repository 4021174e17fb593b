// Free value fixed for the whole run

module bn_fv_anyconst (
    output [63:0] value
);

  assign value = $anyconst;

endmodule
