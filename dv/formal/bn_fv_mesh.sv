// Formal harness around the 2x2x2 mesh

module bn_fv_mesh
  import bn_pkg::*;
  import bn_fv_pkg::*;
#(
    parameter int unsigned ROUTE_MODE = 0
);

  localparam int unsigned MESH = 2;
  localparam int unsigned NODES = 8;
  localparam int unsigned LINKS = NODES * NUM_PORTS;
  localparam int unsigned SOURCES = 2 * NODES;

  function automatic node_t node_of(input int unsigned index);
    node_t node;
    node   = '0;
    node.x = coord_t'(index % 2);
    node.y = coord_t'((index / 2) % 2);
    node.z = coord_t'(index / 4);
    return node;
  endfunction

  function automatic int unsigned index_of(input node_t node);
    return int'(node.x) + 2 * int'(node.y) + 4 * int'(node.z);
  endfunction

  function automatic bit port_exists(input int unsigned index, input int unsigned port);
    node_t next;
    if (port == PORT_LOCAL) return 1'b1;
    next = node_step(node_of(index), port_e'(port));
    return next.x < MESH && next.y < MESH && next.z < MESH;
  endfunction

  function automatic int unsigned neighbor(input int unsigned index, input int unsigned port);
    return index_of(node_step(node_of(index), port_e'(port)));
  endfunction

  // Generate the clock and a reset of two cycles
  logic clk;
  logic [1:0] reset_count;
  logic rst_n;

  initial reset_count = '0;

  bn_fv_clock u_clock (.clk(clk));

  always_ff @(posedge clk) begin
    if (reset_count != 2'd2) reset_count <= reset_count + 1;
  end

  assign rst_n = (reset_count == 2'd2);

  // Configure every router alike, with free ranks in the cost stub
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.route_mode = route_mode_e'(ROUTE_MODE);
    cfg.sel_mode = SEL_COST;
    cfg.cost_decay_shift = 4'd4;
    cfg.cost_clamp = 8'd16;
    cfg.cost_hyst = 8'd1;
  end

  // Pick one Local source and one of its packets to follow, once
  logic [$clog2(SOURCES)-1:0] chosen_source;
  logic chosen_done_q;
  logic [SOURCES-1:0] mark_start;

  logic [63:0] chosen_free;

  bn_fv_anyconst u_chosen (.value(chosen_free));

  assign chosen_source = ($bits(chosen_source))'(chosen_free);

  always_ff @(posedge clk) begin
    if (!rst_n) chosen_done_q <= 1'b0;
    else if (mark_start != '0) chosen_done_q <= 1'b1;
  end

  // Links by node and port: out_link leaves the router, in_link enters it. Index 0 of each node
  // holds the request halves of the Local port.
  bn_link_if out_link[LINKS] ();
  bn_link_if in_link[LINKS] ();
  bn_link_if rsp_in[NODES] ();
  bn_link_if rsp_out[NODES] ();
  bond_fwd_t fwd[LINKS];
  bond_bwd_t bwd[LINKS];
  logic [LINKS-1:0] ahead_valid;
  logic [LINKS-1:0][VC_W-1:0] ahead_vc;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    localparam node_t SELF = node_of(n);

    // Local request source and sink
    bn_fv_src #(
        .PORT   (PORT_LOCAL),
        .VC_MASK(4'b0011)
    ) u_src_req (
        .clk          (clk),
        .rst_n        (rst_n),
        .node_i       (SELF),
        .live_i       (1'b1),
        .mode_i       (cfg.route_mode),
        .eager_rsp_i  (1'b1),
        .eager_all_i  (1'b0),
        .mark_enable_i(chosen_source == 2 * n && !chosen_done_q),
        .mark_start_o (mark_start[2*n]),
        .valid_o      (in_link[n*NUM_PORTS].valid),
        .vc_o         (in_link[n*NUM_PORTS].vc),
        .flit_o       (in_link[n*NUM_PORTS].flit),
        .credit_i     (in_link[n*NUM_PORTS].credit)
    );

    bn_fv_sink #(
        .DEPTH  (DEPTH_EJECT),
        .VC_MASK(4'b0011)
    ) u_sink_req (
        .clk        (clk),
        .rst_n      (rst_n),
        .eager_rsp_i(1'b1),
        .eager_all_i(1'b0),
        .alive_i    (1'b1),
        .valid_i    (out_link[n*NUM_PORTS].valid),
        .vc_i       (out_link[n*NUM_PORTS].vc),
        .credit_o   (out_link[n*NUM_PORTS].credit)
    );

    // Local response source and always-ready sink
    bn_fv_src #(
        .PORT   (PORT_LOCAL),
        .VC_MASK(4'b1100)
    ) u_src_rsp (
        .clk          (clk),
        .rst_n        (rst_n),
        .node_i       (SELF),
        .live_i       (1'b1),
        .mode_i       (cfg.route_mode),
        .eager_rsp_i  (1'b1),
        .eager_all_i  (1'b0),
        .mark_enable_i(chosen_source == 2 * n + 1 && !chosen_done_q),
        .mark_start_o (mark_start[2*n+1]),
        .valid_o      (rsp_in[n].valid),
        .vc_o         (rsp_in[n].vc),
        .flit_o       (rsp_in[n].flit),
        .credit_i     (rsp_in[n].credit)
    );

    bn_fv_sink #(
        .DEPTH  (DEPTH_EJECT),
        .VC_MASK(4'b1100)
    ) u_sink_rsp (
        .clk        (clk),
        .rst_n      (rst_n),
        .eager_rsp_i(1'b1),
        .eager_all_i(1'b0),
        .alive_i    (1'b1),
        .valid_i    (rsp_out[n].valid),
        .vc_i       (rsp_out[n].vc),
        .credit_o   (rsp_out[n].credit)
    );

    // Watch the Local links
    bn_fv_link_mon #(
        .DEPTH(DEPTH_LOCAL)
    ) u_req_in_mon (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid_i     (in_link[n*NUM_PORTS].valid),
        .vc_i        (in_link[n*NUM_PORTS].vc),
        .flit_i      (in_link[n*NUM_PORTS].flit),
        .credit_i    (in_link[n*NUM_PORTS].credit),
        .chosen_o    (),
        .chosen_seq_o()
    );

    bn_fv_link_mon #(
        .DEPTH(DEPTH_EJECT)
    ) u_req_out_mon (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid_i     (out_link[n*NUM_PORTS].valid),
        .vc_i        (out_link[n*NUM_PORTS].vc),
        .flit_i      (out_link[n*NUM_PORTS].flit),
        .credit_i    (out_link[n*NUM_PORTS].credit),
        .chosen_o    (),
        .chosen_seq_o()
    );

    bn_fv_link_mon #(
        .DEPTH(DEPTH_LOCAL)
    ) u_rsp_in_mon (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid_i     (rsp_in[n].valid),
        .vc_i        (rsp_in[n].vc),
        .flit_i      (rsp_in[n].flit),
        .credit_i    (rsp_in[n].credit),
        .chosen_o    (),
        .chosen_seq_o()
    );

    bn_fv_link_mon #(
        .DEPTH(DEPTH_EJECT)
    ) u_rsp_out_mon (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid_i     (rsp_out[n].valid),
        .vc_i        (rsp_out[n].vc),
        .flit_i      (rsp_out[n].flit),
        .credit_i    (rsp_out[n].credit),
        .chosen_o    (),
        .chosen_seq_o()
    );

    assign in_link[n*NUM_PORTS].alive = rst_n;
    assign in_link[n*NUM_PORTS].cost = '0;
    assign in_link[n*NUM_PORTS].wake = 1'b0;
    assign in_link[n*NUM_PORTS].sleep = 1'b0;
    assign out_link[n*NUM_PORTS].ready = rst_n;
    assign out_link[n*NUM_PORTS].hold = 1'b0;
    assign rsp_in[n].alive = rst_n;
    assign rsp_in[n].cost = '0;
    assign rsp_in[n].wake = 1'b0;
    assign rsp_in[n].sleep = 1'b0;
    assign rsp_out[n].ready = rst_n;
    assign rsp_out[n].hold = 1'b0;

    // Join each router port to its neighbor, a vertical link or a tie-off
    for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port
      localparam int unsigned LINK = n * NUM_PORTS + p;
      localparam bit VERTICAL = (p == PORT_UP) || (p == PORT_DOWN);

      if (!port_exists(n, p)) begin : g_edge
        assign in_link[LINK].valid = 1'b0;
        assign in_link[LINK].vc = '0;
        assign in_link[LINK].flit = '0;
        assign in_link[LINK].cost = '0;
        assign in_link[LINK].wake = 1'b0;
        assign in_link[LINK].alive = 1'b0;
        assign in_link[LINK].sleep = 1'b0;
        assign out_link[LINK].credit = '0;
        assign out_link[LINK].ready = 1'b0;
        assign out_link[LINK].hold = 1'b0;
      end else if (!VERTICAL) begin : g_wire
        localparam int unsigned FROM = neighbor(n, p) * NUM_PORTS + port_opposite(port_e'(p));

        assign in_link[LINK].valid = out_link[FROM].valid;
        assign in_link[LINK].vc = out_link[FROM].vc;
        assign in_link[LINK].flit = out_link[FROM].flit;
        assign in_link[LINK].cost = out_link[FROM].cost;
        assign in_link[LINK].wake = out_link[FROM].wake;
        assign in_link[LINK].alive = out_link[FROM].alive;
        assign in_link[LINK].sleep = out_link[FROM].sleep;
        assign out_link[FROM].credit = in_link[LINK].credit;
        assign out_link[FROM].ready = in_link[LINK].ready;
        assign out_link[FROM].hold = in_link[LINK].hold;
      end else begin : g_bond
        localparam int unsigned FAR = neighbor(n, p) * NUM_PORTS + port_opposite(port_e'(p));

        bn_vlink u_vlink (
            .clk             (clk),
            .rst_n           (rst_n),
            .rst_link_n      (rst_n),
            .router_run_i    (1'b1),
            .router_on_i     (1'b1),
            .router_rst_n_next_i(1'b1),
            .router_drained_i(1'b1),
            .sleep_i         (1'b0),
            .from_router     (out_link[LINK]),
            .ahead_valid_i   (ahead_valid[LINK]),
            .ahead_vc_i      (ahead_vc[LINK]),
            .to_router       (in_link[LINK]),
            .fwd_o           (fwd[LINK]),
            .bwd_i           (bwd[FAR]),
            .fwd_i           (fwd[FAR]),
            .bwd_o           (bwd[LINK]),
            .far_sleep_o     (),
            .far_hold_o      (),
            .link_up_o       (),
            .edge_o          (),
            .idle_o          ()
        );

        // Watch the flits that enter the link from this router
        bn_fv_link_mon #(
            .DEPTH(DEPTH_VERT)
        ) u_bond_mon (
            .clk         (clk),
            .rst_n       (rst_n),
            .valid_i     (out_link[LINK].valid),
            .vc_i        (out_link[LINK].vc),
            .flit_i      (out_link[LINK].flit),
            .credit_i    (out_link[LINK].credit),
            .chosen_o    (),
            .chosen_seq_o()
        );
      end

      // Watch every live input
      if (port_exists(n, p)) begin : g_mon
        bn_fv_link_mon #(
            .DEPTH(VERTICAL ? DEPTH_VERT : DEPTH_HORIZ)
        ) u_in_mon (
            .clk         (clk),
            .rst_n       (rst_n),
            .valid_i     (in_link[LINK].valid),
            .vc_i        (in_link[LINK].vc),
            .flit_i      (in_link[LINK].flit),
            .credit_i    (in_link[LINK].credit),
            .chosen_o    (),
            .chosen_seq_o()
        );
      end
    end

    // Router under test
    bn_router #(
        .MESH_X(MESH),
        .MESH_Y(MESH),
        .MESH_Z(MESH)
    ) u_router (
        .clk         (clk),
        .rst_n       (rst_n),
        .node_i      (SELF),
        .cfg_i       (cfg),
        .from_ni_init(in_link[n*NUM_PORTS+PORT_LOCAL]),
        .from_ni_tgt (rsp_in[n]),
        .to_ni_tgt   (out_link[n*NUM_PORTS+PORT_LOCAL]),
        .to_ni_init  (rsp_out[n]),
        .in_east     (in_link[n*NUM_PORTS+PORT_EAST]),
        .in_west     (in_link[n*NUM_PORTS+PORT_WEST]),
        .in_north    (in_link[n*NUM_PORTS+PORT_NORTH]),
        .in_south    (in_link[n*NUM_PORTS+PORT_SOUTH]),
        .in_up       (in_link[n*NUM_PORTS+PORT_UP]),
        .in_down     (in_link[n*NUM_PORTS+PORT_DOWN]),
        .out_east    (out_link[n*NUM_PORTS+PORT_EAST]),
        .out_west    (out_link[n*NUM_PORTS+PORT_WEST]),
        .out_north   (out_link[n*NUM_PORTS+PORT_NORTH]),
        .out_south   (out_link[n*NUM_PORTS+PORT_SOUTH]),
        .out_up      (out_link[n*NUM_PORTS+PORT_UP]),
        .out_down    (out_link[n*NUM_PORTS+PORT_DOWN]),
        .up_ahead_valid_o  (ahead_valid[n*NUM_PORTS+PORT_UP]),
        .up_ahead_vc_o     (ahead_vc[n*NUM_PORTS+PORT_UP]),
        .down_ahead_valid_o(ahead_valid[n*NUM_PORTS+PORT_DOWN]),
        .down_ahead_vc_o   (ahead_vc[n*NUM_PORTS+PORT_DOWN]),
        .routed_o    (),
        .drained_o   (),
        .idle_o      ()
    );
  end

  // Unused bond slots of the Local and horizontal ports
  for (genvar l = 0; l < LINKS; l++) begin : g_unused_bond
    if (!((l % NUM_PORTS) inside {PORT_UP, PORT_DOWN}) || !port_exists(l / NUM_PORTS, l % NUM_PORTS))
    begin : g_tie
      assign fwd[l] = '0;
      assign bwd[l] = '0;
    end
  end

endmodule
