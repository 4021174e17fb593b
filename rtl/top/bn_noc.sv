// Network top

module bn_noc
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT,
    parameter logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT,
    localparam int unsigned T = MESH_X * MESH_Y,
    localparam int unsigned N = T * MESH_Z
) (
    input logic [MESH_Z-1:0] clk,
    input logic [MESH_Z-1:0] por_n,
    input logic [MESH_Z-1:0] rst_n,

    // Initiator and slice ports per node
    input logic [N-1:0] s_awvalid,
    output logic [N-1:0] s_awready,
    input logic [N-1:0][AXI_ID_W-1:0] s_awid,
    input logic [N-1:0][AXI_ADDR_W-1:0] s_awaddr,
    input logic [N-1:0][AXI_LEN_W-1:0] s_awlen,
    input logic [N-1:0][2:0] s_awsize,
    input logic [N-1:0][1:0] s_awburst,
    input logic [N-1:0] s_awlock,
    input logic [N-1:0][3:0] s_awcache,
    input logic [N-1:0][2:0] s_awprot,
    input logic [N-1:0][3:0] s_awqos,
    input logic [N-1:0] s_wvalid,
    output logic [N-1:0] s_wready,
    input logic [N-1:0][AXI_DATA_W-1:0] s_wdata,
    input logic [N-1:0][AXI_STRB_W-1:0] s_wstrb,
    input logic [N-1:0] s_wlast,
    output logic [N-1:0] s_bvalid,
    input logic [N-1:0] s_bready,
    output logic [N-1:0][AXI_ID_W-1:0] s_bid,
    output logic [N-1:0][1:0] s_bresp,
    input logic [N-1:0] s_arvalid,
    output logic [N-1:0] s_arready,
    input logic [N-1:0][AXI_ID_W-1:0] s_arid,
    input logic [N-1:0][AXI_ADDR_W-1:0] s_araddr,
    input logic [N-1:0][AXI_LEN_W-1:0] s_arlen,
    input logic [N-1:0][2:0] s_arsize,
    input logic [N-1:0][1:0] s_arburst,
    input logic [N-1:0] s_arlock,
    input logic [N-1:0][3:0] s_arcache,
    input logic [N-1:0][2:0] s_arprot,
    input logic [N-1:0][3:0] s_arqos,
    output logic [N-1:0] s_rvalid,
    input logic [N-1:0] s_rready,
    output logic [N-1:0][AXI_ID_W-1:0] s_rid,
    output logic [N-1:0][AXI_DATA_W-1:0] s_rdata,
    output logic [N-1:0][1:0] s_rresp,
    output logic [N-1:0] s_rlast,
    output logic [N-1:0] m_awvalid,
    input logic [N-1:0] m_awready,
    output logic [N-1:0][AXI_ID_W-1:0] m_awid,
    output logic [N-1:0][AXI_ADDR_W-1:0] m_awaddr,
    output logic [N-1:0][AXI_LEN_W-1:0] m_awlen,
    output logic [N-1:0][2:0] m_awsize,
    output logic [N-1:0][1:0] m_awburst,
    output logic [N-1:0] m_awlock,
    output logic [N-1:0][3:0] m_awcache,
    output logic [N-1:0][2:0] m_awprot,
    output logic [N-1:0][3:0] m_awqos,
    output logic [N-1:0] m_wvalid,
    input logic [N-1:0] m_wready,
    output logic [N-1:0][AXI_DATA_W-1:0] m_wdata,
    output logic [N-1:0][AXI_STRB_W-1:0] m_wstrb,
    output logic [N-1:0] m_wlast,
    input logic [N-1:0] m_bvalid,
    output logic [N-1:0] m_bready,
    input logic [N-1:0][AXI_ID_W-1:0] m_bid,
    input logic [N-1:0][1:0] m_bresp,
    output logic [N-1:0] m_arvalid,
    input logic [N-1:0] m_arready,
    output logic [N-1:0][AXI_ID_W-1:0] m_arid,
    output logic [N-1:0][AXI_ADDR_W-1:0] m_araddr,
    output logic [N-1:0][AXI_LEN_W-1:0] m_arlen,
    output logic [N-1:0][2:0] m_arsize,
    output logic [N-1:0][1:0] m_arburst,
    output logic [N-1:0] m_arlock,
    output logic [N-1:0][3:0] m_arcache,
    output logic [N-1:0][2:0] m_arprot,
    output logic [N-1:0][3:0] m_arqos,
    input logic [N-1:0] m_rvalid,
    output logic [N-1:0] m_rready,
    input logic [N-1:0][AXI_ID_W-1:0] m_rid,
    input logic [N-1:0][AXI_DATA_W-1:0] m_rdata,
    input logic [N-1:0][1:0] m_rresp,
    input logic [N-1:0] m_rlast,

    // Registers per tier
    input  logic [MESH_Z-1:0]       psel,
    input  logic [MESH_Z-1:0]       penable,
    input  logic [MESH_Z-1:0]       pwrite,
    input  logic [MESH_Z-1:0][11:0] paddr,
    input  logic [MESH_Z-1:0][31:0] pwdata,
    input  logic [MESH_Z-1:0][ 3:0] pstrb,
    input  logic [MESH_Z-1:0][ 2:0] pprot,
    output logic [MESH_Z-1:0][31:0] prdata,
    output logic [MESH_Z-1:0]       pready,
    output logic [MESH_Z-1:0]       pslverr,

    // Power controller per node
    output logic [N-1:0] pctl_off_req,
    input  logic [N-1:0] pctl_off_ack
);

  localparam int unsigned FWD_W = $bits(bond_fwd_t);
  localparam int unsigned BWD_W = $bits(bond_bwd_t);
  localparam int unsigned TIER_W = $bits(bond_tier_t);

  // Bond channels, index z is the tier that drives them
  logic [     T-1:0][FWD_W-1:0] up_fwd   [MESH_Z];
  logic [     T-1:0][BWD_W-1:0] up_bwd   [MESH_Z];
  logic [     T-1:0][FWD_W-1:0] down_fwd [MESH_Z];
  logic [     T-1:0][BWD_W-1:0] down_bwd [MESH_Z];
  logic [TIER_W-1:0]            up_tier  [MESH_Z];
  logic [TIER_W-1:0]            down_tier[MESH_Z];

  for (genvar z = 0; z < MESH_Z; z++) begin : g_tier
    logic [     T-1:0][FWD_W-1:0] up_fwd_in;
    logic [     T-1:0][BWD_W-1:0] up_bwd_in;
    logic [     T-1:0][FWD_W-1:0] down_fwd_in;
    logic [     T-1:0][BWD_W-1:0] down_bwd_in;
    logic [TIER_W-1:0]            up_tier_in;
    logic [TIER_W-1:0]            down_tier_in;
    logic                         unused_edge;

    // Bond to the tier above, or nothing at the top of the stack
    if (z < MESH_Z - 1) begin : g_up
      assign up_fwd_in   = down_fwd[z+1];
      assign up_bwd_in   = down_bwd[z+1];
      assign up_tier_in  = down_tier[z+1];
      assign unused_edge = 1'b0;
    end else begin : g_up_edge
      assign up_fwd_in   = '0;
      assign up_bwd_in   = '0;
      assign up_tier_in  = '0;
      assign unused_edge = ^{up_fwd[z], up_bwd[z], up_tier[z]};
    end

    // Bond to the tier below, or nothing at the bottom of the stack
    if (z > 0) begin : g_down
      assign down_fwd_in  = up_fwd[z-1];
      assign down_bwd_in  = up_bwd[z-1];
      assign down_tier_in = up_tier[z-1];
    end else begin : g_down_edge
      logic unused_bottom;
      assign down_fwd_in   = '0;
      assign down_bwd_in   = '0;
      assign down_tier_in  = '0;
      assign unused_bottom = ^{down_fwd[z], down_bwd[z], down_tier[z]};
    end

    bn_tier #(
        .MESH_X  (MESH_X),
        .MESH_Y  (MESH_Y),
        .MESH_Z  (MESH_Z),
        .MAP_BASE(MAP_BASE)
    ) u_tier (
        .clk(clk[z]),
        .por_n(por_n[z]),
        .rst_n(rst_n[z]),
        .tier_id(COORD_W'(z)),
        .s_awvalid(s_awvalid[z*T+:T]),
        .s_awready(s_awready[z*T+:T]),
        .s_awid(s_awid[z*T+:T]),
        .s_awaddr(s_awaddr[z*T+:T]),
        .s_awlen(s_awlen[z*T+:T]),
        .s_awsize(s_awsize[z*T+:T]),
        .s_awburst(s_awburst[z*T+:T]),
        .s_awlock(s_awlock[z*T+:T]),
        .s_awcache(s_awcache[z*T+:T]),
        .s_awprot(s_awprot[z*T+:T]),
        .s_awqos(s_awqos[z*T+:T]),
        .s_wvalid(s_wvalid[z*T+:T]),
        .s_wready(s_wready[z*T+:T]),
        .s_wdata(s_wdata[z*T+:T]),
        .s_wstrb(s_wstrb[z*T+:T]),
        .s_wlast(s_wlast[z*T+:T]),
        .s_bvalid(s_bvalid[z*T+:T]),
        .s_bready(s_bready[z*T+:T]),
        .s_bid(s_bid[z*T+:T]),
        .s_bresp(s_bresp[z*T+:T]),
        .s_arvalid(s_arvalid[z*T+:T]),
        .s_arready(s_arready[z*T+:T]),
        .s_arid(s_arid[z*T+:T]),
        .s_araddr(s_araddr[z*T+:T]),
        .s_arlen(s_arlen[z*T+:T]),
        .s_arsize(s_arsize[z*T+:T]),
        .s_arburst(s_arburst[z*T+:T]),
        .s_arlock(s_arlock[z*T+:T]),
        .s_arcache(s_arcache[z*T+:T]),
        .s_arprot(s_arprot[z*T+:T]),
        .s_arqos(s_arqos[z*T+:T]),
        .s_rvalid(s_rvalid[z*T+:T]),
        .s_rready(s_rready[z*T+:T]),
        .s_rid(s_rid[z*T+:T]),
        .s_rdata(s_rdata[z*T+:T]),
        .s_rresp(s_rresp[z*T+:T]),
        .s_rlast(s_rlast[z*T+:T]),
        .m_awvalid(m_awvalid[z*T+:T]),
        .m_awready(m_awready[z*T+:T]),
        .m_awid(m_awid[z*T+:T]),
        .m_awaddr(m_awaddr[z*T+:T]),
        .m_awlen(m_awlen[z*T+:T]),
        .m_awsize(m_awsize[z*T+:T]),
        .m_awburst(m_awburst[z*T+:T]),
        .m_awlock(m_awlock[z*T+:T]),
        .m_awcache(m_awcache[z*T+:T]),
        .m_awprot(m_awprot[z*T+:T]),
        .m_awqos(m_awqos[z*T+:T]),
        .m_wvalid(m_wvalid[z*T+:T]),
        .m_wready(m_wready[z*T+:T]),
        .m_wdata(m_wdata[z*T+:T]),
        .m_wstrb(m_wstrb[z*T+:T]),
        .m_wlast(m_wlast[z*T+:T]),
        .m_bvalid(m_bvalid[z*T+:T]),
        .m_bready(m_bready[z*T+:T]),
        .m_bid(m_bid[z*T+:T]),
        .m_bresp(m_bresp[z*T+:T]),
        .m_arvalid(m_arvalid[z*T+:T]),
        .m_arready(m_arready[z*T+:T]),
        .m_arid(m_arid[z*T+:T]),
        .m_araddr(m_araddr[z*T+:T]),
        .m_arlen(m_arlen[z*T+:T]),
        .m_arsize(m_arsize[z*T+:T]),
        .m_arburst(m_arburst[z*T+:T]),
        .m_arlock(m_arlock[z*T+:T]),
        .m_arcache(m_arcache[z*T+:T]),
        .m_arprot(m_arprot[z*T+:T]),
        .m_arqos(m_arqos[z*T+:T]),
        .m_rvalid(m_rvalid[z*T+:T]),
        .m_rready(m_rready[z*T+:T]),
        .m_rid(m_rid[z*T+:T]),
        .m_rdata(m_rdata[z*T+:T]),
        .m_rresp(m_rresp[z*T+:T]),
        .m_rlast(m_rlast[z*T+:T]),
        .psel(psel[z]),
        .penable(penable[z]),
        .pwrite(pwrite[z]),
        .paddr(paddr[z]),
        .pwdata(pwdata[z]),
        .pstrb(pstrb[z]),
        .pprot(pprot[z]),
        .prdata(prdata[z]),
        .pready(pready[z]),
        .pslverr(pslverr[z]),
        .pctl_off_req(pctl_off_req[z*T+:T]),
        .pctl_off_ack(pctl_off_ack[z*T+:T]),
        .bond_up_fwd_o(up_fwd[z]),
        .bond_up_bwd_i(up_bwd_in),
        .bond_up_fwd_i(up_fwd_in),
        .bond_up_bwd_o(up_bwd[z]),
        .bond_down_fwd_o(down_fwd[z]),
        .bond_down_bwd_i(down_bwd_in),
        .bond_down_fwd_i(down_fwd_in),
        .bond_down_bwd_o(down_bwd[z]),
        .bond_up_tier_o(up_tier[z]),
        .bond_up_tier_i(up_tier_in),
        .bond_down_tier_o(down_tier[z]),
        .bond_down_tier_i(down_tier_in)
    );
  end

endmodule
