// Formal tier clocks at a phase offset

module bn_fv_clocks (
    input half,
    input drift,
    output reg clk_a,
    output clk_b
);

  // Least number of solver steps between two slips
  localparam SLIP_GAP = 16;

  reg [4:0] since_slip;
  reg toggle_b;

  wire [1:0] slip = $anyseq;
  wire slip_ok = drift && since_slip >= SLIP_GAP;
  wire stall_a = slip_ok && slip == 2'b01;
  wire stall_b = slip_ok && slip == 2'b10;

  // Start tier B in step with tier A, or half a cycle after it
  initial begin
    clk_a = 1'b0;
    toggle_b = 1'b0;
    since_slip = 5'd0;
  end

  // Toggle both clocks every step. Under drift one clock may hold for a step, which moves the
  // other by half a cycle against it.
  always @($global_clock) begin
    if (!stall_a) clk_a <= !clk_a;
    if (!stall_b) toggle_b <= !toggle_b;
    if (stall_a || stall_b) since_slip <= 5'd0;
    else if (since_slip != 5'd31) since_slip <= since_slip + 5'd1;
  end

  assign clk_b = toggle_b ^ half;

endmodule
