// Round-robin entry pick

module bn_cost_pick #(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  WIDTH-1:0] req_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o
);

  // Lowest set bit of a mask
  function automatic logic [INDEX_W-1:0] lowest(input logic [WIDTH-1:0] mask);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (mask[i]) index = INDEX_W'(i);
    end
    return index;
  endfunction

  logic [INDEX_W-1:0] last_q;
  logic [  WIDTH-1:0] above;
  logic [  WIDTH-1:0] req_above;

  // Prefer requests above the last pick, then wrap
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      above[i] = INDEX_W'(i) > last_q;
    end
  end

  assign req_above = req_i & above;
  assign valid_o   = req_i != '0;
  assign index_o   = (req_above != '0) ? lowest(req_above) : lowest(req_i);

  // Remember the last pick
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= INDEX_W'(WIDTH - 1);
    end else if (valid_o) begin
      last_q <= index_o;
    end
  end

endmodule
