// Routing reference model

package bn_route_model_pkg;
  import bn_pkg::*;

  // Fixed pick priority, highest first
  localparam port_e PICK_ORDER[NUM_PORTS] = '{
      PORT_EAST,
      PORT_WEST,
      PORT_NORTH,
      PORT_SOUTH,
      PORT_UP,
      PORT_DOWN,
      PORT_LOCAL
  };

  // Port and mask helpers
  function automatic port_mask_t port_bit(input port_e port);
    return port_mask_t'(1) << port;
  endfunction

  function automatic bit is_in_plane(input port_e dir);
    return dir inside {PORT_EAST, PORT_WEST, PORT_NORTH, PORT_SOUTH};
  endfunction

  function automatic bit is_vertical(input port_e dir);
    return dir inside {PORT_UP, PORT_DOWN};
  endfunction

  function automatic int unsigned dim_of(input port_e dir);
    case (dir)
      PORT_EAST, PORT_WEST:   return 0;
      PORT_NORTH, PORT_SOUTH: return 1;
      default:                return 2;
    endcase
  endfunction

  function automatic string port_name(input port_e port);
    case (port)
      PORT_LOCAL: return "L";
      PORT_EAST:  return "E";
      PORT_WEST:  return "W";
      PORT_NORTH: return "N";
      PORT_SOUTH: return "S";
      PORT_UP:    return "U";
      PORT_DOWN:  return "D";
      default:    return "?";
    endcase
  endfunction

  function automatic string mask_name(input port_mask_t mask);
    string text;
    text = "{";
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (mask[p]) text = {text, port_name(port_e'(p))};
    end
    return {text, "}"};
  endfunction

  function automatic string node_name(input node_t node);
    return $sformatf("(%0d,%0d,%0d)", node.x, node.y, node.z);
  endfunction

  function automatic string mode_name(input route_mode_e mode);
    case (mode)
      MODE_BALANCED: return "balanced";
      MODE_CONV:     return "conventional";
      MODE_XYZ:      return "xyz";
      default:       return "undefined";
    endcase
  endfunction

  // Minimal directions from node toward dst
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

  // Turn legality at node for a packet that entered through in_port and leaves through out_port.
  // Turns are named by travel direction, which is the opposite of the input port.
  function automatic bit legal_turn(input node_t node, input port_e in_port, input port_e out_port,
                                    input route_mode_e mode);
    port_e travel_in;
    port_e travel_out;
    bit    odd_col;
    bit    odd_row;
    bit    odd_plane;
    bit    column_rules;
    bit    row_rules;

    // Check injection, ejection and straight travel
    if (out_port == PORT_LOCAL || in_port == PORT_LOCAL) return 1'b1;
    travel_in  = port_opposite(in_port);
    travel_out = out_port;
    if (travel_in == travel_out) return 1'b1;
    if (travel_out == port_opposite(travel_in)) return 1'b0;

    // Apply dimension order
    if (mode == MODE_XYZ) return dim_of(travel_out) > dim_of(travel_in);
    if (mode != MODE_BALANCED && mode != MODE_CONV) return 1'b0;

    odd_col   = node.x[0];
    odd_row   = node.y[0];
    odd_plane = node.z[0];

    // Apply rule 3 in every plane
    if (odd_plane && is_in_plane(travel_in) && travel_out == PORT_DOWN) return 1'b0;
    if (!odd_plane && travel_in == PORT_UP && is_in_plane(travel_out)) return 1'b0;

    // Pick the in-plane rule set
    column_rules = (mode == MODE_CONV) || odd_plane;
    row_rules    = (mode == MODE_BALANCED) && !odd_plane;

    // Apply rules 1 and 2
    if (column_rules) begin
      if (odd_col && travel_in inside {PORT_NORTH, PORT_SOUTH} && travel_out == PORT_WEST)
        return 1'b0;
      if (!odd_col && travel_in == PORT_EAST && travel_out inside {PORT_NORTH, PORT_SOUTH})
        return 1'b0;
    end

    // Apply rules 4 and 5
    if (row_rules) begin
      if (odd_row && travel_in inside {PORT_WEST, PORT_EAST} && travel_out == PORT_NORTH)
        return 1'b0;
      if (!odd_row && travel_in == PORT_SOUTH && travel_out inside {PORT_WEST, PORT_EAST})
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Reachability per mode, destination, node and input port (1 dead end, 2 reaches it). Keep it in a
  // class, because Verilator inlines every function that touches a package variable, and the tile's
  // hierarchical build never finishes inlining the search into each bound route checker.
  class reach_table;
    static byte unsigned memo[4][NUM_NODES][NUM_NODES][NUM_PORTS];
    static bit filled[4][NUM_NODES];

    // Fill one destination, nearest nodes first, so every step reads a finished entry
    static function void fill(input node_t dst, input route_mode_e mode);
      node_t      node;
      node_t      next;
      port_mask_t minimal;
      bit         found;
      int         hops;

      for (int distance = 1; distance <= 3 * ((1 << COORD_W) - 1); distance++) begin
        for (int n = 0; n < NUM_NODES; n++) begin
          node = node_t'(n);
          hops = (node.x > dst.x ? node.x - dst.x : dst.x - node.x)
               + (node.y > dst.y ? node.y - dst.y : dst.y - node.y)
               + (node.z > dst.z ? node.z - dst.z : dst.z - node.z);
          if (hops != distance) continue;
          minimal = minimal_mask(node, dst);

          // Try every minimal direction whose turn is legal here
          for (int in_port = 0; in_port < NUM_PORTS; in_port++) begin
            found = 1'b0;
            for (int p = 1; p < NUM_PORTS; p++) begin
              if (minimal[p] && legal_turn(node, port_e'(in_port), port_e'(p), mode)) begin
                next = node_step(node, port_e'(p));
                if (next == dst || memo[mode][dst][next][port_opposite(port_e'(p))] == 2) begin
                  found = 1'b1;
                end
              end
            end
            memo[mode][dst][node][in_port] = found ? 8'd2 : 8'd1;
          end
        end
      end
      filled[mode][dst] = 1'b1;
    endfunction

    static function bit reaches(input node_t node, input port_e in_port, input node_t dst,
                                input route_mode_e mode);
      if (!filled[mode][dst]) fill(dst, mode);
      return memo[mode][dst][node][in_port] == 2;
    endfunction
  endclass

  // Legal minimal path from (node, in_port) to dst
  function automatic bit can_reach(input node_t node, input port_e in_port, input node_t dst,
                                   input route_mode_e mode);
    if (node == dst) return 1'b1;
    return reach_table::reaches(node, in_port, dst, mode);
  endfunction

  // Maximal admissible set
  function automatic port_mask_t model_adm(input node_t node, input node_t dst,
                                           input port_e in_port, input route_mode_e mode);
    port_mask_t minimal;
    port_mask_t adm;

    if (node == dst) return port_bit(PORT_LOCAL);
    minimal = minimal_mask(node, dst);
    adm     = '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (minimal[p] && legal_turn(node, in_port, port_e'(p), mode)) begin
        if (can_reach(node_step(node, port_e'(p)), port_opposite(port_e'(p)), dst, mode)) begin
          adm |= port_bit(port_e'(p));
        end
      end
    end
    return adm;
  endfunction

  // First member of a set in priority order; PORT_LOCAL for an empty set
  function automatic port_e model_pick(input port_mask_t adm);
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (adm[PICK_ORDER[i]]) return PICK_ORDER[i];
    end
    return PORT_LOCAL;
  endfunction

  // Route fields for a router entered through in_port
  function automatic void model_route(input node_t node, input node_t dst, input port_e in_port,
                                      input route_mode_e mode, output port_mask_t adm,
                                      output port_e pick);
    adm  = model_adm(node, dst, in_port, mode);
    pick = model_pick(adm);
  endfunction

  // Route fields the NI writes into a head flit it injects
  function automatic void model_first_hop(input node_t node, input node_t dst,
                                          input route_mode_e mode, output port_mask_t adm,
                                          output port_e pick);
    model_route(node, dst, PORT_LOCAL, mode, adm, pick);
  endfunction

  // Next-hop route fields travel_out leaving node through out_port
  function automatic void model_next_hop(input node_t node, input port_e out_port, input node_t dst,
                                         input route_mode_e mode, output node_t next_node,
                                         output port_e next_in_port, output port_mask_t next_adm,
                                         output port_e next_pick);
    next_node    = node_step(node, out_port);
    next_in_port = port_opposite(out_port);
    model_route(next_node, dst, next_in_port, mode, next_adm, next_pick);
  endfunction

endpackage
