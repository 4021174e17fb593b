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
    input logic  rst_next_n,
    input node_t node_i,
    input cfg_t  cfg_i,
    input logic  recover_i,
    input logic  port_open_next_i,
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
  bn_link_if r_from_init ();
  bn_link_if r_from_tgt ();
  bn_link_if r_to_init ();
  bn_link_if r_to_tgt ();
  bn_link_if r_in_up ();
  bn_link_if r_in_down ();
  bn_link_if r_out_up ();
  bn_link_if r_out_down ();

  // Vertical outputs' S2 flit, one cycle ahead of the output register
  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
  } vlink_ahead_t;

  vlink_ahead_t r_up_ahead;
  vlink_ahead_t r_down_ahead;
  vlink_ahead_t up_ahead;
  vlink_ahead_t down_ahead;

  logic router_idle;
  logic init_idle;
  logic tgt_idle;
  logic up_idle;
  logic down_idle;

  // Close both AXI ports from the first cycle of the link or core reset
  // The flop is loaded from the next value of the port-open condition, so it falls at the same
  // edge as the resets and keeps their nets, which reach the tile late, off the port outputs.
  logic port_open_q;

  always_ff @(posedge clk) begin
    if (!port_open_next_i) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // Connect the initiator port
  assign s_axi.awvalid = s_awvalid & port_open_q;
  assign s_awready = s_axi.awready & port_open_q;
  assign s_axi.awid = s_awid;
  assign s_axi.awaddr = s_awaddr;
  assign s_axi.awlen = s_awlen;
  assign s_axi.awsize = s_awsize;
  assign s_axi.awburst = s_awburst;
  assign s_axi.awlock = s_awlock;
  assign s_axi.awcache = s_awcache;
  assign s_axi.awprot = s_awprot;
  assign s_axi.awqos = s_awqos;
  assign s_axi.wvalid = s_wvalid & port_open_q;
  assign s_wready = s_axi.wready & port_open_q;
  assign s_axi.wdata = s_wdata;
  assign s_axi.wstrb = s_wstrb;
  assign s_axi.wlast = s_wlast;
  assign s_bvalid = s_axi.bvalid & port_open_q;
  assign s_axi.bready = s_bready & port_open_q;
  assign s_bid = s_axi.bid;
  assign s_bresp = s_axi.bresp;
  assign s_axi.arvalid = s_arvalid & port_open_q;
  assign s_arready = s_axi.arready & port_open_q;
  assign s_axi.arid = s_arid;
  assign s_axi.araddr = s_araddr;
  assign s_axi.arlen = s_arlen;
  assign s_axi.arsize = s_arsize;
  assign s_axi.arburst = s_arburst;
  assign s_axi.arlock = s_arlock;
  assign s_axi.arcache = s_arcache;
  assign s_axi.arprot = s_arprot;
  assign s_axi.arqos = s_arqos;
  assign s_rvalid = s_axi.rvalid & port_open_q;
  assign s_axi.rready = s_rready & port_open_q;
  assign s_rid = s_axi.rid;
  assign s_rdata = s_axi.rdata;
  assign s_rresp = s_axi.rresp;
  assign s_rlast = s_axi.rlast;

  // Connect the slice port
  assign m_awvalid = m_axi.awvalid & port_open_q;
  assign m_axi.awready = m_awready & port_open_q;
  assign m_awid = m_axi.awid;
  assign m_awaddr = m_axi.awaddr;
  assign m_awlen = m_axi.awlen;
  assign m_awsize = m_axi.awsize;
  assign m_awburst = m_axi.awburst;
  assign m_awlock = m_axi.awlock;
  assign m_awcache = m_axi.awcache;
  assign m_awprot = m_axi.awprot;
  assign m_awqos = m_axi.awqos;
  assign m_wvalid = m_axi.wvalid & port_open_q;
  assign m_axi.wready = m_wready & port_open_q;
  assign m_wdata = m_axi.wdata;
  assign m_wstrb = m_axi.wstrb;
  assign m_wlast = m_axi.wlast;
  assign m_axi.bvalid = m_bvalid & port_open_q;
  assign m_bready = m_axi.bready & port_open_q;
  assign m_axi.bid = m_bid;
  assign m_axi.bresp = m_bresp;
  assign m_arvalid = m_axi.arvalid & port_open_q;
  assign m_axi.arready = m_arready & port_open_q;
  assign m_arid = m_axi.arid;
  assign m_araddr = m_axi.araddr;
  assign m_arlen = m_axi.arlen;
  assign m_arsize = m_axi.arsize;
  assign m_arburst = m_axi.arburst;
  assign m_arlock = m_axi.arlock;
  assign m_arcache = m_axi.arcache;
  assign m_arprot = m_axi.arprot;
  assign m_arqos = m_axi.arqos;
  assign m_axi.rvalid = m_rvalid & port_open_q;
  assign m_rready = m_axi.rready & port_open_q;
  assign m_axi.rid = m_rid;
  assign m_axi.rdata = m_rdata;
  assign m_axi.rresp = m_rresp;
  assign m_axi.rlast = m_rlast;

  // Isolation enables
  // Every link output port has its own copies of the isolation flop in bn_pwr, one for each
  // slice of its clamped half. A horizontal link clamp settles at the tile edge within the 200 ps
  // that bn_pwr has for a registered output, and a flop takes about 150 ps at the slow corner to
  // drive 20 clamps with their wire, so those slices are halved to ISO_HORIZ_SLICE_W bits (about
  // 15 fF). The Up, Down and NI clamps have slack and keep ISO_SLICE_W bits a copy.
  localparam int unsigned ISO_HORIZ_SLICE_W = 10;
  localparam int unsigned ISO_SLICE_W = 20;
  localparam int unsigned ISO_HFWD_COPIES =
      ($bits(link_fwd_t) + ISO_HORIZ_SLICE_W - 1) / ISO_HORIZ_SLICE_W;
  localparam int unsigned ISO_BWD_COPIES =
      ($bits(link_bwd_t) + ISO_HORIZ_SLICE_W - 1) / ISO_HORIZ_SLICE_W;
  localparam int unsigned ISO_FWD_COPIES = ($bits(link_fwd_t) + ISO_SLICE_W - 1) / ISO_SLICE_W;
  localparam int unsigned ISO_FWD = 0;
  localparam int unsigned ISO_BWD = ISO_FWD + NUM_HORIZ * ISO_HFWD_COPIES;
  localparam int unsigned ISO_UP = ISO_BWD + NUM_HORIZ * ISO_BWD_COPIES;
  localparam int unsigned ISO_DOWN = ISO_UP + ISO_FWD_COPIES;
  localparam int unsigned ISO_INIT = ISO_DOWN + ISO_FWD_COPIES;
  localparam int unsigned ISO_TGT = ISO_INIT + ISO_FWD_COPIES;
  localparam int unsigned ISO_COPIES = ISO_TGT + ISO_FWD_COPIES;

  // Link flag and sleep copies
  // The flags of each horizontal link take their own copies, and the link flag has one more for
  // the NI links. The flags toward the vertical links go nowhere, because each link keeps its
  // own session, so they share the uncopied flags with the tile logic.
  localparam int unsigned LINK_NI = NUM_HORIZ;
  localparam int unsigned LINK_COPIES = LINK_NI + 1;
  localparam int unsigned SLEEP_COPIES = NUM_HORIZ;

  // Power control signals
  logic router_clk;
  logic router_en;
  logic pwr_router_en;
  logic pwr_arrive_en;
  logic router_rst_n;
  logic pwr_rst_n;
  logic iso;
  logic [ISO_COPIES-1:0] iso_copy;
  logic router_rst_n_next;
  logic [1:0] vlink_on;
  logic arrive;
  logic wake;
  logic touch;
  logic sleep;
  logic [SLEEP_COPIES-1:0] sleep_copy;
  logic [1:0] vlink_sleep;
  logic links_on;
  logic [LINK_COPIES-1:0] links_on_copy;
  logic router_up;
  logic hold_all;
  logic hold_none;
  logic router_idle_raw;
  logic router_ready_raw;
  logic [ROUTED_W-1:0] routed_raw;
  port_mask_t drained_raw;
  port_mask_t drained;

  // Neighbor flags by router port, registered where they enter the tile
  port_mask_t present;
  port_mask_t far_alive_q;
  port_mask_t far_sleep_q;
  port_mask_t far_ready_q;
  port_mask_t far_hold_q;
  logic [NUM_HORIZ-1:0] hold_q;
  port_mask_t far_sleep;
  port_mask_t far_hold;
  port_mask_t link_up;
  logic [4*NUM_PORTS-1:0] router_flags;
  logic [4*NUM_PORTS-1:0] router_flags_q;
  logic up_far_sleep;
  logic up_far_hold;
  logic down_far_sleep;
  logic down_far_hold;

  // Gather the horizontal links by direction
  link_fwd_t [NUM_HORIZ-1:0] horiz_fwd_in;
  link_bwd_t [NUM_HORIZ-1:0] horiz_bwd_in;
  link_fwd_t [NUM_HORIZ-1:0] horiz_fwd_out;
  link_bwd_t [NUM_HORIZ-1:0] horiz_bwd_out;

  assign horiz_fwd_in[DIR_EAST]  = east_fwd_i;
  assign horiz_fwd_in[DIR_WEST]  = west_fwd_i;
  assign horiz_fwd_in[DIR_NORTH] = north_fwd_i;
  assign horiz_fwd_in[DIR_SOUTH] = south_fwd_i;
  assign horiz_bwd_in[DIR_EAST]  = east_bwd_i;
  assign horiz_bwd_in[DIR_WEST]  = west_bwd_i;
  assign horiz_bwd_in[DIR_NORTH] = north_bwd_i;
  assign horiz_bwd_in[DIR_SOUTH] = south_bwd_i;
  assign east_fwd_o              = horiz_fwd_out[DIR_EAST];
  assign west_fwd_o              = horiz_fwd_out[DIR_WEST];
  assign north_fwd_o             = horiz_fwd_out[DIR_NORTH];
  assign south_fwd_o             = horiz_fwd_out[DIR_SOUTH];
  assign east_bwd_o              = horiz_bwd_out[DIR_EAST];
  assign west_bwd_o              = horiz_bwd_out[DIR_WEST];
  assign north_bwd_o             = horiz_bwd_out[DIR_NORTH];
  assign south_bwd_o             = horiz_bwd_out[DIR_SOUTH];

  // Find the ports that face a neighbor
  assign present[PORT_LOCAL]     = 1'b0;
  assign present[PORT_EAST]      = node_i.x != COORD_W'(MESH_X - 1);
  assign present[PORT_WEST]      = node_i.x != '0;
  assign present[PORT_NORTH]     = node_i.y != COORD_W'(MESH_Y - 1);
  assign present[PORT_SOUTH]     = node_i.y != '0;
  assign present[PORT_UP]        = !up_absent_i;
  assign present[PORT_DOWN]      = !down_absent_i;

  // Register the horizontal neighbors' flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      far_alive_q <= '0;
      far_sleep_q <= '0;
      far_ready_q <= '0;
      far_hold_q  <= '0;
    end else begin
      for (int dir = 0; dir < NUM_HORIZ; dir++) begin
        far_alive_q[dir+1] <= present[dir+1] && horiz_fwd_in[dir].alive;
        far_sleep_q[dir+1] <= present[dir+1] && horiz_fwd_in[dir].sleep;
        far_ready_q[dir+1] <= present[dir+1] && horiz_bwd_in[dir].ready;
        far_hold_q[dir+1]  <= present[dir+1] && horiz_bwd_in[dir].hold;
      end
    end
  end

  // Connect the horizontal links through the isolation clamps
  // The router keeps an output closed until its hold toward that neighbor has fallen, so nothing
  // is sent in the cycle after the neighbor's sleep falls while the hold still reads 1.
  for (genvar d = 0; d < NUM_HORIZ; d++) begin : g_horiz
    link_fwd_t fwd_raw;
    link_fwd_t fwd_iso;
    link_bwd_t bwd_raw;
    link_bwd_t bwd_iso;

    assign in_link[d].valid   = horiz_fwd_in[d].valid;
    assign in_link[d].vc      = horiz_fwd_in[d].vc;
    assign in_link[d].flit    = horiz_fwd_in[d].flit;
    assign in_link[d].cost    = horiz_fwd_in[d].cost;
    assign in_link[d].wake    = horiz_fwd_in[d].wake;
    assign in_link[d].alive   = far_alive_q[d+1];
    assign in_link[d].sleep   = far_sleep_q[d+1] || hold_q[d];
    assign bwd_raw.credit     = in_link[d].credit;
    assign bwd_raw.ready      = in_link[d].ready;
    assign bwd_raw.hold       = in_link[d].hold;
    assign fwd_raw.valid      = out_link[d].valid;
    assign fwd_raw.vc         = out_link[d].vc;
    assign fwd_raw.flit       = out_link[d].flit;
    assign fwd_raw.cost       = out_link[d].cost;
    assign fwd_raw.wake       = out_link[d].wake;
    assign fwd_raw.alive      = out_link[d].alive;
    assign fwd_raw.sleep      = out_link[d].sleep;
    assign out_link[d].credit = horiz_bwd_in[d].credit;
    assign out_link[d].ready  = far_ready_q[d+1];
    assign out_link[d].hold   = far_hold_q[d+1];

    bn_iso_clamp #(
        .WIDTH  ($bits(link_fwd_t)),
        .ENABLES(ISO_HFWD_COPIES)
    ) u_iso_fwd (
        .iso_en(iso_copy[ISO_FWD+d*ISO_HFWD_COPIES+:ISO_HFWD_COPIES]),
        .d     (fwd_raw),
        .q     (fwd_iso)
    );

    bn_iso_clamp #(
        .WIDTH  ($bits(link_bwd_t)),
        .ENABLES(ISO_BWD_COPIES)
    ) u_iso_bwd (
        .iso_en(iso_copy[ISO_BWD+d*ISO_BWD_COPIES+:ISO_BWD_COPIES]),
        .d     (bwd_raw),
        .q     (bwd_iso)
    );

    // Drive the power flags from the always-on domain
    always_comb begin
      horiz_fwd_out[d]       = fwd_iso;
      horiz_fwd_out[d].alive = links_on_copy[d];
      horiz_fwd_out[d].sleep = sleep_copy[d];
      horiz_bwd_out[d]       = bwd_iso;
      horiz_bwd_out[d].ready = links_on_copy[d];
      horiz_bwd_out[d].hold  = hold_q[d];
    end

    logic unused_flags;
    assign unused_flags = ^{fwd_iso.alive, fwd_iso.sleep, bwd_iso.ready, bwd_iso.hold};
  end

  // Router clock and reset
  // An arrival or flag change in a gated step enables the clock in its own cycle, so this one
  // term of the enable is not a flop of bn_pwr.
  assign router_en = pwr_router_en || (pwr_arrive_en && (arrive || touch));

  bn_clk_gate u_router_cg (
      .clk    (clk),
      .en     (router_en),
      .test_en(1'b0),
      .gclk   (router_clk)
  );

  assign router_rst_n = rst_n && pwr_rst_n;

  // Router
  bn_router #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_router (
      .clk               (router_clk),
      .rst_n             (router_rst_n),
      .node_i            (node_i),
      .cfg_i             (cfg_i),
      .from_ni_init      (r_from_init),
      .from_ni_tgt       (r_from_tgt),
      .to_ni_tgt         (r_to_tgt),
      .to_ni_init        (r_to_init),
      .in_east           (in_link[DIR_EAST]),
      .out_east          (out_link[DIR_EAST]),
      .in_west           (in_link[DIR_WEST]),
      .out_west          (out_link[DIR_WEST]),
      .in_north          (in_link[DIR_NORTH]),
      .out_north         (out_link[DIR_NORTH]),
      .in_south          (in_link[DIR_SOUTH]),
      .out_south         (out_link[DIR_SOUTH]),
      .in_up             (r_in_up),
      .out_up            (r_out_up),
      .in_down           (r_in_down),
      .out_down          (r_out_down),
      .up_ahead_valid_o  (r_up_ahead.valid),
      .up_ahead_vc_o     (r_up_ahead.vc),
      .down_ahead_valid_o(r_down_ahead.valid),
      .down_ahead_vc_o   (r_down_ahead.vc),
      .routed_o          (routed_raw),
      .drained_o         (drained_raw),
      .idle_o            (router_idle_raw)
  );

  // Isolate the router domain's outputs
  bn_link_iso #(
      .ROUTER_SENDS(1'b0)
  ) u_iso_from_init (
      .iso_i      (iso),
      .on_i       (links_on_copy[LINK_NI]),
      .answer_i   (1'b0),
      .from_sender(init_to_router),
      .to_receiver(r_from_init)
  );

  bn_link_iso #(
      .ROUTER_SENDS(1'b0)
  ) u_iso_from_tgt (
      .iso_i      (iso),
      .on_i       (links_on_copy[LINK_NI]),
      .answer_i   (1'b0),
      .from_sender(tgt_to_router),
      .to_receiver(r_from_tgt)
  );

  bn_link_iso #(
      .ROUTER_SENDS(1'b1),
      .ISO_COPIES  (ISO_FWD_COPIES)
  ) u_iso_to_init (
      .iso_i      (iso_copy[ISO_INIT+:ISO_FWD_COPIES]),
      .on_i       (links_on_copy[LINK_NI]),
      .answer_i   (sleep),
      .from_sender(r_to_init),
      .to_receiver(router_to_init)
  );

  bn_link_iso #(
      .ROUTER_SENDS(1'b1),
      .ISO_COPIES  (ISO_FWD_COPIES)
  ) u_iso_to_tgt (
      .iso_i      (iso_copy[ISO_TGT+:ISO_FWD_COPIES]),
      .on_i       (links_on_copy[LINK_NI]),
      .answer_i   (sleep),
      .from_sender(r_to_tgt),
      .to_receiver(router_to_tgt)
  );

  bn_link_iso #(
      .ROUTER_SENDS(1'b0)
  ) u_iso_in_up (
      .iso_i      (iso),
      .on_i       (links_on),
      .answer_i   (1'b0),
      .from_sender(up_in),
      .to_receiver(r_in_up)
  );

  bn_link_iso #(
      .ROUTER_SENDS(1'b0)
  ) u_iso_in_down (
      .iso_i      (iso),
      .on_i       (links_on),
      .answer_i   (1'b0),
      .from_sender(down_in),
      .to_receiver(r_in_down)
  );

  bn_link_iso #(
      .ROUTER_SENDS(1'b1),
      .ISO_COPIES  (ISO_FWD_COPIES)
  ) u_iso_out_up (
      .iso_i      (iso_copy[ISO_UP+:ISO_FWD_COPIES]),
      .on_i       (links_on),
      .answer_i   (sleep),
      .from_sender(r_out_up),
      .to_receiver(router_up_out)
  );

  bn_link_iso #(
      .ROUTER_SENDS(1'b1),
      .ISO_COPIES  (ISO_FWD_COPIES)
  ) u_iso_out_down (
      .iso_i      (iso_copy[ISO_DOWN+:ISO_FWD_COPIES]),
      .on_i       (links_on),
      .answer_i   (sleep),
      .from_sender(r_out_down),
      .to_receiver(router_down_out)
  );

  // Clamp the lookahead under the last copy of its port
  bn_iso_clamp #(
      .WIDTH($bits(vlink_ahead_t))
  ) u_iso_up_ahead (
      .iso_en(iso_copy[ISO_UP+ISO_FWD_COPIES-1]),
      .d     (r_up_ahead),
      .q     (up_ahead)
  );

  bn_iso_clamp #(
      .WIDTH($bits(vlink_ahead_t))
  ) u_iso_down_ahead (
      .iso_en(iso_copy[ISO_DOWN+ISO_FWD_COPIES-1]),
      .d     (r_down_ahead),
      .q     (down_ahead)
  );

  bn_iso_clamp #(
      .WIDTH(ROUTED_W)
  ) u_iso_routed (
      .iso_en(iso),
      .d     (routed_raw),
      .q     (routed_o)
  );

  // A router without power counts as idle and drained
  bn_iso_clamp #(
      .WIDTH      (1),
      .CLAMP_VALUE(1'b1)
  ) u_iso_idle (
      .iso_en(iso),
      .d     (router_idle_raw),
      .q     (router_idle)
  );

  bn_iso_clamp #(
      .WIDTH      (NUM_PORTS),
      .CLAMP_VALUE({NUM_PORTS{1'b1}})
  ) u_iso_drained (
      .iso_en(iso),
      .d     (drained_raw),
      .q     (drained)
  );

  bn_iso_clamp #(
      .WIDTH(1)
  ) u_iso_ready (
      .iso_en(iso),
      .d     (r_from_init.ready),
      .q     (router_ready_raw)
  );

  // Collect what the router must be clocked for
  always_comb begin
    arrive = r_from_init.valid || r_from_init.cost.valid || r_from_tgt.valid
        || r_from_tgt.cost.valid || r_in_up.valid || r_in_up.cost.valid || r_in_down.valid
        || r_in_down.cost.valid || (r_to_init.credit != '0) || (r_to_tgt.credit != '0)
        || (r_out_up.credit != '0) || (r_out_down.credit != '0);
    for (int dir = 0; dir < NUM_HORIZ; dir++) begin
      arrive = arrive || horiz_fwd_in[dir].valid || horiz_fwd_in[dir].cost.valid
          || (horiz_bwd_in[dir].credit != '0);
    end
  end

  // Collect lookahead wakes
  always_comb begin
    wake = init_to_router.wake || tgt_to_router.wake || up_in.wake || down_in.wake;
    for (int dir = 0; dir < NUM_HORIZ; dir++) begin
      wake = wake || horiz_fwd_in[dir].wake;
    end
  end

  // Gather the neighbors' flags by port
  always_comb begin
    far_sleep = far_sleep_q;
    far_hold = far_hold_q;
    link_up = far_alive_q & far_ready_q;
    far_sleep[PORT_UP] = present[PORT_UP] && up_far_sleep;
    far_sleep[PORT_DOWN] = present[PORT_DOWN] && down_far_sleep;
    far_hold[PORT_UP] = present[PORT_UP] && up_far_hold;
    far_hold[PORT_DOWN] = present[PORT_DOWN] && down_far_hold;
    link_up[PORT_UP] = up_link_up_o;
    link_up[PORT_DOWN] = down_link_up_o;
  end

  // Clock a stopped router for every flag change it must see
  // The router clears an output's credits when its receiver goes down and owes an input its
  // whole depth when its sender does. This is not work, so the idle count keeps running.
  assign router_flags = {far_alive_q, far_ready_q, far_sleep, link_up};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      router_flags_q <= '0;
    end else begin
      router_flags_q <= router_flags;
    end
  end

  assign touch = router_flags != router_flags_q;

  // Answer each neighbor's sleep once nothing is on its way to it
  // A credit returned in this cycle is still in flight, so the answer waits a cycle for it. The
  // answer then stays until the sleep falls, because the credits of flits that the neighbor
  // sends after an abort keep going back to it.
  // The NIs answer for the Local port themselves
  logic unused_drained;
  assign unused_drained = drained[PORT_LOCAL];

  for (genvar dir = 0; dir < NUM_HORIZ; dir++) begin : g_hold
    bn_sticky_hold u_hold (
        .clk    (clk),
        .rst_n  (rst_n),
        .sleep_i(far_sleep_q[dir+1]),
        .ready_i(drained[dir+1] && (horiz_bwd_out[dir].credit == '0)),
        .hold_o (hold_q[dir])
    );
  end

  // Sum up the answers to this router's sleep
  assign hold_all  = router_to_init.hold && router_to_tgt.hold && ((far_hold | ~present) == '1);
  assign hold_none = !router_to_init.hold && !router_to_tgt.hold && ((far_hold & present) == '0);

  // The router is up once every link toward an awake neighbor is
  assign router_up = router_ready_raw && ((link_up | far_sleep | ~present) == '1);

  // Power controller
  bn_pwr #(
      .ISO_COPIES  (ISO_COPIES),
      .VLINK_COPIES(2),
      .LINK_COPIES (LINK_COPIES),
      .SLEEP_COPIES(SLEEP_COPIES)
  ) u_pwr (
      .clk                (clk),
      .rst_n              (rst_n),
      .gate_threshold_i   (cfg_i.gate_threshold),
      .off_threshold_i    (cfg_i.off_threshold),
      .idle_i             (idle_o),
      .arrive_i           (arrive),
      .wake_i             (wake),
      .router_up_i        (router_up),
      .hold_all_i         (hold_all),
      .hold_none_i        (hold_none),
      .router_en_o        (pwr_router_en),
      .arrive_en_o        (pwr_arrive_en),
      .router_rst_n_o     (pwr_rst_n),
      .router_rst_n_next_o(router_rst_n_next),
      .iso_o              (iso),
      .iso_copy_o         (iso_copy),
      .sleep_o            (sleep),
      .sleep_copy_o       (sleep_copy),
      .vlink_sleep_o      (vlink_sleep),
      .links_on_o         (links_on),
      .links_on_copy_o    (links_on_copy),
      .vlink_on_o         (vlink_on),
      .state_o            (pwr_state_o),
      .pctl_off_req_o     (pctl_off_req_o),
      .pctl_off_ack_i     (pctl_off_ack_i)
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
      .rst_next_n (rst_next_n),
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
      .rst_next_n (rst_next_n),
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
      .clk                (clk),
      .rst_link_n         (rst_link_n),
      .rst_n              (rst_n),
      .router_run_i       (pwr_router_en),
      .router_on_i        (vlink_on[0]),
      .router_rst_n_next_i(router_rst_n_next),
      .router_drained_i   (drained[PORT_UP]),
      .sleep_i            (vlink_sleep[0]),
      .from_router        (up_out),
      .ahead_valid_i      (up_ahead.valid),
      .ahead_vc_i         (up_ahead.vc),
      .to_router          (up_in),
      .fwd_o              (up_fwd_o),
      .bwd_i              (up_bwd_i),
      .fwd_i              (up_fwd_i),
      .bwd_o              (up_bwd_o),
      .far_sleep_o        (up_far_sleep),
      .far_hold_o         (up_far_hold),
      .link_up_o          (up_link_up_o),
      .edge_o             (up_edge_o),
      .idle_o             (up_idle)
  );

  bn_vlink u_vlink_down (
      .clk                (clk),
      .rst_link_n         (rst_link_n),
      .rst_n              (rst_n),
      .router_run_i       (pwr_router_en),
      .router_on_i        (vlink_on[1]),
      .router_rst_n_next_i(router_rst_n_next),
      .router_drained_i   (drained[PORT_DOWN]),
      .sleep_i            (vlink_sleep[1]),
      .from_router        (down_out),
      .ahead_valid_i      (down_ahead.valid),
      .ahead_vc_i         (down_ahead.vc),
      .to_router          (down_in),
      .fwd_o              (down_fwd_o),
      .bwd_i              (down_bwd_i),
      .fwd_i              (down_fwd_i),
      .bwd_o              (down_bwd_o),
      .far_sleep_o        (down_far_sleep),
      .far_hold_o         (down_far_hold),
      .link_up_o          (down_link_up_o),
      .edge_o             (down_edge_o),
      .idle_o             (down_idle)
  );

  // Count a vertical link as idle once it is up and drained, or down while one end sleeps, unless
  // the stack has no tier on that side. The vlink's own edge flag also rises for a far tier held
  // long in reset, so it is not used.
  // A session that is down toward a sleeping tier is not waited on. Its pointers clear for a few
  // cycles after the far router powers off, and counting that as work would restart the idle
  // count of every neighbor that is draining at the time.
  // A router committed to Off counts its own down sessions as idle at once. Its link controller
  // settles only some cycles after the session ends, and a neighbor tier that is held and idle
  // must not read this tile as busy meanwhile.
  logic own_off;
  logic up_quiet;
  logic down_quiet;

  assign own_off = !links_on && (pwr_state_o == PWR_OFF);
  assign up_quiet = up_absent_i || ((up_far_sleep || own_off) && !up_link_up_o)
      || ((up_link_up_o || !links_on) && up_idle);
  assign down_quiet = down_absent_i || ((down_far_sleep || own_off) && !down_link_up_o)
      || ((down_link_up_o || !links_on) && down_idle);

  assign idle_o = router_idle & init_idle & tgt_idle & up_quiet & down_quiet;

endmodule
