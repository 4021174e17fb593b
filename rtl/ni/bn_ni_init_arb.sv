// Round-robin arbiter

module bn_ni_init_arb #(
    parameter  int unsigned N     = 32,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    input  logic             stay,
    output logic             grant_valid,
    output logic [    N-1:0] grant_onehot,
    output logic [IDX_W-1:0] grant_index
);

  logic [N-1:0] above_q;

  // Keep the lowest set bit, using a log-depth prefix OR so no ripple chain forms
  function automatic logic [N-1:0] lowest_set(input logic [N-1:0] bits);
    logic [N-1:0] at_or_above;
    at_or_above = bits;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      at_or_above = at_or_above | (at_or_above << shift);
    end
    return bits & ~(at_or_above << 1);
  endfunction

  // Encode a one-hot vector with one OR tree per bit
  function automatic logic [IDX_W-1:0] encode(input logic [N-1:0] onehot);
    logic [IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < N; i++) begin
      index = index | ({IDX_W{onehot[i]}} & IDX_W'(i));
    end
    return index;
  endfunction

  // Find the lowest requester above the last grant, else the lowest overall
  logic [N-1:0] masked;

  assign masked       = req & above_q;
  assign grant_valid  = |req;
  assign grant_onehot = (|masked) ? lowest_set(masked) : lowest_set(req);
  assign grant_index  = encode(grant_onehot);

  // Move the pointer past the committed grant, or keep it there while the winner stays
  logic [N-1:0] from_grant;

  always_comb begin
    from_grant = grant_onehot;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      from_grant = from_grant | (from_grant << shift);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_q <= '0;
    end else if (advance && grant_valid) begin
      above_q <= stay ? from_grant : (from_grant << 1);
    end
  end

endmodule
