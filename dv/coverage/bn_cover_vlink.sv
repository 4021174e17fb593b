// Vertical FIFO cover point

module bn_cover_vlink #(
    parameter int unsigned FILL_W = 4,
    // Largest occupancy the sender can see, from the link pair proof (vlink.sby fill_skew_half)
    parameter int unsigned FILL_MAX = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              link_up,
    input logic [FILL_W-1:0] fill
);

  cp_lk_05 :
  cover property (@(posedge clk) disable iff (!rst_n) link_up && (fill == FILL_W'(FILL_MAX)));

endmodule
