// Tile with its port models and power controller

module bn_rate_tile
  import bn_pkg::*;
  import bn_top_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 1,
    parameter int unsigned MESH_Z = 1,
    parameter int unsigned GROUP = 0,
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic por_n,
    input logic rst_link_n,
    input logic rst_n,
    input node_t node_i,
    input cfg_t cfg_i,
    input logic up_absent_i,
    input logic down_absent_i,

    // Plane links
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

    // Bond
    output bond_fwd_t up_fwd_o,
    input  bond_bwd_t up_bwd_i,
    input  bond_fwd_t up_fwd_i,
    output bond_bwd_t up_bwd_o,
    output bond_fwd_t down_fwd_o,
    input  bond_bwd_t down_bwd_i,
    input  bond_fwd_t down_fwd_i,
    output bond_bwd_t down_bwd_o,

    // Status
    output pwr_state_e pwr_state_o,
    output logic idle_o,
    output logic up_link_up_o,
    output logic down_link_up_o,
    output int unsigned pctl_errors_o
);

  bn_axi_if init ();
  bn_axi_if slice ();
  logic pctl_off_req;
  logic pctl_off_ack;
  logic pctl_powered;
  int unsigned pctl_offs;
  int unsigned pctl_ons;
  int unsigned pctl_aborts;

  // Hold the tile's core reset one cycle behind the bench reset, which serves as its next value
  // The link reset ends a cycle before the core reset, so the ports open with the core reset.
  logic core_rst_n = 1'b0;

  always @(posedge clk) core_rst_n <= rst_n;

  bn_tile #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_tile (
      .clk(clk),
      .por_n(por_n),
      .rst_link_n(rst_link_n),
      .rst_n(core_rst_n),
      .rst_next_n(rst_n),
      .node_i(node_i),
      .cfg_i(cfg_i),
      .recover_i(1'b0),
      .port_open_next_i(rst_n),
      .up_absent_i(up_absent_i),
      .down_absent_i(down_absent_i),
      .s_awvalid(init.awvalid),
      .s_awready(init.awready),
      .s_awid(init.awid),
      .s_awaddr(init.awaddr),
      .s_awlen(init.awlen),
      .s_awsize(init.awsize),
      .s_awburst(init.awburst),
      .s_awlock(init.awlock),
      .s_awcache(init.awcache),
      .s_awprot(init.awprot),
      .s_awqos(init.awqos),
      .s_wvalid(init.wvalid),
      .s_wready(init.wready),
      .s_wdata(init.wdata),
      .s_wstrb(init.wstrb),
      .s_wlast(init.wlast),
      .s_bvalid(init.bvalid),
      .s_bready(init.bready),
      .s_bid(init.bid),
      .s_bresp(init.bresp),
      .s_arvalid(init.arvalid),
      .s_arready(init.arready),
      .s_arid(init.arid),
      .s_araddr(init.araddr),
      .s_arlen(init.arlen),
      .s_arsize(init.arsize),
      .s_arburst(init.arburst),
      .s_arlock(init.arlock),
      .s_arcache(init.arcache),
      .s_arprot(init.arprot),
      .s_arqos(init.arqos),
      .s_rvalid(init.rvalid),
      .s_rready(init.rready),
      .s_rid(init.rid),
      .s_rdata(init.rdata),
      .s_rresp(init.rresp),
      .s_rlast(init.rlast),
      .m_awvalid(slice.awvalid),
      .m_awready(slice.awready),
      .m_awid(slice.awid),
      .m_awaddr(slice.awaddr),
      .m_awlen(slice.awlen),
      .m_awsize(slice.awsize),
      .m_awburst(slice.awburst),
      .m_awlock(slice.awlock),
      .m_awcache(slice.awcache),
      .m_awprot(slice.awprot),
      .m_awqos(slice.awqos),
      .m_wvalid(slice.wvalid),
      .m_wready(slice.wready),
      .m_wdata(slice.wdata),
      .m_wstrb(slice.wstrb),
      .m_wlast(slice.wlast),
      .m_bvalid(slice.bvalid),
      .m_bready(slice.bready),
      .m_bid(slice.bid),
      .m_bresp(slice.bresp),
      .m_arvalid(slice.arvalid),
      .m_arready(slice.arready),
      .m_arid(slice.arid),
      .m_araddr(slice.araddr),
      .m_arlen(slice.arlen),
      .m_arsize(slice.arsize),
      .m_arburst(slice.arburst),
      .m_arlock(slice.arlock),
      .m_arcache(slice.arcache),
      .m_arprot(slice.arprot),
      .m_arqos(slice.arqos),
      .m_rvalid(slice.rvalid),
      .m_rready(slice.rready),
      .m_rid(slice.rid),
      .m_rdata(slice.rdata),
      .m_rresp(slice.rresp),
      .m_rlast(slice.rlast),
      .east_fwd_i(east_fwd_i),
      .east_bwd_o(east_bwd_o),
      .east_fwd_o(east_fwd_o),
      .east_bwd_i(east_bwd_i),
      .west_fwd_i(west_fwd_i),
      .west_bwd_o(west_bwd_o),
      .west_fwd_o(west_fwd_o),
      .west_bwd_i(west_bwd_i),
      .north_fwd_i(north_fwd_i),
      .north_bwd_o(north_bwd_o),
      .north_fwd_o(north_fwd_o),
      .north_bwd_i(north_bwd_i),
      .south_fwd_i(south_fwd_i),
      .south_bwd_o(south_bwd_o),
      .south_fwd_o(south_fwd_o),
      .south_bwd_i(south_bwd_i),
      .up_fwd_o(up_fwd_o),
      .up_bwd_i(up_bwd_i),
      .up_fwd_i(up_fwd_i),
      .up_bwd_o(up_bwd_o),
      .down_fwd_o(down_fwd_o),
      .down_bwd_i(down_bwd_i),
      .down_fwd_i(down_fwd_i),
      .down_bwd_o(down_bwd_o),
      .pctl_off_req_o(pctl_off_req),
      .pctl_off_ack_i(pctl_off_ack),
      .routed_o(),
      .pwr_state_o(pwr_state_o),
      .idle_o(idle_o),
      .held_o(),
      .up_link_up_o(up_link_up_o),
      .down_link_up_o(down_link_up_o),
      .up_edge_o(),
      .down_edge_o(),
      .stale_o(),
      .decerr_o(),
      .poison_o()
  );

  bn_rate_port #(
      .GROUP(GROUP),
      .INDEX(INDEX)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .slice(slice)
  );

  bn_pctl_model u_pctl (
      .clk(clk),
      .rst_n(rst_n),
      .index_i(GROUP * 4 + INDEX),
      .seed_i(1),
      .off_req(pctl_off_req),
      .off_ack(pctl_off_ack),
      .powered(pctl_powered),
      .off_count(pctl_offs),
      .on_count(pctl_ons),
      .abort_count(pctl_aborts),
      .errors(pctl_errors_o)
  );

endmodule
