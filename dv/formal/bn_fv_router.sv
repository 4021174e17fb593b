// Formal harness around one router

module bn_fv_router
  import bn_pkg::*;
  import bn_fv_pkg::*;
  import bn_router_pkg::*;
#(
    // Node number, or FREE_NODE to let the solver place the router at any of the eight nodes
    parameter int unsigned NODE = 0,
    parameter int unsigned ROUTE_MODE = 0,
    parameter bit EAGER_ALL = 1'b0,
    // Send responses only, with every request VC idle at the sources
    parameter bit RSP_ONLY = 1'b0,
    // Response bound of one router in this mesh: a vertical input, the Local output with four
    // inputs that can send to it, packets of up to 9 flits and the formal receiver's credit loop
    // of 6 cycles (section Response bound of one router in the verification plan)
    parameter int unsigned BOUND = 3 + (DEPTH_VERT - 1)
        + DEPTH_VERT * ((2 * 4 + 1) * (MAX_BEATS + 2) + 6)
);

  localparam int unsigned MESH = 2;
  localparam int unsigned FREE_NODE = 64;

  // Place the router
  node_t self;
  logic [63:0] place_free;

  bn_fv_anyconst u_place (.value(place_free));

  always_comb begin
    if (NODE == FREE_NODE) begin
      self   = '0;
      self.x = coord_t'(place_free[0]);
      self.y = coord_t'(place_free[1]);
      self.z = coord_t'(place_free[2]);
    end else begin
      self = node_t'(NODE);
    end
  end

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

  // Cost selection with free ranks can take any admissible port, so it stands for both
  // selection modes.
  localparam route_mode_e MODE = route_mode_e'(ROUTE_MODE);

  route_mode_e mode;
  sel_mode_e sel;
  cfg_t cfg;

  assign mode = MODE;
  assign sel  = SEL_COST;

  always_comb begin
    cfg = '0;
    cfg.route_mode = mode;
    cfg.sel_mode = sel;
    cfg.cost_decay_shift = 4'd4;
    cfg.cost_clamp = 8'd16;
    cfg.cost_hyst = 8'd1;
  end

  // Links, indexed by port; index 0 holds the Local halves toward bn_ni_init
  bn_link_if link_in[NUM_PORTS] ();
  bn_link_if link_out[NUM_PORTS] ();
  bn_link_if local_rsp_in ();
  bn_link_if local_rsp_out ();

  // Let one source start the chosen packet, once
  localparam int unsigned SOURCES = NUM_PORTS + 1;
  logic [$clog2(SOURCES)-1:0] chosen_source;
  logic chosen_done_q;

  logic [63:0] chosen_free;

  bn_fv_anyconst u_chosen (.value(chosen_free));

  assign chosen_source = ($bits(chosen_source))'(chosen_free);

  logic [SOURCES-1:0] mark_start;
  port_mask_t start_vc_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) chosen_done_q <= 1'b0;
    else if (mark_start != '0) chosen_done_q <= 1'b1;
  end

  // Chosen flits seen on each side of the router
  logic [SOURCES-1:0] enter;
  logic [SOURCES-1:0][SEQ_W-1:0] enter_seq;
  logic [SOURCES-1:0] leave;
  logic [SOURCES-1:0][SEQ_W-1:0] leave_seq;
  logic chosen_rsp_q;

  function automatic bit port_exists(input node_t node, input int unsigned port);
    node_t next;
    if (port == PORT_LOCAL) return 1'b1;
    next = node_step(node, port_e'(port));
    return next.x < MESH && next.y < MESH && next.z < MESH;
  endfunction

  // Drive every port: sources and sinks where a neighbor exists, ties at the mesh edge
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam logic [NUM_VCS-1:0] IN_VCS = ((p == PORT_LOCAL) ? 4'b0011 : 4'b1111)
        & (RSP_ONLY ? 4'b1100 : 4'b1111);
    localparam logic [NUM_VCS-1:0] OUT_VCS = (p == PORT_LOCAL) ? 4'b0011 : 4'b1111;
    localparam int unsigned IN_DEPTH = in_depth(port_e'(p));
    localparam int unsigned OUT_DEPTH = out_depth(port_e'(p));

    logic live;
    logic src_valid;
    logic [VC_W-1:0] src_vc;
    flit_t src_flit;
    logic [NUM_VCS-1:0] sink_credit;
    logic [NUM_VCS-1:0] out_credit;
    logic enter_raw;
    logic leave_raw;

    assign live = port_exists(self, p);

    // A port at the mesh edge is tied off as in the tier
    assign link_in[p].valid = live && src_valid;
    assign link_in[p].vc = live ? src_vc : '0;
    assign link_in[p].flit = live ? src_flit : '0;
    assign link_in[p].alive = live && rst_n;
    assign link_out[p].credit = live ? sink_credit : '0;
    assign link_out[p].ready = live && rst_n;
    assign enter[p] = live && enter_raw;
    assign leave[p] = live && leave_raw;

    begin : g_link
      bn_fv_src #(
          .PORT   (port_e'(p)),
          .VC_MASK(IN_VCS)
      ) u_src (
          .clk          (clk),
          .rst_n        (rst_n),
          .node_i       (self),
          .live_i       (live),
          .mode_i       (mode),
          .eager_rsp_i  (1'b1),
          .eager_all_i  (EAGER_ALL),
          .mark_enable_i(chosen_source == p && !chosen_done_q),
          .mark_start_o (mark_start[p]),
          .valid_o      (src_valid),
          .vc_o         (src_vc),
          .flit_o       (src_flit),
          .credit_i     (link_in[p].credit)
      );

      bn_fv_sink #(
          .DEPTH  (OUT_DEPTH),
          .VC_MASK(OUT_VCS)
      ) u_sink (
          .clk        (clk),
          .rst_n      (rst_n),
          .eager_rsp_i(1'b1),
          .eager_all_i(EAGER_ALL),
          .alive_i    (1'b1),
          .valid_i    (link_out[p].valid),
          .vc_i       (link_out[p].vc),
          .credit_o   (sink_credit)
      );

      bn_fv_link_mon #(
          .DEPTH(IN_DEPTH)
      ) u_in_mon (
          .clk         (clk),
          .rst_n       (rst_n),
          .valid_i     (link_in[p].valid),
          .vc_i        (link_in[p].vc),
          .flit_i      (link_in[p].flit),
          .credit_i    (link_in[p].credit),
          .chosen_o    (enter_raw),
          .chosen_seq_o(enter_seq[p])
      );

      bn_fv_link_mon #(
          .DEPTH(OUT_DEPTH)
      ) u_out_mon (
          .clk         (clk),
          .rst_n       (rst_n),
          .valid_i     (link_out[p].valid),
          .vc_i        (link_out[p].vc),
          .flit_i      (link_out[p].flit),
          .credit_i    (link_out[p].credit),
          .chosen_o    (leave_raw),
          .chosen_seq_o(leave_seq[p])
      );
    end

    assign start_vc_rsp[p]  = link_in[p].vc[1];
    assign link_in[p].cost  = '0;
    assign link_in[p].wake  = 1'b0;
    assign link_in[p].sleep = 1'b0;
    assign link_out[p].hold = 1'b0;
  end

  // Conserve credits on every live link, per VC: the sender's credits, the credits on their way
  // back and the receiver's occupied and owed slots add up to the depth.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_conserve
    localparam int unsigned IN_DEPTH = in_depth(port_e'(p));
    localparam int unsigned OUT_DEPTH = out_depth(port_e'(p));

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      localparam bit RSP_HALF = (p == PORT_LOCAL) && v[1];

      int unsigned sender_in;
      int unsigned slots_in;
      int unsigned sender_out;
      int unsigned slots_out;

      // Input side: formal source, router input VC
      if (p == PORT_LOCAL) begin : g_local
        assign slots_in = u_router.g_in[p].g_local.u_inport.count_q[v]
            + u_router.g_in[p].g_local.u_inport.owed_q[v]
            + u_router.g_in[p].g_local.u_inport.credit_q[v];
      end else begin : g_link
        assign slots_in = u_router.g_in[p].g_link.u_inport.count_q[v]
            + u_router.g_in[p].g_link.u_inport.owed_q[v]
            + u_router.g_in[p].g_link.u_inport.credit_q[v];
      end

      // Output side: router output VC, formal receiver
      if (RSP_HALF) begin : g_rsp
        assign sender_in = u_src_rsp.credit_q[v];
        assign slots_out = u_sink_rsp.held_q[v] + u_sink_rsp.unadvertised_q[v]
            + u_sink_rsp.credit_o[v];
      end else begin : g_req
        assign sender_in = g_port[p].g_link.u_src.credit_q[v];
        assign slots_out = g_port[p].g_link.u_sink.held_q[v]
            + g_port[p].g_link.u_sink.unadvertised_q[v] + g_port[p].g_link.u_sink.credit_o[v];
      end

      assign sender_out = u_router.u_xbar_out.count_q[p][v]
          + (u_router.u_xbar_out.s2_valid_q[p] && u_router.u_xbar_out.s2_vc_q[p] == v)
          + (u_router.u_xbar_out.out_valid_q[p]
             && u_router.u_xbar_out.out_vc_q[p] == v);

      always_comb begin
        if (rst_n && g_port[p].live && (p != PORT_LOCAL || v < 2 || RSP_HALF)) begin
          credit_conserved_in : assert (sender_in + slots_in == IN_DEPTH);
          credit_conserved_out : assert (sender_out + slots_out == OUT_DEPTH);
        end
      end
    end
  end

  // Local response half: bn_ni_tgt injects and bn_ni_init ejects
  bn_fv_src #(
      .PORT   (PORT_LOCAL),
      .VC_MASK(4'b1100)
  ) u_src_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .node_i       (self),
      .live_i       (1'b1),
      .mode_i       (mode),
      .eager_rsp_i  (1'b1),
      .eager_all_i  (EAGER_ALL),
      .mark_enable_i(chosen_source == NUM_PORTS && !chosen_done_q),
      .mark_start_o (mark_start[NUM_PORTS]),
      .valid_o      (local_rsp_in.valid),
      .vc_o         (local_rsp_in.vc),
      .flit_o       (local_rsp_in.flit),
      .credit_i     (local_rsp_in.credit)
  );

  bn_fv_sink #(
      .DEPTH  (DEPTH_EJECT),
      .VC_MASK(4'b1100)
  ) u_sink_rsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .eager_rsp_i(1'b1),
      .eager_all_i(EAGER_ALL),
      .alive_i    (1'b1),
      .valid_i    (local_rsp_out.valid),
      .vc_i       (local_rsp_out.vc),
      .credit_o   (local_rsp_out.credit)
  );

  bn_fv_link_mon #(
      .DEPTH(DEPTH_LOCAL)
  ) u_rsp_in_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (local_rsp_in.valid),
      .vc_i        (local_rsp_in.vc),
      .flit_i      (local_rsp_in.flit),
      .credit_i    (local_rsp_in.credit),
      .chosen_o    (enter[NUM_PORTS]),
      .chosen_seq_o(enter_seq[NUM_PORTS])
  );

  bn_fv_link_mon #(
      .DEPTH(DEPTH_EJECT)
  ) u_rsp_out_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (local_rsp_out.valid),
      .vc_i        (local_rsp_out.vc),
      .flit_i      (local_rsp_out.flit),
      .credit_i    (local_rsp_out.credit),
      .chosen_o    (leave[NUM_PORTS]),
      .chosen_seq_o(leave_seq[NUM_PORTS])
  );

  assign local_rsp_in.alive  = rst_n;
  assign local_rsp_in.cost   = '0;
  assign local_rsp_in.wake   = 1'b0;
  assign local_rsp_in.sleep  = 1'b0;
  assign local_rsp_out.ready = rst_n;
  assign local_rsp_out.hold  = 1'b0;

  // Router under test
  logic [1:0] ahead_valid;
  logic [1:0][VC_W-1:0] ahead_vc;

  bn_router #(
      .MESH_X(MESH),
      .MESH_Y(MESH),
      .MESH_Z(MESH)
  ) u_router (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_i      (self),
      .cfg_i       (cfg),
      .from_ni_init(link_in[PORT_LOCAL]),
      .from_ni_tgt (local_rsp_in),
      .to_ni_tgt   (link_out[PORT_LOCAL]),
      .to_ni_init  (local_rsp_out),
      .in_east     (link_in[PORT_EAST]),
      .in_west     (link_in[PORT_WEST]),
      .in_north    (link_in[PORT_NORTH]),
      .in_south    (link_in[PORT_SOUTH]),
      .in_up       (link_in[PORT_UP]),
      .in_down     (link_in[PORT_DOWN]),
      .out_east    (link_out[PORT_EAST]),
      .out_west    (link_out[PORT_WEST]),
      .out_north   (link_out[PORT_NORTH]),
      .out_south   (link_out[PORT_SOUTH]),
      .out_up      (link_out[PORT_UP]),
      .out_down    (link_out[PORT_DOWN]),
      .up_ahead_valid_o  (ahead_valid[0]),
      .up_ahead_vc_o     (ahead_vc[0]),
      .down_ahead_valid_o(ahead_valid[1]),
      .down_ahead_vc_o   (ahead_vc[1]),
      .routed_o    (),
      .drained_o   (),
      .idle_o      ()
  );

  // Check that each announced vertical flit reaches the output register a cycle later
  // The vertical link claims its FIFO slot from the announcement and writes the slot from the
  // output register.
  logic [1:0] ahead_valid_q;
  logic [1:0][VC_W-1:0] ahead_vc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ahead_valid_q <= '0;
    else ahead_valid_q <= ahead_valid;
    ahead_vc_q <= ahead_vc;
  end

  always_comb begin
    if (rst_n) begin
      ahead_up :
      assert (link_out[PORT_UP].valid == ahead_valid_q[0]
                         && (!ahead_valid_q[0] || link_out[PORT_UP].vc == ahead_vc_q[0]));
      ahead_down :
      assert (link_out[PORT_DOWN].valid == ahead_valid_q[1]
                           && (!ahead_valid_q[1] || link_out[PORT_DOWN].vc == ahead_vc_q[1]));
    end
  end

  // Bound the chosen packet's stay in the router
  logic start_rsp;

  assign start_rsp = mark_start[NUM_PORTS] || (mark_start[NUM_PORTS-1:0] & start_vc_rsp) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) chosen_rsp_q <= 1'b0;
    else if (start_rsp) chosen_rsp_q <= 1'b1;
  end

  logic enter_any;
  logic [SEQ_W-1:0] enter_any_seq;
  logic leave_any;
  logic [SEQ_W-1:0] leave_any_seq;

  always_comb begin
    enter_any = 1'b0;
    enter_any_seq = '0;
    leave_any = 1'b0;
    leave_any_seq = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (enter[s]) begin
        enter_any = 1'b1;
        enter_any_seq = enter_seq[s];
      end
      if (leave[s]) begin
        leave_any = 1'b1;
        leave_any_seq = leave_seq[s];
      end
    end
  end

  bn_fv_progress #(
      .BOUND(BOUND)
  ) u_progress (
      .clk        (clk),
      .rst_n      (rst_n),
      .check_i    (EAGER_ALL || chosen_rsp_q),
      .enter_i    (enter_any),
      .enter_seq_i(enter_any_seq),
      .leave_i    (leave_any),
      .leave_seq_i(leave_any_seq)
  );

  // Show the ninth flit of a chosen response leaving
  always_comb begin
    if (rst_n) begin
      chosen_ninth_leaves : cover (chosen_rsp_q && leave_any && leave_any_seq == SEQ_W'(8));
    end
  end

endmodule
