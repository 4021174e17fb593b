// Sticky answer to a sleep request

module bn_sticky_hold (
    input  logic clk,
    input  logic rst_n,
    input  logic sleep_i,
    input  logic ready_i,
    output logic hold_o
);

  // Raise once ready and keep it until the sleep falls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_o <= 1'b0;
    end else begin
      hold_o <= sleep_i && (hold_o || ready_i);
    end
  end

endmodule
