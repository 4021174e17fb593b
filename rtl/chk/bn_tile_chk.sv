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

  a_idle_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(idle_o))
  else $error("bn_tile_chk %m: idle unknown");

endmodule
