// Cost-to-go table

module bn_cost
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  node_t                       node_i,
    input  route_mode_e                 mode_i,
    input  logic        [          3:0] decay_shift_i,
    input  logic        [          7:0] clamp_i,
    input  logic        [          7:0] hyst_i,
    input  logic        [ ROUTED_W-1:0] routed_i,
    input  port_mask_t                  link_up_i,
    input  port_mask_t                  asleep_i,
    input  cost_msg_t   [NUM_PORTS-1:0] cost_i,
    output cost_msg_t                   cost_o,
    output rank_t       [NUM_NODES-1:0] rank_o,
    output port_mask_t                  asleep_o,
    output logic                        idle_o
);

  localparam int unsigned LINKS = NUM_PORTS - 1;
  localparam int unsigned AXES = 3;

  typedef logic [COST_W-1:0] cost_t;
  typedef logic [NUM_NODES-1:0] entry_mask_t;

  // Link l faces port l + 1
  function automatic port_e link_port(input int unsigned link);
    return port_e'(link + 1);
  endfunction

  function automatic int unsigned axis_size(input int unsigned axis);
    case (axis)
      0:       return MESH_X;
      1:       return MESH_Y;
      default: return MESH_Z;
    endcase
  endfunction

  function automatic bit in_mesh(input node_t node);
    return (int'(node.x) < MESH_X) && (int'(node.y) < MESH_Y) && (int'(node.z) < MESH_Z);
  endfunction

  function automatic entry_mask_t mesh_mask();
    entry_mask_t mask;
    for (int d = 0; d < NUM_NODES; d++) mask[d] = in_mesh(node_t'(d));
    return mask;
  endfunction

  localparam entry_mask_t IN_MESH = mesh_mask();

  // Is port a minimal direction from node toward dst
  function automatic logic toward(input node_t node, input node_t dst, input port_e port);
    int unsigned axis;
    axis = (int'(port) - 1) / 2;
    if (port[0]) return axis_coord(dst, axis) > axis_coord(node, axis);
    return axis_coord(dst, axis) < axis_coord(node, axis);
  endfunction

  // Does the neighbor behind port lie inside the mesh
  function automatic logic neighbor_exists(input node_t node, input port_e port);
    int unsigned axis;
    axis = (int'(port) - 1) / 2;
    if (port[0]) return int'(axis_coord(node, axis)) < axis_size(axis) - 1;
    return axis_coord(node, axis) != '0;
  endfunction

  // Pairwise rank field: 2'b01 first cheaper, 2'b10 second cheaper
  function automatic logic [1:0] order(input cost_t first, input cost_t second);
    if (first < second) return 2'b01;
    if (second < first) return 2'b10;
    return 2'b00;
  endfunction

  // Tables
  cost_t                   v_q         [NUM_NODES];
  cost_t                   sent_q      [NUM_NODES];
  cost_t                   copy_q      [    LINKS] [NUM_NODES];
  rank_t                   rank_q      [NUM_NODES];
  entry_mask_t             dirty_q;
  entry_mask_t             send_q;
  entry_mask_t             held_q;
  entry_mask_t             resend_q;

  // Neighbors inside the mesh
  logic        [LINKS-1:0] link_exists;

  for (genvar l = 0; l < LINKS; l++) begin : g_exists
    assign link_exists[l] = neighbor_exists(node_i, link_port(l));
  end

  // Hop counts and the links toward each destination, for the reset values
  cost_t             hops [NUM_NODES];
  logic  [LINKS-1:0] ahead[NUM_NODES];

  for (genvar d = 0; d < NUM_NODES; d++) begin : g_hops
    localparam node_t DST = node_t'(d);

    logic [AXES-1:0][COORD_W:0] rise;
    logic [AXES-1:0][COORD_W:0] fall;
    coord_t [AXES-1:0] span;

    // Signed steps to the destination; the sign bit shows the direction
    for (genvar a = 0; a < AXES; a++) begin : g_axis
      assign rise[a] = {1'b0, axis_coord(DST, a)} - {1'b0, axis_coord(node_i, a)};
      assign fall[a] = {1'b0, axis_coord(node_i, a)} - {1'b0, axis_coord(DST, a)};
      assign span[a] = rise[a][COORD_W] ? fall[a][COORD_W-1:0] : rise[a][COORD_W-1:0];
      assign ahead[d][2*a] = fall[a][COORD_W];
      assign ahead[d][2*a+1] = rise[a][COORD_W];
    end

    assign hops[d] = cost_t'(span[0]) + cost_t'(span[1]) + cost_t'(span[2]);
  end

  // Register the arriving entries
  logic  [LINKS-1:0] rx_valid_q;
  node_t [LINKS-1:0] rx_dst_q;
  cost_t [LINKS-1:0] rx_value_q;
  logic  [LINKS-1:0] rx_moves;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LINKS; l++) begin
      if (!rst_n) begin
        rx_valid_q[l] <= 1'b0;
      end else begin
        rx_valid_q[l] <= cost_i[l+1].valid && link_exists[l] && in_mesh(cost_i[l+1].dst);
      end
      if (cost_i[l+1].valid) begin
        rx_dst_q[l]   <= cost_i[l+1].dst;
        rx_value_q[l] <= cost_i[l+1].value;
      end
    end
  end

  // Only a neighbor on a minimal path can move an entry or its rank
  for (genvar l = 0; l < LINKS; l++) begin : g_moves
    assign rx_moves[l] = rx_valid_q[l] && toward(node_i, rx_dst_q[l], link_port(l));
  end

  // Write the neighbor copies
  // After reset each copy holds the neighbor's hop count, one less or one more than our own
  // depending on whether the neighbor lies toward the destination.
  for (genvar l = 0; l < LINKS; l++) begin : g_copy
    cost_t init[NUM_NODES];

    for (genvar d = 0; d < NUM_NODES; d++) begin : g_init
      assign init[d] = !link_exists[l] ? COST_NONE : ahead[d][l] ? hops[d] - 1'b1 : hops[d] + 1'b1;
    end

    bn_cost_array #(
        .entry_t(cost_t)
    ) u_table (
        .clk      (clk),
        .rst_n    (rst_n),
        .init_i   (init),
        .write_i  (rx_valid_q[l]),
        .index_i  (rx_dst_q[l]),
        .data_i   (rx_value_q[l]),
        .entries_o(copy_q[l])
    );
  end

  // Routed-flit count with decay and clamp
  cost_t            count_q;
  cost_t            count_drop;
  logic  [COST_W:0] count_sum;
  cost_t            count_next;
  logic             count_moved;

  always_comb begin
    count_drop = count_q >> decay_shift_i;
    if ((count_drop == '0) && (count_q != '0)) count_drop = cost_t'(1);
    count_sum  = {1'b0, count_q - count_drop} + (COST_W + 1)'(routed_i);
    count_next = (count_sum > {1'b0, clamp_i}) ? clamp_i : count_sum[COST_W-1:0];
  end

  assign count_moved = count_next != count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
    end
  end

  // Track the routing mode
  route_mode_e mode_q;
  logic        mode_moved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= MODE_BALANCED;
    end else begin
      mode_q <= mode_i;
    end
  end

  assign mode_moved = mode_q != mode_i;

  // Mark dirty entries
  entry_mask_t dirty_set;
  entry_mask_t dirty_take;
  logic        pick_valid;
  node_t       pick_dst;

  always_comb begin
    dirty_set = (count_moved || mode_moved) ? IN_MESH : '0;
    for (int l = 0; l < LINKS; l++) begin
      if (rx_moves[l]) dirty_set[rx_dst_q[l]] = 1'b1;
    end
    dirty_take = '0;
    if (pick_valid) dirty_take[pick_dst] = 1'b1;
  end

  // A new mark wins over the pick, so a change that arrives during recomputation is redone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else begin
      dirty_q <= (dirty_q & ~dirty_take) | dirty_set;
    end
  end

  // Recompute S0: pick one dirty entry
  bn_cost_pick #(
      .WIDTH(NUM_NODES)
  ) u_dirty_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (dirty_q),
      .valid_o(pick_valid),
      .index_o(pick_dst)
  );

  logic  s1_valid_q;
  node_t s1_dst_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) s1_dst_q <= pick_dst;
  end

  // Recompute S1: read the copies and the legal next hops
  port_mask_t s1_legal;
  port_e      unused_pick;
  cost_t      s1_axis_cost [AXES];
  logic       s1_axis_legal[AXES];

  bn_route u_route (
      .node   (node_i),
      .dst    (s1_dst_q),
      .in_port(PORT_LOCAL),
      .mode   (mode_i),
      .adm    (s1_legal),
      .pick   (unused_pick)
  );

  always_comb begin
    for (int a = 0; a < AXES; a++) begin
      if (axis_coord(s1_dst_q, a) > axis_coord(node_i, a)) begin
        s1_axis_cost[a]  = copy_q[2*a][s1_dst_q];
        s1_axis_legal[a] = s1_legal[2*a+1];
      end else if (axis_coord(s1_dst_q, a) < axis_coord(node_i, a)) begin
        s1_axis_cost[a]  = copy_q[2*a+1][s1_dst_q];
        s1_axis_legal[a] = s1_legal[2*a+2];
      end else begin
        s1_axis_cost[a]  = COST_NONE;
        s1_axis_legal[a] = 1'b0;
      end
    end
  end

  logic  s2_valid_q;
  node_t s2_dst_q;
  logic  s2_self_q;
  cost_t s2_axis_cost_q [AXES];
  logic  s2_axis_legal_q[AXES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_dst_q        <= s1_dst_q;
      s2_self_q       <= s1_legal[PORT_LOCAL];
      s2_axis_cost_q  <= s1_axis_cost;
      s2_axis_legal_q <= s1_axis_legal;
    end
  end

  // Recompute S2: least legal neighbor and the axis rank
  cost_t s2_cand[AXES];
  cost_t s2_low_xy;
  cost_t s2_least;
  rank_t s2_rank;

  always_comb begin
    for (int a = 0; a < AXES; a++) begin
      s2_cand[a] = s2_axis_legal_q[a] ? s2_axis_cost_q[a] : COST_NONE;
    end
    s2_low_xy  = (s2_cand[1] < s2_cand[0]) ? s2_cand[1] : s2_cand[0];
    s2_least   = (s2_cand[2] < s2_low_xy) ? s2_cand[2] : s2_low_xy;
    s2_rank.xy = order(s2_axis_cost_q[0], s2_axis_cost_q[1]);
    s2_rank.xz = order(s2_axis_cost_q[0], s2_axis_cost_q[2]);
    s2_rank.yz = order(s2_axis_cost_q[1], s2_axis_cost_q[2]);
  end

  rank_t rank_init[NUM_NODES];

  assign rank_init = '{default: '0};

  bn_cost_array #(
      .entry_t(rank_t)
  ) u_rank (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_i   (rank_init),
      .write_i  (s2_valid_q),
      .index_i  (s2_dst_q),
      .data_i   (s2_rank),
      .entries_o(rank_q)
  );

  logic  s3_valid_q;
  node_t s3_dst_q;
  logic  s3_self_q;
  cost_t s3_least_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_dst_q   <= s2_dst_q;
      s3_self_q  <= s2_self_q;
      s3_least_q <= s2_least;
    end
  end

  // Recompute S3: add the own count and the hop, saturate, write V
  logic  [COST_W+1:0] s3_sum;
  cost_t              s3_value;

  assign s3_sum = (COST_W + 2)'(count_q) + (COST_W + 2)'(s3_least_q) + (COST_W + 2)'(1);

  always_comb begin
    if (s3_self_q) begin
      s3_value = '0;
    end else if (s3_sum > (COST_W + 2)'(COST_MAX)) begin
      s3_value = COST_MAX;
    end else begin
      s3_value = s3_sum[COST_W-1:0];
    end
  end

  bn_cost_array #(
      .entry_t(cost_t)
  ) u_v (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_i   (hops),
      .write_i  (s3_valid_q),
      .index_i  (s3_dst_q),
      .data_i   (s3_value),
      .entries_o(v_q)
  );

  logic  s4_valid_q;
  node_t s4_dst_q;
  cost_t s4_value_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_dst_q   <= s3_dst_q;
      s4_value_q <= s3_value;
    end
  end

  // Send stage T1 signals, used by S4 for the value being sent this cycle
  logic  tx_valid_q;
  node_t tx_dst_q;
  cost_t tx_value;

  assign tx_value = v_q[tx_dst_q];

  // Recompute S4: judge the new value against the value last sent
  cost_t s4_last;
  cost_t s4_diff;
  logic  s4_changed;
  logic  s4_over;

  always_comb begin
    if (tx_valid_q && (tx_dst_q == s4_dst_q)) begin
      s4_last = tx_value;
    end else begin
      s4_last = sent_q[s4_dst_q];
    end
    s4_diff    = (s4_value_q > s4_last) ? s4_value_q - s4_last : s4_last - s4_value_q;
    s4_changed = s4_value_q != s4_last;
    s4_over    = s4_diff >= hyst_i;
  end

  // Send stage T0: pick one entry to send
  // Held entries go out only once recomputation has gone quiet, so an idle network settles on
  // exact values.
  logic        flush;
  entry_mask_t tx_req;
  logic        tx_pick_valid;
  node_t       tx_pick_dst;
  entry_mask_t tx_take;
  entry_mask_t s4_take;
  entry_mask_t s4_send;
  entry_mask_t s4_hold;
  logic        bring_up;

  assign flush  = (dirty_q == '0) && !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q;
  assign tx_req = send_q | resend_q | (flush ? held_q : '0);

  bn_cost_pick #(
      .WIDTH(NUM_NODES)
  ) u_send_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (tx_req),
      .valid_o(tx_pick_valid),
      .index_o(tx_pick_dst)
  );

  always_comb begin
    tx_take = '0;
    s4_take = '0;
    s4_send = '0;
    s4_hold = '0;
    if (tx_pick_valid) tx_take[tx_pick_dst] = 1'b1;
    if (s4_valid_q) begin
      s4_take[s4_dst_q] = 1'b1;
      s4_send[s4_dst_q] = s4_changed && s4_over;
      s4_hold[s4_dst_q] = s4_changed && !s4_over;
    end
  end

  // Update the send masks
  // The pick wins over a judgement in the same cycle, because the entry it sends is read a
  // cycle later and already holds that value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_q <= '0;
      held_q <= '0;
    end else begin
      send_q <= ((send_q & ~s4_take) | s4_send) & ~tx_take;
      held_q <= ((held_q & ~s4_take) | s4_hold) & ~tx_take;
    end
  end

  // Resend the whole table on any link bring-up
  logic [LINKS-1:0] link_up_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= '0;
    end else begin
      link_up_q <= link_up_i[NUM_PORTS-1:1];
    end
  end

  assign bring_up = (link_up_i[NUM_PORTS-1:1] & ~link_up_q) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resend_q <= '0;
    end else if (bring_up) begin
      resend_q <= IN_MESH;
    end else begin
      resend_q <= resend_q & ~tx_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
    end else begin
      tx_valid_q <= tx_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_pick_valid) tx_dst_q <= tx_pick_dst;
  end

  // Send stage T1: read V into the sideband register
  cost_msg_t cost_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost_q.valid <= 1'b0;
    end else begin
      cost_q.valid <= tx_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_valid_q) begin
      cost_q.dst   <= tx_dst_q;
      cost_q.value <= tx_value;
    end
  end

  bn_cost_array #(
      .entry_t(cost_t)
  ) u_sent (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_i   (hops),
      .write_i  (tx_valid_q),
      .index_i  (tx_dst_q),
      .data_i   (tx_value),
      .entries_o(sent_q)
  );

  assign cost_o = cost_q;

  // Rank table toward the input ports, straight from its flops
  for (genvar d = 0; d < NUM_NODES; d++) begin : g_rank
    assign rank_o[d] = rank_q[d];
  end

  // Register the sleep flags for selection
  // The router derives them from the far flags and its own wake requests, so they reach the input
  // ports a cycle later from this flop rather than through the router's logic.
  port_mask_t asleep_d;
  port_mask_t asleep_q;
  logic       asleep_clk;

  assign asleep_d = asleep_i & ~port_mask_t'(1 << PORT_LOCAL);

  // Follow the flags in reset too, so the first cycle after reset sees the links as they are
  bn_clk_gate u_asleep_cg (
      .clk    (clk),
      .en     (!rst_n || (asleep_d != asleep_q)),
      .test_en(1'b0),
      .gclk   (asleep_clk)
  );

  always_ff @(posedge asleep_clk) begin
    asleep_q <= asleep_d;
  end

  assign asleep_o = asleep_q;

  // Unit idle
  assign idle_o = (dirty_q == '0) && (send_q == '0) && (held_q == '0) && (resend_q == '0)
      && (rx_valid_q == '0) && !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q
      && !tx_valid_q && !cost_q.valid && (count_q == '0);

  logic unused;
  assign unused = ^{unused_pick, asleep_i[PORT_LOCAL], cost_i[PORT_LOCAL], link_up_i[PORT_LOCAL]};

endmodule
