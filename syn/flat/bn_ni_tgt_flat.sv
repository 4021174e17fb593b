// Target network interface with flat ports for layout

module bn_ni_tgt_flat
  import bn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_next_n,
    input node_t node_i,
    input cfg_t cfg_i,
    output logic m_awvalid,
    input logic m_awready,
    output logic [AXI_ID_W-1:0] m_awid,
    output logic [AXI_ADDR_W-1:0] m_awaddr,
    output logic [AXI_LEN_W-1:0] m_awlen,
    output logic [2:0] m_awsize,
    output logic [1:0] m_awburst,
    output logic m_awlock,
    output logic [3:0] m_awcache,
    output logic [2:0] m_awprot,
    output logic [3:0] m_awqos,
    output logic m_wvalid,
    input logic m_wready,
    output logic [AXI_DATA_W-1:0] m_wdata,
    output logic [AXI_STRB_W-1:0] m_wstrb,
    output logic m_wlast,
    input logic m_bvalid,
    output logic m_bready,
    input logic [AXI_ID_W-1:0] m_bid,
    input logic [1:0] m_bresp,
    output logic m_arvalid,
    input logic m_arready,
    output logic [AXI_ID_W-1:0] m_arid,
    output logic [AXI_ADDR_W-1:0] m_araddr,
    output logic [AXI_LEN_W-1:0] m_arlen,
    output logic [2:0] m_arsize,
    output logic [1:0] m_arburst,
    output logic m_arlock,
    output logic [3:0] m_arcache,
    output logic [2:0] m_arprot,
    output logic [3:0] m_arqos,
    input logic m_rvalid,
    output logic m_rready,
    input logic [AXI_ID_W-1:0] m_rid,
    input logic [AXI_DATA_W-1:0] m_rdata,
    input logic [1:0] m_rresp,
    input logic m_rlast,
    input logic from_router_valid,
    input logic [VC_W-1:0] from_router_vc,
    input flit_t from_router_flit,
    input cost_msg_t from_router_cost,
    input logic from_router_wake,
    input logic from_router_alive,
    input logic from_router_sleep,
    output logic [NUM_VCS-1:0] from_router_credit,
    output logic from_router_ready,
    output logic from_router_hold,
    output logic to_router_valid,
    output logic [VC_W-1:0] to_router_vc,
    output flit_t to_router_flit,
    output cost_msg_t to_router_cost,
    output logic to_router_wake,
    output logic to_router_alive,
    output logic to_router_sleep,
    input logic [NUM_VCS-1:0] to_router_credit,
    input logic to_router_ready,
    input logic to_router_hold,
    output logic idle_o
);

  bn_axi_if axi ();
  bn_link_if from_router ();
  bn_link_if to_router ();

  // Slice port
  assign m_awvalid = axi.awvalid;
  assign axi.awready = m_awready;
  assign m_awid = axi.awid;
  assign m_awaddr = axi.awaddr;
  assign m_awlen = axi.awlen;
  assign m_awsize = axi.awsize;
  assign m_awburst = axi.awburst;
  assign m_awlock = axi.awlock;
  assign m_awcache = axi.awcache;
  assign m_awprot = axi.awprot;
  assign m_awqos = axi.awqos;
  assign m_wvalid = axi.wvalid;
  assign axi.wready = m_wready;
  assign m_wdata = axi.wdata;
  assign m_wstrb = axi.wstrb;
  assign m_wlast = axi.wlast;
  assign axi.bvalid = m_bvalid;
  assign m_bready = axi.bready;
  assign axi.bid = m_bid;
  assign axi.bresp = m_bresp;
  assign m_arvalid = axi.arvalid;
  assign axi.arready = m_arready;
  assign m_arid = axi.arid;
  assign m_araddr = axi.araddr;
  assign m_arlen = axi.arlen;
  assign m_arsize = axi.arsize;
  assign m_arburst = axi.arburst;
  assign m_arlock = axi.arlock;
  assign m_arcache = axi.arcache;
  assign m_arprot = axi.arprot;
  assign m_arqos = axi.arqos;
  assign axi.rvalid = m_rvalid;
  assign m_rready = axi.rready;
  assign axi.rid = m_rid;
  assign axi.rdata = m_rdata;
  assign axi.rresp = m_rresp;
  assign axi.rlast = m_rlast;

  // Router to interface
  assign from_router.valid = from_router_valid;
  assign from_router.vc = from_router_vc;
  assign from_router.flit = from_router_flit;
  assign from_router.cost = from_router_cost;
  assign from_router.wake = from_router_wake;
  assign from_router.alive = from_router_alive;
  assign from_router.sleep = from_router_sleep;
  assign from_router_credit = from_router.credit;
  assign from_router_ready = from_router.ready;
  assign from_router_hold = from_router.hold;

  // Interface to router
  assign to_router_valid = to_router.valid;
  assign to_router_vc = to_router.vc;
  assign to_router_flit = to_router.flit;
  assign to_router_cost = to_router.cost;
  assign to_router_wake = to_router.wake;
  assign to_router_alive = to_router.alive;
  assign to_router_sleep = to_router.sleep;
  assign to_router.credit = to_router_credit;
  assign to_router.ready = to_router_ready;
  assign to_router.hold = to_router_hold;

  bn_ni_tgt u_ni_tgt (
      .clk(clk),
      .rst_n(rst_n),
      .rst_next_n(rst_next_n),
      .node_i(node_i),
      .cfg_i(cfg_i),
      .axi(axi),
      .from_router(from_router),
      .to_router(to_router),
      .idle_o(idle_o)
  );

endmodule
