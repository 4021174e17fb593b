// Network tile

module bn_tile
  import bn_pkg::*;
  import bn_top_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT,
    parameter logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT
) (
    input logic  clk,
    input logic  por_n,
    input logic  rst_link_n,
    input logic  rst_n,
    input node_t node_i,
    input cfg_t  cfg_i,
    input logic  recover_i,
    input logic  port_open_i,
    input logic  up_absent_i,
    input logic  down_absent_i,

    // Initiator and slice ports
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

    // Horizontal links
    input  link_fwd_t east_fwd_i,
    output link_bwd_t east_bwd_o,
    output link_fwd_t east_fwd_o,
    input  link_bwd_t east_bwd_i,
    input  link_fwd_t west_fwd_i,
    output link_bwd_t west_bwd_o,
    output link_fwd_t west_fwd_o,
    input  link_bwd_t west_bwd_i,
    input  link_fwd_t north_fwd_i,
    output link_bwd_t north_bwd_o,
    output link_fwd_t north_fwd_o,
    input  link_bwd_t north_bwd_i,
    input  link_fwd_t south_fwd_i,
    output link_bwd_t south_bwd_o,
    output link_fwd_t south_fwd_o,
    input  link_bwd_t south_bwd_i,

    // Vertical bond
    output bond_fwd_t up_fwd_o,
    input  bond_bwd_t up_bwd_i,
    input  bond_fwd_t up_fwd_i,
    output bond_bwd_t up_bwd_o,
    output bond_fwd_t down_fwd_o,
    input  bond_bwd_t down_bwd_i,
    input  bond_fwd_t down_fwd_i,
    output bond_bwd_t down_bwd_o,

    // Power controller
    output logic pctl_off_req_o,
    input  logic pctl_off_ack_i,

    // Status
    output logic [ROUTED_W-1:0] routed_o,
    output pwr_state_e pwr_state_o,
    output logic idle_o,
    output logic held_o,
    output logic up_link_up_o,
    output logic down_link_up_o,
    output logic up_edge_o,
    output logic down_edge_o,
    output logic stale_o,
    output logic decerr_o,
    output logic poison_o
);

  bn_axi_if s_axi ();
  bn_axi_if m_axi ();
  bn_link_if in_link[NUM_HORIZ] ();
  bn_link_if out_link[NUM_HORIZ] ();
  bn_link_if init_to_router ();
  bn_link_if router_to_init ();
  bn_link_if tgt_to_router ();
  bn_link_if router_to_tgt ();
  bn_link_if up_out ();
  bn_link_if up_in ();
  bn_link_if down_out ();
  bn_link_if down_in ();
  bn_link_if router_up_out ();
  bn_link_if router_down_out ();

  logic router_idle;
  logic init_idle;
  logic tgt_idle;
  logic up_idle;
  logic down_idle;
  logic unused_pctl;

  // Connect the initiator port, closed while the tile is in reset
  assign s_axi.awvalid = s_awvalid & port_open_i;
  assign s_awready = s_axi.awready & port_open_i;
  assign s_axi.awid = s_awid;
  assign s_axi.awaddr = s_awaddr;
  assign s_axi.awlen = s_awlen;
  assign s_axi.awsize = s_awsize;
  assign s_axi.awburst = s_awburst;
  assign s_axi.awlock = s_awlock;
  assign s_axi.awcache = s_awcache;
  assign s_axi.awprot = s_awprot;
  assign s_axi.awqos = s_awqos;
  assign s_axi.wvalid = s_wvalid & port_open_i;
  assign s_wready = s_axi.wready & port_open_i;
  assign s_axi.wdata = s_wdata;
  assign s_axi.wstrb = s_wstrb;
  assign s_axi.wlast = s_wlast;
  assign s_bvalid = s_axi.bvalid & port_open_i;
  assign s_axi.bready = s_bready & port_open_i;
  assign s_bid = s_axi.bid;
  assign s_bresp = s_axi.bresp;
  assign s_axi.arvalid = s_arvalid & port_open_i;
  assign s_arready = s_axi.arready & port_open_i;
  assign s_axi.arid = s_arid;
  assign s_axi.araddr = s_araddr;
  assign s_axi.arlen = s_arlen;
  assign s_axi.arsize = s_arsize;
  assign s_axi.arburst = s_arburst;
  assign s_axi.arlock = s_arlock;
  assign s_axi.arcache = s_arcache;
  assign s_axi.arprot = s_arprot;
  assign s_axi.arqos = s_arqos;
  assign s_rvalid = s_axi.rvalid & port_open_i;
  assign s_axi.rready = s_rready & port_open_i;
  assign s_rid = s_axi.rid;
  assign s_rdata = s_axi.rdata;
  assign s_rresp = s_axi.rresp;
  assign s_rlast = s_axi.rlast;

  // Connect the slice port, closed while the tile is in reset
  assign m_awvalid = m_axi.awvalid & port_open_i;
  assign m_axi.awready = m_awready & port_open_i;
  assign m_awid = m_axi.awid;
  assign m_awaddr = m_axi.awaddr;
  assign m_awlen = m_axi.awlen;
  assign m_awsize = m_axi.awsize;
  assign m_awburst = m_axi.awburst;
  assign m_awlock = m_axi.awlock;
  assign m_awcache = m_axi.awcache;
  assign m_awprot = m_axi.awprot;
  assign m_awqos = m_axi.awqos;
  assign m_wvalid = m_axi.wvalid & port_open_i;
  assign m_axi.wready = m_wready & port_open_i;
  assign m_wdata = m_axi.wdata;
  assign m_wstrb = m_axi.wstrb;
  assign m_wlast = m_axi.wlast;
  assign m_axi.bvalid = m_bvalid & port_open_i;
  assign m_bready = m_axi.bready & port_open_i;
  assign m_axi.bid = m_bid;
  assign m_axi.bresp = m_bresp;
  assign m_arvalid = m_axi.arvalid & port_open_i;
  assign m_axi.arready = m_arready & port_open_i;
  assign m_arid = m_axi.arid;
  assign m_araddr = m_axi.araddr;
  assign m_arlen = m_axi.arlen;
  assign m_arsize = m_axi.arsize;
  assign m_arburst = m_axi.arburst;
  assign m_arlock = m_axi.arlock;
  assign m_arcache = m_axi.arcache;
  assign m_arprot = m_axi.arprot;
  assign m_arqos = m_axi.arqos;
  assign m_axi.rvalid = m_rvalid & port_open_i;
  assign m_rready = m_axi.rready & port_open_i;
  assign m_axi.rid = m_rid;
  assign m_axi.rdata = m_rdata;
  assign m_axi.rresp = m_rresp;
  assign m_axi.rlast = m_rlast;

  // Connect the horizontal links
  assign in_link[DIR_EAST].valid = east_fwd_i.valid;
  assign in_link[DIR_EAST].vc = east_fwd_i.vc;
  assign in_link[DIR_EAST].flit = east_fwd_i.flit;
  assign in_link[DIR_EAST].cost = east_fwd_i.cost;
  assign in_link[DIR_EAST].wake = east_fwd_i.wake;
  assign in_link[DIR_EAST].alive = east_fwd_i.alive;
  assign east_bwd_o.credit = in_link[DIR_EAST].credit;
  assign east_bwd_o.ready = in_link[DIR_EAST].ready;
  assign east_fwd_o.valid = out_link[DIR_EAST].valid;
  assign east_fwd_o.vc = out_link[DIR_EAST].vc;
  assign east_fwd_o.flit = out_link[DIR_EAST].flit;
  assign east_fwd_o.cost = out_link[DIR_EAST].cost;
  assign east_fwd_o.wake = out_link[DIR_EAST].wake;
  assign east_fwd_o.alive = out_link[DIR_EAST].alive;
  assign out_link[DIR_EAST].credit = east_bwd_i.credit;
  assign out_link[DIR_EAST].ready = east_bwd_i.ready;

  assign in_link[DIR_WEST].valid = west_fwd_i.valid;
  assign in_link[DIR_WEST].vc = west_fwd_i.vc;
  assign in_link[DIR_WEST].flit = west_fwd_i.flit;
  assign in_link[DIR_WEST].cost = west_fwd_i.cost;
  assign in_link[DIR_WEST].wake = west_fwd_i.wake;
  assign in_link[DIR_WEST].alive = west_fwd_i.alive;
  assign west_bwd_o.credit = in_link[DIR_WEST].credit;
  assign west_bwd_o.ready = in_link[DIR_WEST].ready;
  assign west_fwd_o.valid = out_link[DIR_WEST].valid;
  assign west_fwd_o.vc = out_link[DIR_WEST].vc;
  assign west_fwd_o.flit = out_link[DIR_WEST].flit;
  assign west_fwd_o.cost = out_link[DIR_WEST].cost;
  assign west_fwd_o.wake = out_link[DIR_WEST].wake;
  assign west_fwd_o.alive = out_link[DIR_WEST].alive;
  assign out_link[DIR_WEST].credit = west_bwd_i.credit;
  assign out_link[DIR_WEST].ready = west_bwd_i.ready;

  assign in_link[DIR_NORTH].valid = north_fwd_i.valid;
  assign in_link[DIR_NORTH].vc = north_fwd_i.vc;
  assign in_link[DIR_NORTH].flit = north_fwd_i.flit;
  assign in_link[DIR_NORTH].cost = north_fwd_i.cost;
  assign in_link[DIR_NORTH].wake = north_fwd_i.wake;
  assign in_link[DIR_NORTH].alive = north_fwd_i.alive;
  assign north_bwd_o.credit = in_link[DIR_NORTH].credit;
  assign north_bwd_o.ready = in_link[DIR_NORTH].ready;
  assign north_fwd_o.valid = out_link[DIR_NORTH].valid;
  assign north_fwd_o.vc = out_link[DIR_NORTH].vc;
  assign north_fwd_o.flit = out_link[DIR_NORTH].flit;
  assign north_fwd_o.cost = out_link[DIR_NORTH].cost;
  assign north_fwd_o.wake = out_link[DIR_NORTH].wake;
  assign north_fwd_o.alive = out_link[DIR_NORTH].alive;
  assign out_link[DIR_NORTH].credit = north_bwd_i.credit;
  assign out_link[DIR_NORTH].ready = north_bwd_i.ready;

  assign in_link[DIR_SOUTH].valid = south_fwd_i.valid;
  assign in_link[DIR_SOUTH].vc = south_fwd_i.vc;
  assign in_link[DIR_SOUTH].flit = south_fwd_i.flit;
  assign in_link[DIR_SOUTH].cost = south_fwd_i.cost;
  assign in_link[DIR_SOUTH].wake = south_fwd_i.wake;
  assign in_link[DIR_SOUTH].alive = south_fwd_i.alive;
  assign south_bwd_o.credit = in_link[DIR_SOUTH].credit;
  assign south_bwd_o.ready = in_link[DIR_SOUTH].ready;
  assign south_fwd_o.valid = out_link[DIR_SOUTH].valid;
  assign south_fwd_o.vc = out_link[DIR_SOUTH].vc;
  assign south_fwd_o.flit = out_link[DIR_SOUTH].flit;
  assign south_fwd_o.cost = out_link[DIR_SOUTH].cost;
  assign south_fwd_o.wake = out_link[DIR_SOUTH].wake;
  assign south_fwd_o.alive = out_link[DIR_SOUTH].alive;
  assign out_link[DIR_SOUTH].credit = south_bwd_i.credit;
  assign out_link[DIR_SOUTH].ready = south_bwd_i.ready;

  // Router
  bn_router #(
      .MESH_X        (MESH_X),
      .MESH_Y        (MESH_Y),
      .MESH_Z        (MESH_Z),
      .VERT_OUT_UNREG(1'b1)
  ) u_router (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_i      (node_i),
      .cfg_i       (cfg_i),
      .from_ni_init(init_to_router),
      .from_ni_tgt (tgt_to_router),
      .to_ni_tgt   (router_to_tgt),
      .to_ni_init  (router_to_init),
      .in_east     (in_link[DIR_EAST]),
      .out_east    (out_link[DIR_EAST]),
      .in_west     (in_link[DIR_WEST]),
      .out_west    (out_link[DIR_WEST]),
      .in_north    (in_link[DIR_NORTH]),
      .out_north   (out_link[DIR_NORTH]),
      .in_south    (in_link[DIR_SOUTH]),
      .out_south   (out_link[DIR_SOUTH]),
      .in_up       (up_in),
      .out_up      (router_up_out),
      .in_down     (down_in),
      .out_down    (router_down_out),
      .routed_o    (routed_o),
      .idle_o      (router_idle)
  );

  // Initiator network interface
  bn_ni_init #(
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .MESH_Z  (MESH_Z),
      .MAP_BASE(MAP_BASE)
  ) u_ni_init (
      .clk        (clk),
      .rst_n      (rst_n),
      .por_n      (por_n),
      .node_i     (node_i),
      .cfg_i      (cfg_i),
      .axi        (s_axi),
      .to_router  (init_to_router),
      .from_router(router_to_init),
      .recover_i  (recover_i),
      .idle_o     (init_idle),
      .held_o     (held_o),
      .stale_o    (stale_o),
      .decerr_o   (decerr_o),
      .poison_o   (poison_o)
  );

  // Target network interface
  bn_ni_tgt u_ni_tgt (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_i     (node_i),
      .cfg_i      (cfg_i),
      .axi        (m_axi),
      .from_router(router_to_tgt),
      .to_router  (tgt_to_router),
      .idle_o     (tgt_idle)
  );

  // Close the router's vertical outputs toward a side with no tier. A receiver that is not
  // ready marks an edge port, so the router does not wait for credits that only arrive once the
  // vlink has timed out the all-zero bond.
  assign up_out.valid = router_up_out.valid;
  assign up_out.vc = router_up_out.vc;
  assign up_out.flit = router_up_out.flit;
  assign up_out.cost = router_up_out.cost;
  assign up_out.wake = router_up_out.wake;
  assign up_out.alive = router_up_out.alive;
  assign router_up_out.credit = up_absent_i ? '0 : up_out.credit;
  assign router_up_out.ready = !up_absent_i && up_out.ready;

  assign down_out.valid = router_down_out.valid;
  assign down_out.vc = router_down_out.vc;
  assign down_out.flit = router_down_out.flit;
  assign down_out.cost = router_down_out.cost;
  assign down_out.wake = router_down_out.wake;
  assign down_out.alive = router_down_out.alive;
  assign router_down_out.credit = down_absent_i ? '0 : down_out.credit;
  assign router_down_out.ready = !down_absent_i && down_out.ready;

  // Vertical links
  bn_vlink u_vlink_up (
      .clk        (clk),
      .rst_link_n (rst_link_n),
      .rst_n      (rst_n),
      .from_router(up_out),
      .to_router  (up_in),
      .fwd_o      (up_fwd_o),
      .bwd_i      (up_bwd_i),
      .fwd_i      (up_fwd_i),
      .bwd_o      (up_bwd_o),
      .link_up_o  (up_link_up_o),
      .edge_o     (up_edge_o),
      .idle_o     (up_idle)
  );

  bn_vlink u_vlink_down (
      .clk        (clk),
      .rst_link_n (rst_link_n),
      .rst_n      (rst_n),
      .from_router(down_out),
      .to_router  (down_in),
      .fwd_o      (down_fwd_o),
      .bwd_i      (down_bwd_i),
      .fwd_i      (down_fwd_i),
      .bwd_o      (down_bwd_o),
      .link_up_o  (down_link_up_o),
      .edge_o     (down_edge_o),
      .idle_o     (down_idle)
  );

  // Keep the power controller request low until power gating is built
  assign pctl_off_req_o = 1'b0;
  assign pwr_state_o = PWR_ACTIVE;
  assign unused_pctl = pctl_off_ack_i;

  // Count a vertical link as idle only once it is up, unless the stack has no tier on that side.
  // The vlink's own edge flag also rises for a far tier held long in reset, so it is not used.
  logic up_quiet;
  logic down_quiet;

  assign up_quiet = up_absent_i || (up_link_up_o && up_idle);
  assign down_quiet = down_absent_i || (down_link_up_o && down_idle);

  assign idle_o = router_idle & init_idle & tgt_idle & up_quiet & down_quiet;

endmodule
