// Round-robin entry pick

module bn_cost_pick #(
    parameter int unsigned WIDTH = 64,  // power of two
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  WIDTH-1:0] req_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o
);

  // Lowest set bit of a mask, as a tree of pairwise choices to keep it log-deep
  function automatic logic [INDEX_W-1:0] lowest(input logic [WIDTH-1:0] mask);
    logic [  WIDTH-1:0] valid;
    logic [INDEX_W-1:0] index [WIDTH];
    for (int i = 0; i < WIDTH; i++) begin
      valid[i] = mask[i];
      index[i] = '0;
    end
    for (int level = 0; level < INDEX_W; level++) begin
      for (int n = 0; n < (WIDTH >> (level + 1)); n++) begin
        if (valid[2*n]) begin
          index[n] = index[2*n];
        end else begin
          index[n] = index[2*n+1] | (INDEX_W'(1) << level);
        end
        valid[n] = valid[2*n] || valid[2*n+1];
      end
    end
    return index[0];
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
