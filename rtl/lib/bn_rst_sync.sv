// Reset synchronizer

module bn_rst_sync (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [1:0] stages;

  // Assert at once, release on the second edge
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      stages <= 2'b00;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  assign rst_out_n = stages[1];

endmodule
