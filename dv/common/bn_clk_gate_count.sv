// Clock gate enable counter

module bn_clk_gate_count (
    input logic clk,
    input logic en,
    input logic test_en
);

  localparam longint unsigned PERIOD = 2500;

  longint unsigned enabled;
  longint unsigned window_from;
  longint unsigned window_to;

  // Count over a window given in tier clock cycles from time zero
  initial begin
    enabled = 0;
    window_from = PERIOD * longint'(bn_dv_pkg::plusarg_uint("count_start", 0));
    window_to = window_from + PERIOD * longint'(bn_dv_pkg::plusarg_uint("count_cycles", 0));
  end

  // The input clock may itself be gated, so only cycles that reach this gate count
  always @(posedge clk) begin
    if ((en || test_en) && $time >= window_from && $time < window_to) enabled <= enabled + 1;
  end

  final $display("enable_count %m %0d", enabled);

endmodule

bind bn_clk_gate bn_clk_gate_count u_enable_count (
    .clk(clk),
    .en(en),
    .test_en(test_en)
);
