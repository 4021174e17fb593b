// Register block event counter

module bn_csr_counter #(
    parameter  int unsigned INC_W   = 1,
    localparam int unsigned COUNT_W = 32
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  INC_W-1:0] inc_i,
    input  logic               clear_i,
    output logic [COUNT_W-1:0] count_o
);

  logic [INC_W-1:0] inc_q;

  // Register the increment, then add it; a clear drops the increment of its cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_q   <= '0;
      count_o <= '0;
    end else begin
      inc_q <= inc_i;
      if (clear_i) begin
        count_o <= '0;
      end else begin
        count_o <= count_o + COUNT_W'(inc_q);
      end
    end
  end

endmodule
