// Initiator NI port checker

module bn_ni_init_port_chk
  import bn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   awvalid,
    input logic                   awready,
    input logic                   wvalid,
    input logic                   wready,
    input logic                   arvalid,
    input logic                   arready,
    input logic                   bvalid,
    input logic                   bready,
    input logic  [  AXI_ID_W-1:0] bid,
    input logic  [           1:0] bresp,
    input logic                   rvalid,
    input logic                   rready,
    input logic  [  AXI_ID_W-1:0] rid,
    input logic  [AXI_DATA_W-1:0] rdata,
    input logic  [           1:0] rresp,
    input logic                   rlast,
    input logic                   tx_valid,
    input logic  [      VC_W-1:0] tx_vc,
    input flit_t                  tx_flit,
    input logic  [   NUM_VCS-1:0] rx_credit
);

  // Known control outputs
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {awready, wready, arready, bvalid, rvalid, tx_valid, rx_credit}
  ))
  else $error("unknown control output");

  // Responses held while stalled
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bid
  ) && $stable(
      bresp
  ))
  else $error("B changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("R changed while stalled");

  // Nothing offered or accepted in reset, after the first reset cycle
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !(awready || wready || arready || bvalid || rvalid || tx_valid || rx_credit != '0))
  else $error("ready, valid or credit high in reset");

  // Request VCs only, one-flit reads, no poison from the NI
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> !tx_vc[1] && !tx_flit.poison)
  else $error("request flit on a response VC or poisoned");

  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_vc == VC_REQ1 |->
                   tx_flit.head && tx_flit.tail)
  else $error("read request longer than one flit");

  // Credits only for response VCs
  assert property (@(posedge clk) disable iff (!rst_n) rx_credit[VC_REQ1:VC_REQ0] == '0)
  else $error("credit returned for a request VC");

  // Address channels observed for coverage
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && !arready);
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && !wready);

endmodule
