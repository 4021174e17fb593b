// Least-of-three assignment of bn_cost recompute S2, as written and as faulted by mutant M24

module m24_least #(
    parameter bit FAULT = 1'b0
) (
    input  logic [7:0] cand_0,
    input  logic [7:0] cand_1,
    input  logic [7:0] cand_2,
    output logic [7:0] least
);

  logic [7:0] low_xy;

  // Take the lower of x and y, then of that and z
  always_comb begin
    low_xy = (cand_1 < cand_0) ? cand_1 : cand_0;
    if (FAULT) begin
      least = (cand_2 <= low_xy) ? cand_2 : low_xy;
    end else begin
      least = (cand_2 < low_xy) ? cand_2 : low_xy;
    end
  end

endmodule
