// Device reset synchronizer

// Two flops with no asynchronous clear, as a device in a chip takes its tier's reset pin. They
// start in reset, because a model has no power-on state of its own.
module bn_dev_rst_sync (
    input  logic clk,
    input  logic pin_rst_n,
    output logic rst_n
);

  logic first = 1'b0;
  logic second = 1'b0;

  always @(posedge clk) begin
    first  <= pin_rst_n;
    second <= first;
  end

  assign rst_n = second;

endmodule
