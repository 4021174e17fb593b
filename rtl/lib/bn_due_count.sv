// Credits owed to a sleeping sender

module bn_due_count #(
    parameter int unsigned WIDTH = 4
) (
    input  logic clk,
    input  logic clear_i,
    input  logic advance_i,
    input  logic arrive_i,
    input  logic repay_i,
    output logic owed_o
);

  logic [WIDTH-1:0] due_q;

  assign owed_o = due_q != '0;

  // Count arrivals and take back each repaid credit while one is owed
  always_ff @(posedge clk) begin
    if (clear_i) begin
      due_q <= '0;
    end else if (advance_i) begin
      due_q <= due_q + WIDTH'(arrive_i) - WIDTH'(repay_i && owed_o);
    end
  end

endmodule
