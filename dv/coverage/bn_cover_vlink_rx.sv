// Vertical link bring-up cover point

module bn_cover_vlink_rx (
    input logic clk,
    input logic rst_n,
    input logic up,
    input logic primed,
    input logic all_own
);

  logic up_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= up;
    end
  end

  // Session starts while the router input still holds flits of the last one. Until primed, a
  // missing credit only means that the router has not advertised its depth since its reset.
  cp_lk_04 :
  cover property (@(posedge clk) disable iff (!rst_n) up && !up_q && primed && !all_own);

endmodule
