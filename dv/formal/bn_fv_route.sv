// Formal harness around the route function

module bn_fv_route
  import bn_pkg::*;
();

  // Draw the node, input port, destination and mode once
  logic [63:0] free;

  bn_fv_anyconst u_free (.value(free));

  node_t       node;
  node_t       dst;
  port_e       in_port;
  route_mode_e mode;

  assign node    = node_t'(free[5:0]);
  assign dst     = node_t'(free[11:6]);
  assign in_port = port_e'(free[14:12]);
  assign mode    = route_mode_e'(free[16:15]);

  port_mask_t adm;
  port_e      pick;

  bn_route u_route (
      .node   (node),
      .dst    (dst),
      .in_port(in_port),
      .mode   (mode),
      .adm    (adm),
      .pick   (pick)
  );

  // Minimal step toward the destination
  function automatic logic minimal(input node_t at, input node_t to, input int unsigned port);
    case (port)
      PORT_LOCAL: return at == to;
      PORT_EAST:  return to.x > at.x;
      PORT_WEST:  return to.x < at.x;
      PORT_NORTH: return to.y > at.y;
      PORT_SOUTH: return to.y < at.y;
      PORT_UP:    return to.z > at.z;
      PORT_DOWN:  return to.z < at.z;
      default:    return 1'b0;
    endcase
  endfunction

  function automatic logic in_plane(input int unsigned port);
    return (port == PORT_EAST) || (port == PORT_WEST) || (port == PORT_NORTH)
        || (port == PORT_SOUTH);
  endfunction

  // Turn rules of the Interface Specification, section Routing, as input port to output port
  function automatic logic column_rules(input node_t at, input int unsigned in,
                                        input int unsigned out);
    if (at.x[0]) begin
      return !(((in == PORT_SOUTH) || (in == PORT_NORTH)) && (out == PORT_WEST));
    end
    return !((in == PORT_WEST) && ((out == PORT_NORTH) || (out == PORT_SOUTH)));
  endfunction

  function automatic logic row_rules(input node_t at, input int unsigned in,
                                     input int unsigned out);
    if (at.y[0]) begin
      return !(((in == PORT_EAST) || (in == PORT_WEST)) && (out == PORT_NORTH));
    end
    return !((in == PORT_NORTH) && ((out == PORT_WEST) || (out == PORT_EAST)));
  endfunction

  function automatic logic vertical_rule(input node_t at, input int unsigned in,
                                         input int unsigned out);
    if (at.z[0]) begin
      return !(in_plane(in) && (out == PORT_DOWN));
    end
    return !((in == PORT_DOWN) && in_plane(out));
  endfunction

  function automatic logic legal(input node_t at, input int unsigned in, input int unsigned out,
                                 input route_mode_e route_mode);
    logic plane_rules;
    if ((route_mode == MODE_BALANCED) && !at.z[0]) begin
      plane_rules = row_rules(at, in, out);
    end else begin
      plane_rules = column_rules(at, in, out);
    end
    return plane_rules && vertical_rule(at, in, out);
  endfunction

  // Dimension order: x, then y, then z
  function automatic port_mask_t dimension_order(input node_t at, input node_t to);
    port_mask_t mask;
    mask = '0;
    if (to.x > at.x) mask[PORT_EAST] = 1'b1;
    else if (to.x < at.x) mask[PORT_WEST] = 1'b1;
    else if (to.y > at.y) mask[PORT_NORTH] = 1'b1;
    else if (to.y < at.y) mask[PORT_SOUTH] = 1'b1;
    else if (to.z > at.z) mask[PORT_UP] = 1'b1;
    else if (to.z < at.z) mask[PORT_DOWN] = 1'b1;
    else mask[PORT_LOCAL] = 1'b1;
    return mask;
  endfunction

  // Find every arrival from which a minimal legal path reaches dst
  // A minimal path to dst has at most 9 hops in the 4x4x4 mesh, so ten rounds of relaxation
  // reach the fixed point.
  localparam int unsigned ROUNDS = 10;

  logic [ROUNDS-1:0][NUM_NODES-1:0][NUM_PORTS-1:0] reach;
  logic [NUM_NODES-1:0][NUM_PORTS-1:0] live;

  // Tabulate the turns once per coordinate parity, the only part of a node that the rules read
  logic [7:0][NUM_PORTS-1:0][NUM_PORTS-1:0] turn_ok;

  for (genvar c = 0; c < 8; c++) begin : g_parity
    localparam node_t SAMPLE = node_t'((((c >> 2) & 1) << 4) | (((c >> 1) & 1) << 2) | (c & 1));

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_out
        assign turn_ok[c][i][p] = legal(SAMPLE, i, p, mode);
      end
    end
  end

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_node
    localparam node_t AT = node_t'(n);
    localparam int unsigned PARITY = {AT.z[0], AT.y[0], AT.x[0]};

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
      assign reach[0][n][i] = AT == dst;
    end

    for (genvar r = 1; r < ROUNDS; r++) begin : g_round
      logic [NUM_PORTS-1:0] onward;

      // Minimal steps whose next router was live in the round before
      assign onward[PORT_LOCAL] = 1'b0;
      for (genvar p = PORT_EAST; p <= PORT_DOWN; p++) begin : g_step
        localparam node_t NEXT = node_step(AT, port_e'(p));
        localparam port_e BACK = port_opposite(port_e'(p));

        assign onward[p] = minimal(AT, dst, p) && reach[r-1][NEXT][BACK];
      end

      for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
        assign reach[r][n][i] = (AT == dst) || ((onward & turn_ok[PARITY][i]) != '0);
      end
    end
  end

  assign live = reach[ROUNDS-1];

  // Model admissible set: minimal, legal and with a live next router
  port_mask_t expected;

  always_comb begin
    expected = '0;
    if (node == dst) begin
      expected[PORT_LOCAL] = 1'b1;
    end else if (mode == MODE_XYZ) begin
      expected = dimension_order(node, dst);
    end else begin
      for (int p = PORT_EAST; p <= PORT_DOWN; p++) begin
        expected[p] = minimal(node, dst, p) && legal(node, in_port, p, mode) &&
            live[node_step(node, port_e'(p))][port_opposite(port_e'(p))];
      end
    end
  end

  // Arrivals that routing can produce
  // A packet enters from Local, or over a minimal hop into a router that still has a minimal
  // legal path. The model set admits only such hops, so by induction on the distance every
  // packet stays in this domain.
  node_t previous;
  logic  in_mesh;
  logic  minimal_hop;
  logic  arrival;

  always_comb begin
    previous = node_step(node, in_port);
    case (in_port)
      PORT_EAST:  in_mesh = node.x != 2'd3;
      PORT_WEST:  in_mesh = node.x != 2'd0;
      PORT_NORTH: in_mesh = node.y != 2'd3;
      PORT_SOUTH: in_mesh = node.y != 2'd0;
      PORT_UP:    in_mesh = node.z != 2'd3;
      PORT_DOWN:  in_mesh = node.z != 2'd0;
      default:    in_mesh = 1'b0;
    endcase
    minimal_hop = in_mesh && minimal(previous, dst, port_opposite(in_port));
  end

  assign arrival = (in_port == PORT_LOCAL)
      || (minimal_hop && ((mode == MODE_XYZ) || live[node][in_port]));

  // Check every output
  logic [NUM_PORTS-1:0] member_minimal;
  logic [NUM_PORTS-1:0] member_legal;
  logic                 pick_lowest;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      member_minimal[p] = !adm[p] || minimal(node, dst, p);
      member_legal[p] = !adm[p] || (mode == MODE_XYZ) || (p == PORT_LOCAL) ||
          legal(node, in_port, p, mode);
    end
    pick_lowest = adm[pick] && ((adm & ((port_mask_t'(1) << pick) - 1'b1)) == '0);
  end

  always_comb begin
    assume (in_port != port_e'(3'd7));
    assume (mode != route_mode_e'(2'd3));

    route_minimal : assert (&member_minimal);
    route_legal : assert (&member_legal);
    route_pick : assert ((adm == '0) || pick_lowest);
    route_xyz : assert ((mode != MODE_XYZ) || (adm == dimension_order(node, dst)));
    route_injection_live : assert ((mode == MODE_XYZ) || live[node][PORT_LOCAL]);
    route_nonempty : assert (!arrival || (adm != '0));
    route_exact : assert (!arrival || (adm == expected));
  end

endmodule
