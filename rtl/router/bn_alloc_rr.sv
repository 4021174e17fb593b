// Round-robin arbiter with two priority levels

module bn_alloc_rr #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req_high,
    input  logic [N-1:0] req_low,
    input  logic         advance,
    output logic [N-1:0] grant,
    output logic         grant_high
);

  // Lowest set bit, with a balanced OR per bit rather than a carry chain
  function automatic logic [N-1:0] lowest(input logic [N-1:0] bits);
    logic [N-1:0] first;
    for (int k = 0; k < N; k++) begin
      first[k] = bits[k] && !(|(bits & ((N'(1) << k) - N'(1))));
    end
    return first;
  endfunction

  // Requesters at or above the next priority position
  logic [N-1:0] mask_q;
  logic [N-1:0] high_masked;
  logic [N-1:0] low_masked;
  logic [N-1:0] high_grant;
  logic [N-1:0] low_grant;

  // Resolve both levels side by side and choose at the end to keep the path short
  assign high_masked = req_high & mask_q;
  assign low_masked  = req_low & mask_q;
  assign high_grant  = (|high_masked) ? lowest(high_masked) : lowest(req_high);
  assign low_grant   = (|low_masked) ? lowest(low_masked) : lowest(req_low);
  assign grant_high  = |req_high;
  assign grant       = grant_high ? high_grant : low_grant;

  // Move priority past the winner, clocked only when it moves
  logic mask_clk;

  bn_clk_gate u_cg (
      .clk    (clk),
      .en     (!rst_n || (advance && (|grant))),
      .test_en(1'b0),
      .gclk   (mask_clk)
  );

  always_ff @(posedge mask_clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (|grant)) begin
      mask_q <= ~((grant << 1) - N'(1));
    end
  end

endmodule
