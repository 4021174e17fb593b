// Formal bond delay of one solver step

module bn_fv_delay (
    input [255:0] d,
    output reg [255:0] q
);

  initial q = 256'd0;

  always @($global_clock) begin
    q <= d;
  end

endmodule
