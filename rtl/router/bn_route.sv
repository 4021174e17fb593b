// Route computation

module bn_route
  import bn_pkg::*;
(
    input  node_t       node,
    input  node_t       dst,
    input  port_e       in_port,
    input  route_mode_e mode,
    output port_mask_t  adm,
    output port_e       pick
);

  // Minimal directions
  logic need_east;
  logic need_west;
  logic need_north;
  logic need_south;
  logic need_up;
  logic need_down;
  logic at_dst;
  logic plane_done;

  assign need_east  = dst.x > node.x;
  assign need_west  = dst.x < node.x;
  assign need_north = dst.y > node.y;
  assign need_south = dst.y < node.y;
  assign need_up    = dst.z > node.z;
  assign need_down  = dst.z < node.z;
  assign plane_done = (dst.x == node.x) && (dst.y == node.y);
  assign at_dst     = plane_done && (dst.z == node.z);

  // Remaining distances
  coord_t dist_east;
  coord_t dist_south;
  coord_t dist_up;

  assign dist_east  = dst.x - node.x;
  assign dist_south = node.y - dst.y;
  assign dist_up    = dst.z - node.z;

  // Travel direction on arrival
  logic travel_east;
  logic travel_west;
  logic travel_north;
  logic travel_south;
  logic travel_up;
  logic travel_down;

  assign travel_east  = in_port == PORT_WEST;
  assign travel_west  = in_port == PORT_EAST;
  assign travel_north = in_port == PORT_SOUTH;
  assign travel_south = in_port == PORT_NORTH;
  assign travel_up    = in_port == PORT_DOWN;
  assign travel_down  = in_port == PORT_UP;

  // Coordinate parities
  logic odd_column;
  logic odd_row;
  logic odd_plane;

  assign odd_column = node.x[0];
  assign odd_row    = node.y[0];
  assign odd_plane  = node.z[0];

  // Pick the plane's rule set
  logic row_rules;

  assign row_rules = (mode == MODE_BALANCED) && !odd_plane;

  // An odd plane lies in (z, dst.z]; an upward packet can finish its in-plane travel there
  logic odd_plane_above;

  assign odd_plane_above = need_up && (dst.z[0] || (dist_up > coord_t'(1)));

  // Decide whether this plane may still carry in-plane hops
  // Rule 3 bars Up to in-plane in an even plane, and a downward packet that moves in an odd
  // plane could never leave it, since in-plane to Down is barred there.
  logic plane_open;
  logic plane_final;

  assign plane_open  = !(travel_up && !odd_plane) && !(need_down && odd_plane);

  // The in-plane remainder must be finished here when the destination plane is this one, or
  // when it is the even plane just above, because a packet climbing into an even plane cannot
  // turn. Elsewhere the packet can always leave the plane at once, so any legal turn will do.
  assign plane_final = (!need_up && !need_down) || (need_up && !odd_plane_above);

  // Column rules 1 and 2
  // An eastbound packet can turn North or South only in an odd column or where it has not
  // travelled East, and a westbound one can leave a column only where that column is even.
  logic col_turn_ns;
  logic col_turn_west;
  logic col_exit_east;
  logic col_exit_ns;

  assign col_turn_ns   = !(travel_east && !odd_column);
  assign col_turn_west = !((travel_north || travel_south) && odd_column);
  assign col_exit_east = (dst.y == node.y) || dst.x[0] || (dist_east > coord_t'(1));
  assign col_exit_ns   = !need_west || !odd_column;

  // Row rules 4 and 5
  // A southbound packet can turn East or West only in an odd row or where it has not
  // travelled South, and a northbound one can leave a row only where that row is even.
  logic row_turn_ew;
  logic row_turn_north;
  logic row_exit_south;
  logic row_exit_ew;

  assign row_turn_ew    = !(travel_south && !odd_row);
  assign row_turn_north = !((travel_east || travel_west) && odd_row);
  assign row_exit_south = (dst.x == node.x) || dst.y[0] || (dist_south > coord_t'(1));
  assign row_exit_ew    = !need_north || !odd_row;

  // Select legal turns and live next hops
  logic turn_east;
  logic turn_west;
  logic turn_north;
  logic turn_south;
  logic exit_east;
  logic exit_west;
  logic exit_north;
  logic exit_south;

  always_comb begin
    if (row_rules) begin
      turn_east  = row_turn_ew;
      turn_west  = row_turn_ew;
      turn_north = row_turn_north;
      turn_south = 1'b1;
      exit_east  = row_exit_ew;
      exit_west  = row_exit_ew;
      exit_north = 1'b1;
      exit_south = row_exit_south;
    end else begin
      turn_east  = 1'b1;
      turn_west  = col_turn_west;
      turn_north = col_turn_ns;
      turn_south = col_turn_ns;
      exit_east  = col_exit_east;
      exit_west  = 1'b1;
      exit_north = col_exit_ns;
      exit_south = col_exit_ns;
    end
  end

  // Form the adaptive set
  port_mask_t adaptive;

  always_comb begin
    adaptive = '0;
    adaptive[PORT_LOCAL] = at_dst;
    adaptive[PORT_EAST] = need_east && plane_open && turn_east && (!plane_final || exit_east);
    adaptive[PORT_WEST] = need_west && plane_open && turn_west && (!plane_final || exit_west);
    adaptive[PORT_NORTH] = need_north && plane_open && turn_north && (!plane_final || exit_north);
    adaptive[PORT_SOUTH] = need_south && plane_open && turn_south && (!plane_final || exit_south);
    adaptive[PORT_UP] = need_up && (plane_done || odd_plane_above);
    adaptive[PORT_DOWN] = need_down && ((in_port == PORT_LOCAL) || travel_down || !odd_plane);
  end

  // Form the dimension-order set
  port_mask_t ordered;

  always_comb begin
    ordered = '0;
    if (need_east) begin
      ordered[PORT_EAST] = 1'b1;
    end else if (need_west) begin
      ordered[PORT_WEST] = 1'b1;
    end else if (need_north) begin
      ordered[PORT_NORTH] = 1'b1;
    end else if (need_south) begin
      ordered[PORT_SOUTH] = 1'b1;
    end else if (need_up) begin
      ordered[PORT_UP] = 1'b1;
    end else if (need_down) begin
      ordered[PORT_DOWN] = 1'b1;
    end else begin
      ordered[PORT_LOCAL] = 1'b1;
    end
  end

  assign adm = (mode == MODE_XYZ) ? ordered : adaptive;

  // Pick the lowest-numbered admissible port
  always_comb begin
    if (adm[PORT_LOCAL]) begin
      pick = PORT_LOCAL;
    end else if (adm[PORT_EAST]) begin
      pick = PORT_EAST;
    end else if (adm[PORT_WEST]) begin
      pick = PORT_WEST;
    end else if (adm[PORT_NORTH]) begin
      pick = PORT_NORTH;
    end else if (adm[PORT_SOUTH]) begin
      pick = PORT_SOUTH;
    end else if (adm[PORT_UP]) begin
      pick = PORT_UP;
    end else begin
      pick = PORT_DOWN;
    end
  end

endmodule
