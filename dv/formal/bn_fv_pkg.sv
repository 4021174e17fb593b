// Formal harness routing and tagging

package bn_fv_pkg;
  import bn_pkg::*;

  // Payload bits that carry the chosen packet's mark and flit number
  localparam int unsigned MARK_BIT = 25;
  localparam int unsigned SEQ_LSB = 26;
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned WATCH_W = SEQ_LSB + SEQ_W;

  // Longest packet: a head and MAX_BEATS data flits
  localparam int unsigned MAX_FLITS = MAX_BEATS + 1;

  function automatic port_mask_t port_bit(input port_e port);
    return port_mask_t'(1) << port;
  endfunction

  function automatic bit in_plane(input port_e port);
    return port inside {PORT_EAST, PORT_WEST, PORT_NORTH, PORT_SOUTH};
  endfunction

  function automatic int unsigned axis_of(input port_e port);
    case (port)
      PORT_EAST, PORT_WEST:   return 0;
      PORT_NORTH, PORT_SOUTH: return 1;
      default:                return 2;
    endcase
  endfunction

  function automatic port_mask_t minimal_mask(input node_t node, input node_t dst);
    port_mask_t mask;
    mask = '0;
    if (dst.x > node.x) mask |= port_bit(PORT_EAST);
    if (dst.x < node.x) mask |= port_bit(PORT_WEST);
    if (dst.y > node.y) mask |= port_bit(PORT_NORTH);
    if (dst.y < node.y) mask |= port_bit(PORT_SOUTH);
    if (dst.z > node.z) mask |= port_bit(PORT_UP);
    if (dst.z < node.z) mask |= port_bit(PORT_DOWN);
    return mask;
  endfunction

  // Turn rules of the routing modes, by travel direction in and out
  function automatic bit turn_legal(input node_t node, input port_e in_port, input port_e out_port,
                                    input route_mode_e mode);
    port_e travel;
    bit column_rules;
    bit row_rules;

    if (in_port == PORT_LOCAL || out_port == PORT_LOCAL) return 1'b1;
    travel = port_opposite(in_port);
    if (travel == out_port) return 1'b1;
    if (out_port == in_port) return 1'b0;
    if (mode == MODE_XYZ) return axis_of(out_port) > axis_of(travel);

    // Rule 3
    if (node.z[0] && in_plane(travel) && out_port == PORT_DOWN) return 1'b0;
    if (!node.z[0] && travel == PORT_UP && in_plane(out_port)) return 1'b0;

    column_rules = (mode == MODE_CONV) || node.z[0];
    row_rules = (mode == MODE_BALANCED) && !node.z[0];

    // Rules 1 and 2
    if (column_rules && node.x[0] && travel inside {PORT_NORTH, PORT_SOUTH}
        && out_port == PORT_WEST)
      return 1'b0;
    if (column_rules && !node.x[0] && travel == PORT_EAST
        && out_port inside {PORT_NORTH, PORT_SOUTH})
      return 1'b0;

    // Rules 4 and 5
    if (row_rules && node.y[0] && travel inside {PORT_EAST, PORT_WEST} && out_port == PORT_NORTH)
      return 1'b0;
    if (row_rules && !node.y[0] && travel == PORT_SOUTH && out_port inside {PORT_EAST, PORT_WEST})
      return 1'b0;
    return 1'b1;
  endfunction

  // Legal minimal path within one, two and three hops (enough for a 2x2x2 mesh)
  function automatic bit reach_one(input node_t node, input port_e in_port, input node_t dst,
                                   input route_mode_e mode);
    port_mask_t minimal;
    bit found;
    if (node == dst) return 1'b1;
    minimal = minimal_mask(node, dst);
    found   = 1'b0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (minimal[p] && turn_legal(
              node, in_port, port_e'(p), mode
          ) && node_step(
              node, port_e'(p)
          ) == dst)
        found = 1'b1;
    end
    return found;
  endfunction

  function automatic bit reach_two(input node_t node, input port_e in_port, input node_t dst,
                                   input route_mode_e mode);
    port_mask_t minimal;
    bit found;
    if (node == dst) return 1'b1;
    minimal = minimal_mask(node, dst);
    found   = 1'b0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (minimal[p] && turn_legal(
              node, in_port, port_e'(p), mode
          ) && reach_one(
              node_step(node, port_e'(p)), port_opposite(port_e'(p)), dst, mode
          ))
        found = 1'b1;
    end
    return found;
  endfunction

  // Admissible set by the specification's definition, for routes of up to three hops
  function automatic port_mask_t admissible(input node_t node, input port_e in_port,
                                            input node_t dst, input route_mode_e mode);
    port_mask_t minimal;
    port_mask_t adm;
    if (node == dst) return port_bit(PORT_LOCAL);
    minimal = minimal_mask(node, dst);
    adm = '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (minimal[p] && turn_legal(
              node, in_port, port_e'(p), mode
          ) && reach_two(
              node_step(node, port_e'(p)), port_opposite(port_e'(p)), dst, mode
          ))
        adm |= port_bit(port_e'(p));
    end
    return adm;
  endfunction

  function automatic port_e lowest_port(input port_mask_t mask);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (mask[p]) return port_e'(p);
    end
    return PORT_LOCAL;
  endfunction

endpackage
