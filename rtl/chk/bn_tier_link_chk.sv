// Horizontal link checks in a tier

module bn_tier_link_chk
  import bn_pkg::*;
  import bn_top_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    localparam int unsigned T = MESH_X * MESH_Y
) (
    input logic      clk,
    input logic      rst_n,
    input link_fwd_t east_fwd  [T],
    input link_bwd_t east_bwd  [T],
    input link_fwd_t west_fwd  [T],
    input link_bwd_t west_bwd  [T],
    input link_fwd_t north_fwd [T],
    input link_bwd_t north_bwd [T],
    input link_fwd_t south_fwd [T],
    input link_bwd_t south_bwd [T]
);

  for (genvar t = 0; t < T; t++) begin : g_tile
    localparam int unsigned X = t % MESH_X;
    localparam int unsigned Y = t / MESH_X;

    // East neighbor
    if (X + 1 < MESH_X) begin : g_east
      bn_tier_link_pair_chk u_pair (
          .clk  (clk),
          .rst_n(rst_n),
          .a_fwd(east_fwd[t]),
          .a_bwd(east_bwd[t]),
          .b_fwd(west_fwd[t+1]),
          .b_bwd(west_bwd[t+1])
      );
    end

    // North neighbor
    if (Y + 1 < MESH_Y) begin : g_north
      bn_tier_link_pair_chk u_pair (
          .clk  (clk),
          .rst_n(rst_n),
          .a_fwd(north_fwd[t]),
          .a_bwd(north_bwd[t]),
          .b_fwd(south_fwd[t+MESH_X]),
          .b_bwd(south_bwd[t+MESH_X])
      );
    end
  end

endmodule
