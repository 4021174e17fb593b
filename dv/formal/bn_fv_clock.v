// Formal clock on the solver step

module bn_fv_clock (
    output reg clk
);

  initial clk = 1'b0;

  always @($global_clock) begin
    clk <= !clk;
  end

endmodule
