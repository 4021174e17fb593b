// Tile port checks

module bn_tile_chk (
    input logic clk,
    input logic rst_n,
    input logic port_open_next_i,
    input logic s_awready,
    input logic s_wready,
    input logic s_bvalid,
    input logic s_arready,
    input logic s_rvalid,
    input logic m_awvalid,
    input logic m_wvalid,
    input logic m_bready,
    input logic m_arvalid,
    input logic m_rready,
    input logic reset_copy,
    input logic [1:0] vlink_offer,
    input logic router_en,
    input logic [1:0] vlink_en,
    input logic idle_o
);

  // Judge each cycle by the port-open value loaded at the edge that starts it
  a_closed_in_reset :
  assert property (@(posedge clk) !port_open_next_i ##1 1'b1 |-> !(s_awready || s_wready ||
      s_bvalid || s_arready || s_rvalid || m_awvalid || m_wvalid || m_bready || m_arvalid ||
      m_rready))
  else $error("bn_tile_chk %m: AXI handshake signal asserted while the tile is in reset");

  // Each vertical link's copy of the router domain reset follows the reset itself
  a_vlink_reset_copy :
  assert property (@(posedge clk) disable iff (!rst_n) reset_copy)
  else $error("bn_tile_chk %m: vertical link copy of the router domain reset differs from it");

  // A vertical link takes a flit, cost entry or credit from the router exactly when the router
  // moves past it. A link clocked alone would take it twice, and a router clocked alone would
  // lose it.
  a_vlink_offer_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) ((vlink_offer & ~vlink_en) == '0)
      && (router_en || ((vlink_offer & vlink_en) == '0)))
  else $error("bn_tile_chk %m: router offer to a vertical link with only one of them clocked");

  a_idle_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(idle_o))
  else $error("bn_tile_chk %m: idle unknown");

endmodule
