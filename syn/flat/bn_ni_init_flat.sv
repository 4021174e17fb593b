// Initiator network interface with flat ports for layout

module bn_ni_init_flat
  import bn_pkg::*;
#(
    parameter logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT,
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic rst_next_n,
    input logic por_n,
    input node_t node_i,
    input cfg_t cfg_i,
    input logic s_awvalid,
    output logic s_awready,
    input logic [AXI_ID_W-1:0] s_awid,
    input logic [AXI_ADDR_W-1:0] s_awaddr,
    input logic [AXI_LEN_W-1:0] s_awlen,
    input logic [2:0] s_awsize,
    input logic [1:0] s_awburst,
    input logic s_awlock,
    input logic [3:0] s_awcache,
    input logic [2:0] s_awprot,
    input logic [3:0] s_awqos,
    input logic s_wvalid,
    output logic s_wready,
    input logic [AXI_DATA_W-1:0] s_wdata,
    input logic [AXI_STRB_W-1:0] s_wstrb,
    input logic s_wlast,
    output logic s_bvalid,
    input logic s_bready,
    output logic [AXI_ID_W-1:0] s_bid,
    output logic [1:0] s_bresp,
    input logic s_arvalid,
    output logic s_arready,
    input logic [AXI_ID_W-1:0] s_arid,
    input logic [AXI_ADDR_W-1:0] s_araddr,
    input logic [AXI_LEN_W-1:0] s_arlen,
    input logic [2:0] s_arsize,
    input logic [1:0] s_arburst,
    input logic s_arlock,
    input logic [3:0] s_arcache,
    input logic [2:0] s_arprot,
    input logic [3:0] s_arqos,
    output logic s_rvalid,
    input logic s_rready,
    output logic [AXI_ID_W-1:0] s_rid,
    output logic [AXI_DATA_W-1:0] s_rdata,
    output logic [1:0] s_rresp,
    output logic s_rlast,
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
    input logic recover_i,
    output logic idle_o,
    output logic held_o,
    output logic stale_o,
    output logic decerr_o,
    output logic poison_o
);

  bn_axi_if axi ();
  bn_link_if to_router ();
  bn_link_if from_router ();

  // Initiator port
  assign axi.awvalid = s_awvalid;
  assign s_awready = axi.awready;
  assign axi.awid = s_awid;
  assign axi.awaddr = s_awaddr;
  assign axi.awlen = s_awlen;
  assign axi.awsize = s_awsize;
  assign axi.awburst = s_awburst;
  assign axi.awlock = s_awlock;
  assign axi.awcache = s_awcache;
  assign axi.awprot = s_awprot;
  assign axi.awqos = s_awqos;
  assign axi.wvalid = s_wvalid;
  assign s_wready = axi.wready;
  assign axi.wdata = s_wdata;
  assign axi.wstrb = s_wstrb;
  assign axi.wlast = s_wlast;
  assign s_bvalid = axi.bvalid;
  assign axi.bready = s_bready;
  assign s_bid = axi.bid;
  assign s_bresp = axi.bresp;
  assign axi.arvalid = s_arvalid;
  assign s_arready = axi.arready;
  assign axi.arid = s_arid;
  assign axi.araddr = s_araddr;
  assign axi.arlen = s_arlen;
  assign axi.arsize = s_arsize;
  assign axi.arburst = s_arburst;
  assign axi.arlock = s_arlock;
  assign axi.arcache = s_arcache;
  assign axi.arprot = s_arprot;
  assign axi.arqos = s_arqos;
  assign s_rvalid = axi.rvalid;
  assign axi.rready = s_rready;
  assign s_rid = axi.rid;
  assign s_rdata = axi.rdata;
  assign s_rresp = axi.rresp;
  assign s_rlast = axi.rlast;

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

  bn_ni_init #(
      .MAP_BASE(MAP_BASE),
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .MESH_Z  (MESH_Z)
  ) u_ni_init (
      .clk(clk),
      .rst_n(rst_n),
      .rst_next_n(rst_next_n),
      .por_n(por_n),
      .node_i(node_i),
      .cfg_i(cfg_i),
      .axi(axi),
      .to_router(to_router),
      .from_router(from_router),
      .recover_i(recover_i),
      .idle_o(idle_o),
      .held_o(held_o),
      .stale_o(stale_o),
      .decerr_o(decerr_o),
      .poison_o(poison_o)
  );

endmodule
