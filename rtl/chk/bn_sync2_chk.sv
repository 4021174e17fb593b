// Synchronizer checks

module bn_sync2_chk #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit GRAY_CHECK = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  // Output known out of reset
  a_q_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(q))
  else $error("bn_sync2: unknown output");

  // Follow the input two edges later
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) |-> q == $past(
      d, 2
  ))
  else $error("bn_sync2: output is not the input of two edges before");

  // A gray-coded input changes at most one bit per local edge. A jump back to the reset value is
  // allowed because the far end clears its counter when its own tier resets.
  if (GRAY_CHECK) begin : g_gray
    a_gray_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> ($countones(
        d ^ $past(d)
    ) <= 1) || (d == RESET_VALUE))
    else $error("bn_sync2: gray input changed from %h to %h in one edge", $past(d), d);
  end

endmodule

bind bn_sync2 bn_sync2_chk #(
    .WIDTH(WIDTH),
    .RESET_VALUE(RESET_VALUE),
    .GRAY_CHECK(GRAY_CODED)
) u_bn_sync2_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (d),
    .q    (q)
);
