// Target NI cover points

module bn_cover_ni_tgt
  import bn_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            awvalid,
    input logic            awready,
    input logic            wvalid,
    input logic            rx_valid,
    input logic [VC_W-1:0] rx_vc,
    input logic            rx_tail,
    input logic            rx_poison
);

  // Slice waits for W before it takes AW
  cp_ni_01 :
  cover property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready && !wvalid ##[1:16] awvalid && awready && wvalid);

  // Poisoned tail of a write request
  cp_lk_03_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_valid && (rx_vc == VC_REQ0) && rx_poison && rx_tail);

endmodule
