// Reset synchronizer

module bn_rst_sync (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic meta;

  // Sample the pin on two plain flops
  // Both edges of the pin pass through both flops. An asynchronous clear would let the fall
  // reach the logic behind the synchronizer between clock edges.
  always_ff @(posedge clk) begin
    meta      <= rst_in_n;
    rst_out_n <= meta;
  end

endmodule
