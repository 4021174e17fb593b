// Cost network reference model

package bn_cost_model_pkg;
  import bn_pkg::*;
  import bn_route_model_pkg::*;

  // Axis cost of a missing or sleeping neighbor, above every real value
  localparam int unsigned COST_WORSE = 256;

  // Manhattan distance
  function automatic int unsigned hop_count(input node_t from_node, input node_t to_node);
    int dx;
    int dy;
    int dz;
    dx = int'(from_node.x) - int'(to_node.x);
    dy = int'(from_node.y) - int'(to_node.y);
    dz = int'(from_node.z) - int'(to_node.z);
    return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy) + (dz < 0 ? -dz : dz);
  endfunction

  function automatic bit in_mesh(input node_t node, input int unsigned mesh_x,
                                 input int unsigned mesh_y, input int unsigned mesh_z);
    return node.x < mesh_x && node.y < mesh_y && node.z < mesh_z;
  endfunction

  // Neighbor through port, and whether it lies inside the mesh
  function automatic bit has_neighbor(input node_t node, input port_e port,
                                      input int unsigned mesh_x, input int unsigned mesh_y,
                                      input int unsigned mesh_z);
    case (port)
      PORT_EAST:  return node.x + 1 < mesh_x;
      PORT_WEST:  return node.x != 0;
      PORT_NORTH: return node.y + 1 < mesh_y;
      PORT_SOUTH: return node.y != 0;
      PORT_UP:    return node.z + 1 < mesh_z;
      PORT_DOWN:  return node.z != 0;
      default:    return 1'b0;
    endcase
  endfunction

  // Decay one cycle of the routed-flit count c, which is held at the clamp
  function automatic int unsigned decay_step(input int unsigned count, input int unsigned routed,
                                             input int unsigned shift, input int unsigned clamp);
    int unsigned drop;
    int unsigned next;
    drop = count >> shift;
    if (drop == 0 && count != 0) drop = 1;
    next = count + routed - drop;
    return next > clamp ? clamp : next;
  endfunction

  // Count reached by holding routed constant, found by running the recurrence from zero
  function automatic int unsigned steady_count(input int unsigned routed, input int unsigned shift,
                                               input int unsigned clamp);
    int unsigned count;
    int unsigned next;
    count = 0;
    for (int i = 0; i < 100000; i++) begin
      next = decay_step(count, routed, shift, clamp);
      if (next == count) return count;
      count = next;
    end
    return count;
  endfunction

  // One entry: c + 1 + the least neighbor copy over the legal next hops, saturated
  function automatic int unsigned entry_value(input node_t self, input node_t dst,
                                              input route_mode_e mode, input int unsigned c,
                                              input int unsigned least);
    int unsigned value;
    if (self == dst) return 0;
    value = c + 1 + least;
    return value > COST_MAX ? COST_MAX : value;
  endfunction

  // Compare two axis costs as a rank field
  function automatic logic [1:0] rank_field(input int unsigned first, input int unsigned second);
    if (first < second) return 2'b01;
    if (second < first) return 2'b10;
    return 2'b00;
  endfunction

  // Minimal direction on one axis toward dst, PORT_LOCAL when the axis is done
  function automatic port_e axis_port(input node_t self, input node_t dst, input int unsigned axis);
    case (axis)
      0: return dst.x > self.x ? PORT_EAST : (dst.x < self.x ? PORT_WEST : PORT_LOCAL);
      1: return dst.y > self.y ? PORT_NORTH : (dst.y < self.y ? PORT_SOUTH : PORT_LOCAL);
      default: return dst.z > self.z ? PORT_UP : (dst.z < self.z ? PORT_DOWN : PORT_LOCAL);
    endcase
  endfunction

  // Which of two ports the rank prefers: 1 when other strictly beats port
  function automatic bit rank_beats(input rank_t rank, input port_e other, input port_e port);
    int unsigned a;
    int unsigned b;
    logic [1:0] field;
    a = dim_of(other);
    b = dim_of(port);
    if (a == b) return 1'b0;
    if (a == 0 && b == 1) return rank.xy == 2'b01;
    if (a == 1 && b == 0) return rank.xy == 2'b10;
    if (a == 0 && b == 2) return rank.xz == 2'b01;
    if (a == 2 && b == 0) return rank.xz == 2'b10;
    field = rank.yz;
    if (a == 1) return field == 2'b01;
    return field == 2'b10;
  endfunction

  // Cost selection: an admissible port no other admissible port beats, the pick if it is one
  function automatic port_e cost_select(input port_mask_t adm, input port_e pick,
                                        input rank_t rank);
    port_mask_t unbeaten;
    unbeaten = '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (adm[p]) begin
        bit beaten;
        beaten = 1'b0;
        for (int q = 1; q < NUM_PORTS; q++) begin
          if (q != p && adm[q] && rank_beats(rank, port_e'(q), port_e'(p))) beaten = 1'b1;
        end
        if (!beaten) unbeaten[p] = 1'b1;
      end
    end
    if (adm == port_bit(PORT_LOCAL)) return PORT_LOCAL;
    if (unbeaten[pick]) return pick;
    for (int p = 1; p < NUM_PORTS; p++) if (unbeaten[p]) return port_e'(p);
    return pick;
  endfunction

  // One router's cost table as its neighbors see it
  class bn_cost_table;
    node_t       self;
    route_mode_e mode;
    int unsigned mesh_x;
    int unsigned mesh_y;
    int unsigned mesh_z;
    int unsigned shift;
    int unsigned clamp;
    int unsigned hyst;
    int unsigned count;
    int unsigned copy   [NUM_PORTS][NUM_NODES];
    port_mask_t  asleep;

    function new(input node_t self, input route_mode_e mode, input int unsigned mesh_x = 4,
                 input int unsigned mesh_y = 4, input int unsigned mesh_z = 4);
      this.self   = self;
      this.mode   = mode;
      this.mesh_x = mesh_x;
      this.mesh_y = mesh_y;
      this.mesh_z = mesh_z;
      this.shift  = 4;
      this.clamp  = 16;
      this.hyst   = 1;
      reset();
    endfunction

    // Start every copy at the neighbor's hop count, as after reset or wake
    function void reset();
      count  = 0;
      asleep = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int d = 0; d < NUM_NODES; d++) begin
          if (p != PORT_LOCAL && has_neighbor(self, port_e'(p), mesh_x, mesh_y, mesh_z)) begin
            copy[p][d] = hop_count(node_step(self, port_e'(p)), node_t'(d));
          end else begin
            copy[p][d] = COST_NONE;
          end
        end
      end
    endfunction

    function bit is_destination(input int unsigned dst);
      return in_mesh(node_t'(dst), mesh_x, mesh_y, mesh_z);
    endfunction

    function void neighbor_entry(input port_e port, input int unsigned dst,
                                 input int unsigned value);
      copy[port][dst] = value;
    endfunction

    function void routed(input int unsigned flits);
      count = decay_step(count, flits, shift, clamp);
    endfunction

    function int unsigned c();
      return count;
    endfunction

    // Least copy over the legal next hops for a packet entering from Local
    function int unsigned least_copy(input int unsigned dst);
      port_mask_t  adm;
      int unsigned least;
      adm   = model_adm(self, node_t'(dst), PORT_LOCAL, mode);
      least = COST_WORSE;
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (adm[p] && copy[p][dst] < least) least = copy[p][dst];
      end
      return least;
    endfunction

    // Settled value of one entry with cost c_now
    function int unsigned value_with(input int unsigned dst, input int unsigned c_now);
      return entry_value(self, node_t'(dst), mode, c_now, least_copy(dst));
    endfunction

    function int unsigned value(input int unsigned dst);
      return value_with(dst, c());
    endfunction

    // An entry is sent once it has moved by the threshold; a zero threshold acts as one
    function bit moved_enough(input int unsigned last_sent, input int unsigned now);
      int unsigned step;
      step = last_sent > now ? last_sent - now : now - last_sent;
      return step >= (hyst == 0 ? 1 : hyst);
    endfunction

    function int unsigned axis_cost(input int unsigned dst, input int unsigned axis);
      port_e port;
      port = axis_port(self, node_t'(dst), axis);
      if (port == PORT_LOCAL || asleep[port]) return COST_WORSE;
      return copy[port][dst];
    endfunction

    function rank_t rank(input int unsigned dst);
      rank_t result;
      result.xy = rank_field(axis_cost(dst, 0), axis_cost(dst, 1));
      result.xz = rank_field(axis_cost(dst, 0), axis_cost(dst, 2));
      result.yz = rank_field(axis_cost(dst, 1), axis_cost(dst, 2));
      return result;
    endfunction
  endclass

  // Settled tables of a whole mesh for a given c per router
  class bn_cost_mesh;
    route_mode_e mode;
    int unsigned mesh_x;
    int unsigned mesh_y;
    int unsigned mesh_z;
    int unsigned c      [NUM_NODES];
    int unsigned settled[NUM_NODES] [NUM_NODES];

    function new(input route_mode_e mode, input int unsigned mesh_x = 4,
                 input int unsigned mesh_y = 4, input int unsigned mesh_z = 4);
      this.mode   = mode;
      this.mesh_x = mesh_x;
      this.mesh_y = mesh_y;
      this.mesh_z = mesh_z;
      foreach (c[n]) c[n] = 0;
    endfunction

    function bit member(input int unsigned node);
      return in_mesh(node_t'(node), mesh_x, mesh_y, mesh_z);
    endfunction

    function int unsigned diameter();
      return (mesh_x - 1) + (mesh_y - 1) + (mesh_z - 1);
    endfunction

    // Fixed point of the Bellman equation, nodes taken in order of distance to each destination
    function void settle();
      for (int d = 0; d < NUM_NODES; d++) begin
        if (!member(d)) continue;
        for (int distance = 0; distance <= int'(diameter()); distance++) begin
          for (int n = 0; n < NUM_NODES; n++) begin
            port_mask_t  adm;
            int unsigned least;
            if (!member(n) || hop_count(node_t'(n), node_t'(d)) != distance) continue;
            if (n == d) begin
              settled[n][d] = 0;
              continue;
            end
            adm   = model_adm(node_t'(n), node_t'(d), PORT_LOCAL, mode);
            least = COST_WORSE;
            for (int p = 1; p < NUM_PORTS; p++) begin
              if (adm[p]) begin
                int unsigned next;
                next = node_step(node_t'(n), port_e'(p));
                if (settled[next][d] < least) least = settled[next][d];
              end
            end
            settled[n][d] = entry_value(node_t'(n), node_t'(d), mode, c[n], least);
          end
        end
      end
    endfunction

    // Shortest legal path length by breadth-first search over (node, input port) states
    function int unsigned legal_hops(input int unsigned from_node, input int unsigned to_node);
      int unsigned depth[NUM_NODES][NUM_PORTS];
      int unsigned queue[$];
      if (from_node == to_node) return 0;
      foreach (depth[n, p]) depth[n][p] = '1;
      depth[from_node][PORT_LOCAL] = 0;
      queue.push_back(from_node * NUM_PORTS + PORT_LOCAL);
      while (queue.size() > 0) begin
        int unsigned state;
        node_t       node;
        port_e       in_port;
        state   = queue.pop_front();
        node    = node_t'(state / NUM_PORTS);
        in_port = port_e'(state % NUM_PORTS);
        for (int p = 1; p < NUM_PORTS; p++) begin
          node_t next;
          port_e next_in;
          if (!has_neighbor(node, port_e'(p), mesh_x, mesh_y, mesh_z)) continue;
          if (!legal_turn(node, in_port, port_e'(p), mode)) continue;
          next    = node_step(node, port_e'(p));
          next_in = port_opposite(port_e'(p));
          if (next == node_t'(to_node)) return depth[node][in_port] + 1;
          if (depth[next][next_in] != '1) continue;
          depth[next][next_in] = depth[node][in_port] + 1;
          queue.push_back(int'(next) * NUM_PORTS + next_in);
        end
      end
      return COST_WORSE;
    endfunction
  endclass

endpackage
