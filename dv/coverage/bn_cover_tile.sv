// Tile cover points

module bn_cover_tile
  import bn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             up_link,
    input logic                             down_link,
    input logic [NUM_VCS-1:0][CREDIT_W-1:0] up_count,
    input logic [NUM_VCS-1:0][CREDIT_W-1:0] down_count
);

  logic up_link_q;
  logic down_link_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_link_q   <= 1'b0;
      down_link_q <= 1'b0;
    end else begin
      up_link_q   <= up_link;
      down_link_q <= down_link;
    end
  end

  // Vertical link comes up while the router input behind it still holds flits
  cp_lk_04 :
  cover property (@(posedge clk) disable iff (!rst_n)
      (up_link && !up_link_q && (up_count != '0)) || (down_link && !down_link_q && (down_count != '0)));

endmodule
