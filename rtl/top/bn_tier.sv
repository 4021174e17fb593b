// Network tier

module bn_tier
  import bn_pkg::*;
  import bn_top_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT,
    parameter logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT,
    localparam int unsigned T = MESH_X * MESH_Y,
    localparam int unsigned FWD_W = $bits(bond_fwd_t),
    localparam int unsigned BWD_W = $bits(bond_bwd_t),
    localparam int unsigned TIER_W = $bits(bond_tier_t)
) (
    input logic clk,
    input logic por_n,
    input logic rst_n,
    input logic [COORD_W-1:0] tier_id,

    // Initiator and slice ports per tile
    input logic [T-1:0] s_awvalid,
    output logic [T-1:0] s_awready,
    input logic [T-1:0][AXI_ID_W-1:0] s_awid,
    input logic [T-1:0][AXI_ADDR_W-1:0] s_awaddr,
    input logic [T-1:0][AXI_LEN_W-1:0] s_awlen,
    input logic [T-1:0][2:0] s_awsize,
    input logic [T-1:0][1:0] s_awburst,
    input logic [T-1:0] s_awlock,
    input logic [T-1:0][3:0] s_awcache,
    input logic [T-1:0][2:0] s_awprot,
    input logic [T-1:0][3:0] s_awqos,
    input logic [T-1:0] s_wvalid,
    output logic [T-1:0] s_wready,
    input logic [T-1:0][AXI_DATA_W-1:0] s_wdata,
    input logic [T-1:0][AXI_STRB_W-1:0] s_wstrb,
    input logic [T-1:0] s_wlast,
    output logic [T-1:0] s_bvalid,
    input logic [T-1:0] s_bready,
    output logic [T-1:0][AXI_ID_W-1:0] s_bid,
    output logic [T-1:0][1:0] s_bresp,
    input logic [T-1:0] s_arvalid,
    output logic [T-1:0] s_arready,
    input logic [T-1:0][AXI_ID_W-1:0] s_arid,
    input logic [T-1:0][AXI_ADDR_W-1:0] s_araddr,
    input logic [T-1:0][AXI_LEN_W-1:0] s_arlen,
    input logic [T-1:0][2:0] s_arsize,
    input logic [T-1:0][1:0] s_arburst,
    input logic [T-1:0] s_arlock,
    input logic [T-1:0][3:0] s_arcache,
    input logic [T-1:0][2:0] s_arprot,
    input logic [T-1:0][3:0] s_arqos,
    output logic [T-1:0] s_rvalid,
    input logic [T-1:0] s_rready,
    output logic [T-1:0][AXI_ID_W-1:0] s_rid,
    output logic [T-1:0][AXI_DATA_W-1:0] s_rdata,
    output logic [T-1:0][1:0] s_rresp,
    output logic [T-1:0] s_rlast,
    output logic [T-1:0] m_awvalid,
    input logic [T-1:0] m_awready,
    output logic [T-1:0][AXI_ID_W-1:0] m_awid,
    output logic [T-1:0][AXI_ADDR_W-1:0] m_awaddr,
    output logic [T-1:0][AXI_LEN_W-1:0] m_awlen,
    output logic [T-1:0][2:0] m_awsize,
    output logic [T-1:0][1:0] m_awburst,
    output logic [T-1:0] m_awlock,
    output logic [T-1:0][3:0] m_awcache,
    output logic [T-1:0][2:0] m_awprot,
    output logic [T-1:0][3:0] m_awqos,
    output logic [T-1:0] m_wvalid,
    input logic [T-1:0] m_wready,
    output logic [T-1:0][AXI_DATA_W-1:0] m_wdata,
    output logic [T-1:0][AXI_STRB_W-1:0] m_wstrb,
    output logic [T-1:0] m_wlast,
    input logic [T-1:0] m_bvalid,
    output logic [T-1:0] m_bready,
    input logic [T-1:0][AXI_ID_W-1:0] m_bid,
    input logic [T-1:0][1:0] m_bresp,
    output logic [T-1:0] m_arvalid,
    input logic [T-1:0] m_arready,
    output logic [T-1:0][AXI_ID_W-1:0] m_arid,
    output logic [T-1:0][AXI_ADDR_W-1:0] m_araddr,
    output logic [T-1:0][AXI_LEN_W-1:0] m_arlen,
    output logic [T-1:0][2:0] m_arsize,
    output logic [T-1:0][1:0] m_arburst,
    output logic [T-1:0] m_arlock,
    output logic [T-1:0][3:0] m_arcache,
    output logic [T-1:0][2:0] m_arprot,
    output logic [T-1:0][3:0] m_arqos,
    input logic [T-1:0] m_rvalid,
    output logic [T-1:0] m_rready,
    input logic [T-1:0][AXI_ID_W-1:0] m_rid,
    input logic [T-1:0][AXI_DATA_W-1:0] m_rdata,
    input logic [T-1:0][1:0] m_rresp,
    input logic [T-1:0] m_rlast,

    // Registers
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Power controller per tile
    output logic [T-1:0] pctl_off_req,
    input  logic [T-1:0] pctl_off_ack,

    // Bond per tile
    output logic [T-1:0][FWD_W-1:0] bond_up_fwd_o,
    input  logic [T-1:0][BWD_W-1:0] bond_up_bwd_i,
    input  logic [T-1:0][FWD_W-1:0] bond_up_fwd_i,
    output logic [T-1:0][BWD_W-1:0] bond_up_bwd_o,
    output logic [T-1:0][FWD_W-1:0] bond_down_fwd_o,
    input  logic [T-1:0][BWD_W-1:0] bond_down_bwd_i,
    input  logic [T-1:0][FWD_W-1:0] bond_down_fwd_i,
    output logic [T-1:0][BWD_W-1:0] bond_down_bwd_o,

    // Bond, tier-wide status
    output logic [TIER_W-1:0] bond_up_tier_o,
    input  logic [TIER_W-1:0] bond_up_tier_i,
    output logic [TIER_W-1:0] bond_down_tier_o,
    input  logic [TIER_W-1:0] bond_down_tier_i
);

  logic                              tier_por_n;
  logic                              rst_link_n;
  logic                              rst_link_next_n;
  logic                              core_rst_n;
  logic                              core_rst_next_n;
  logic                              port_open;
  logic                              port_open_next;
  logic                              recover;
  logic                              quiet;
  logic                              all_held_idle;
  cfg_t                              cfg;
  logic                              mode_known;
  logic                              mode_known_next;
  route_mode_e                       mode_next;
  logic                              mode_adopt;
  route_mode_e                       mode_adopt_value;
  logic                              mode_default;
  logic                              mode_match;
  logic        [T-1:0]               tile_idle;
  logic        [T-1:0]               tile_held;
  logic        [T-1:0][ROUTED_W-1:0] tile_routed;
  pwr_state_e  [T-1:0]               tile_pwr_state;
  logic        [T-1:0]               tile_decerr;
  logic        [T-1:0]               tile_poison;
  logic        [T-1:0]               tile_stale;
  logic        [T-1:0]               unused_status;

  link_fwd_t                         east_fwd_in      [T];
  link_fwd_t                         east_fwd_out     [T];
  link_bwd_t                         east_bwd_in      [T];
  link_bwd_t                         east_bwd_out     [T];
  link_fwd_t                         west_fwd_in      [T];
  link_fwd_t                         west_fwd_out     [T];
  link_bwd_t                         west_bwd_in      [T];
  link_bwd_t                         west_bwd_out     [T];
  link_fwd_t                         north_fwd_in     [T];
  link_fwd_t                         north_fwd_out    [T];
  link_bwd_t                         north_bwd_in     [T];
  link_bwd_t                         north_bwd_out    [T];
  link_fwd_t                         south_fwd_in     [T];
  link_fwd_t                         south_fwd_out    [T];
  link_bwd_t                         south_bwd_in     [T];
  link_bwd_t                         south_bwd_out    [T];

  // Sequence the tier resets
  bn_rst_seq u_rst_seq (
      .clk            (clk),
      .por_in_n       (por_n),
      .rst_in_n       (rst_n),
      .por_n          (tier_por_n),
      .rst_link_n     (rst_link_n),
      .rst_link_next_n(rst_link_next_n),
      .rst_next_n     (core_rst_next_n),
      .rst_n          (core_rst_n)
  );

  // Open the ports once both resets have ended
  // Every unit closes its ports with a flop of its own loaded from the next value, so no reset
  // net reaches a port output.
  assign port_open = rst_link_n & core_rst_n;
  assign port_open_next = rst_link_next_n & core_rst_next_n;

  // Recover after every reset in the network
  assign quiet = &(tile_idle & tile_held);

  bn_recover u_recover (
      .clk               (clk),
      .rst_n             (rst_link_n),
      .up_absent_i       (tier_id == COORD_W'(MESH_Z - 1)),
      .down_absent_i     (tier_id == '0),
      .quiet_i           (quiet),
      .up_tier_i         (bond_up_tier_i),
      .down_tier_i       (bond_down_tier_i),
      .up_tier_o         (bond_up_tier_o),
      .down_tier_o       (bond_down_tier_o),
      .recover_o         (recover),
      .all_held_idle_o   (all_held_idle),
      .mode_i            (cfg.route_mode),
      .mode_known_i      (mode_known),
      .mode_next_i       (mode_next),
      .mode_known_next_i (mode_known_next),
      .mode_adopt_o      (mode_adopt),
      .mode_adopt_value_o(mode_adopt_value),
      .mode_default_o    (mode_default),
      .mode_match_o      (mode_match)
  );

  // Registers; the link reset covers the core reset, so it closes the APB port too
  bn_apb_if apb ();

  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  bn_csr #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_csr (
      .clk               (clk),
      .por_n             (tier_por_n),
      .rst_n             (port_open),
      .port_open_next_i  (port_open_next),
      .tier_id           (tier_id),
      .apb               (apb),
      .cfg_o             (cfg),
      .mode_known_o      (mode_known),
      .mode_known_next_o (mode_known_next),
      .mode_next_o       (mode_next),
      .mode_adopt_i      (mode_adopt),
      .mode_adopt_value_i(mode_adopt_value),
      .mode_default_i    (mode_default),
      .mode_match_i      (mode_match),
      .held_i            (&tile_held),
      .idle_i            (&tile_idle),
      .all_held_idle_i   (all_held_idle),
      .recover_i         (recover),
      .routed_i          (tile_routed),
      .pwr_state_i       (tile_pwr_state),
      .decerr_i          (tile_decerr),
      .poison_i          (tile_poison),
      .stale_i           (tile_stale)
  );

  // Tiles and the links between them
  for (genvar t = 0; t < T; t++) begin : g_tile
    localparam int unsigned X = t % MESH_X;
    localparam int unsigned Y = t / MESH_X;
    logic up_link_up;
    logic down_link_up;
    logic up_edge;
    logic down_edge;
    logic unused_edge;

    // Join each input to the facing neighbor, or tie it off at the mesh edge
    if (X > 0) begin : g_west
      assign west_fwd_in[t] = east_fwd_out[t-1];
      assign west_bwd_in[t] = east_bwd_out[t-1];
    end else begin : g_west_edge
      assign west_fwd_in[t] = '0;
      assign west_bwd_in[t] = '0;
    end

    if (X < MESH_X - 1) begin : g_east
      assign east_fwd_in[t] = west_fwd_out[t+1];
      assign east_bwd_in[t] = west_bwd_out[t+1];
    end else begin : g_east_edge
      assign east_fwd_in[t] = '0;
      assign east_bwd_in[t] = '0;
    end

    if (Y > 0) begin : g_south
      assign south_fwd_in[t] = north_fwd_out[t-MESH_X];
      assign south_bwd_in[t] = north_bwd_out[t-MESH_X];
    end else begin : g_south_edge
      assign south_fwd_in[t] = '0;
      assign south_bwd_in[t] = '0;
    end

    if (Y < MESH_Y - 1) begin : g_north
      assign north_fwd_in[t] = south_fwd_out[t+MESH_X];
      assign north_bwd_in[t] = south_bwd_out[t+MESH_X];
    end else begin : g_north_edge
      assign north_fwd_in[t] = '0;
      assign north_bwd_in[t] = '0;
    end

    // Outputs that face the mesh edge have no receiver
    assign unused_edge = ^{
        X == MESH_X - 1 ? {east_fwd_out[t], east_bwd_out[t]} : '0,
        X == 0 ? {west_fwd_out[t], west_bwd_out[t]} : '0,
        Y == MESH_Y - 1 ? {north_fwd_out[t], north_bwd_out[t]} : '0,
        Y == 0 ? {south_fwd_out[t], south_bwd_out[t]} : '0
    };

    bn_tile #(
        .MESH_X  (MESH_X),
        .MESH_Y  (MESH_Y),
        .MESH_Z  (MESH_Z),
        .MAP_BASE(MAP_BASE)
    ) u_tile (
        .clk(clk),
        .por_n(tier_por_n),
        .rst_link_n(rst_link_n),
        .rst_n(core_rst_n),
        .rst_next_n(core_rst_next_n),
        .node_i('{z: tier_id, y: COORD_W'(Y), x: COORD_W'(X)}),
        .cfg_i(cfg),
        .recover_i(recover),
        .port_open_next_i(port_open_next),
        .up_absent_i(tier_id == COORD_W'(MESH_Z - 1)),
        .down_absent_i(tier_id == '0),
        .s_awvalid(s_awvalid[t]),
        .s_awready(s_awready[t]),
        .s_awid(s_awid[t]),
        .s_awaddr(s_awaddr[t]),
        .s_awlen(s_awlen[t]),
        .s_awsize(s_awsize[t]),
        .s_awburst(s_awburst[t]),
        .s_awlock(s_awlock[t]),
        .s_awcache(s_awcache[t]),
        .s_awprot(s_awprot[t]),
        .s_awqos(s_awqos[t]),
        .s_wvalid(s_wvalid[t]),
        .s_wready(s_wready[t]),
        .s_wdata(s_wdata[t]),
        .s_wstrb(s_wstrb[t]),
        .s_wlast(s_wlast[t]),
        .s_bvalid(s_bvalid[t]),
        .s_bready(s_bready[t]),
        .s_bid(s_bid[t]),
        .s_bresp(s_bresp[t]),
        .s_arvalid(s_arvalid[t]),
        .s_arready(s_arready[t]),
        .s_arid(s_arid[t]),
        .s_araddr(s_araddr[t]),
        .s_arlen(s_arlen[t]),
        .s_arsize(s_arsize[t]),
        .s_arburst(s_arburst[t]),
        .s_arlock(s_arlock[t]),
        .s_arcache(s_arcache[t]),
        .s_arprot(s_arprot[t]),
        .s_arqos(s_arqos[t]),
        .s_rvalid(s_rvalid[t]),
        .s_rready(s_rready[t]),
        .s_rid(s_rid[t]),
        .s_rdata(s_rdata[t]),
        .s_rresp(s_rresp[t]),
        .s_rlast(s_rlast[t]),
        .m_awvalid(m_awvalid[t]),
        .m_awready(m_awready[t]),
        .m_awid(m_awid[t]),
        .m_awaddr(m_awaddr[t]),
        .m_awlen(m_awlen[t]),
        .m_awsize(m_awsize[t]),
        .m_awburst(m_awburst[t]),
        .m_awlock(m_awlock[t]),
        .m_awcache(m_awcache[t]),
        .m_awprot(m_awprot[t]),
        .m_awqos(m_awqos[t]),
        .m_wvalid(m_wvalid[t]),
        .m_wready(m_wready[t]),
        .m_wdata(m_wdata[t]),
        .m_wstrb(m_wstrb[t]),
        .m_wlast(m_wlast[t]),
        .m_bvalid(m_bvalid[t]),
        .m_bready(m_bready[t]),
        .m_bid(m_bid[t]),
        .m_bresp(m_bresp[t]),
        .m_arvalid(m_arvalid[t]),
        .m_arready(m_arready[t]),
        .m_arid(m_arid[t]),
        .m_araddr(m_araddr[t]),
        .m_arlen(m_arlen[t]),
        .m_arsize(m_arsize[t]),
        .m_arburst(m_arburst[t]),
        .m_arlock(m_arlock[t]),
        .m_arcache(m_arcache[t]),
        .m_arprot(m_arprot[t]),
        .m_arqos(m_arqos[t]),
        .m_rvalid(m_rvalid[t]),
        .m_rready(m_rready[t]),
        .m_rid(m_rid[t]),
        .m_rdata(m_rdata[t]),
        .m_rresp(m_rresp[t]),
        .m_rlast(m_rlast[t]),
        .east_fwd_i(east_fwd_in[t]),
        .east_bwd_o(east_bwd_out[t]),
        .east_fwd_o(east_fwd_out[t]),
        .east_bwd_i(east_bwd_in[t]),
        .west_fwd_i(west_fwd_in[t]),
        .west_bwd_o(west_bwd_out[t]),
        .west_fwd_o(west_fwd_out[t]),
        .west_bwd_i(west_bwd_in[t]),
        .north_fwd_i(north_fwd_in[t]),
        .north_bwd_o(north_bwd_out[t]),
        .north_fwd_o(north_fwd_out[t]),
        .north_bwd_i(north_bwd_in[t]),
        .south_fwd_i(south_fwd_in[t]),
        .south_bwd_o(south_bwd_out[t]),
        .south_fwd_o(south_fwd_out[t]),
        .south_bwd_i(south_bwd_in[t]),
        .up_fwd_o(bond_up_fwd_o[t]),
        .up_bwd_i(bond_up_bwd_i[t]),
        .up_fwd_i(bond_up_fwd_i[t]),
        .up_bwd_o(bond_up_bwd_o[t]),
        .down_fwd_o(bond_down_fwd_o[t]),
        .down_bwd_i(bond_down_bwd_i[t]),
        .down_fwd_i(bond_down_fwd_i[t]),
        .down_bwd_o(bond_down_bwd_o[t]),
        .pctl_off_req_o(pctl_off_req[t]),
        .pctl_off_ack_i(pctl_off_ack[t]),
        .routed_o(tile_routed[t]),
        .pwr_state_o(tile_pwr_state[t]),
        .idle_o(tile_idle[t]),
        .held_o(tile_held[t]),
        .up_link_up_o(up_link_up),
        .down_link_up_o(down_link_up),
        .up_edge_o(up_edge),
        .down_edge_o(down_edge),
        .stale_o(tile_stale[t]),
        .decerr_o(tile_decerr[t]),
        .poison_o(tile_poison[t])
    );

    // Link status is for the testbench and debug only
    assign unused_status[t] = ^{up_link_up, down_link_up, up_edge, down_edge};
  end

endmodule
