// Mesh scenarios: selection beside a neighbor that is being woken

  // What each tile sees of its east and north neighbors on the tier's nets, and its routed flits
  logic [N-1:0] dr17_east_wake;
  logic [N-1:0] dr17_east_asleep;
  logic [N-1:0] dr17_north_asleep;
  longint unsigned dr17_routed[N];

  for (genvar n = 0; n < N; n++) begin : g_dr17_watch
    localparam int unsigned Z = n / T;
    localparam int unsigned TILE = n % T;

    // A neighbor counts as asleep while its sleep is 1 or its link toward this tile is not up
    if (TILE % MESH_X + 1 < MESH_X) begin : g_east
      assign dr17_east_wake[n] = g_tier[Z].u_tier.east_fwd_out[TILE].wake;
      assign dr17_east_asleep[n] = g_tier[Z].u_tier.west_fwd_out[TILE+1].sleep
          || !g_tier[Z].u_tier.west_fwd_out[TILE+1].alive
          || !g_tier[Z].u_tier.west_bwd_out[TILE+1].ready;
    end else begin : g_east_edge
      assign dr17_east_wake[n]   = 1'b0;
      assign dr17_east_asleep[n] = 1'b1;
    end

    if (TILE / MESH_X + 1 < MESH_Y) begin : g_north
      assign dr17_north_asleep[n] = g_tier[Z].u_tier.south_fwd_out[TILE+MESH_X].sleep
          || !g_tier[Z].u_tier.south_fwd_out[TILE+MESH_X].alive
          || !g_tier[Z].u_tier.south_bwd_out[TILE+MESH_X].ready;
    end else begin : g_north_edge
      assign dr17_north_asleep[n] = 1'b1;
    end

    always @(posedge clk[Z]) begin
      if (dev_rst_n[Z]) dr17_routed[n] <= dr17_routed[n] + longint'(g_tier[Z].u_tier.tile_routed[TILE]);
    end
  end

  // Nodes of the case: the source, its east and north neighbors and the node diagonal to it
  int unsigned dr17_src;
  int unsigned dr17_east;
  int unsigned dr17_north;
  int unsigned dr17_dst;
  bit dr17_keep_awake;
  bit dr17_keep_stopped;

  // Find a source whose admissible set from Local toward the diagonal node holds East and North,
  // with East as the fixed pick
  function automatic bit dr17_find_nodes();
    for (int z = 0; z < int'(MESH_Z); z++) begin
      for (int y = 0; y + 1 < int'(MESH_Y); y++) begin
        for (int x = 0; x + 1 < int'(MESH_X); x++) begin
          int unsigned src;
          int unsigned dst;
          port_mask_t adm;
          src = z * T + y * MESH_X + x;
          dst = src + MESH_X + 1;
          adm = bn_route_model_pkg::model_adm(node_t'(NODE_W'(node_id(src))),
                                              node_t'(NODE_W'(node_id(dst))), PORT_LOCAL,
                                              MODE_BALANCED);
          if (adm[PORT_EAST] && adm[PORT_NORTH] && bn_route_model_pkg::model_pick(adm) == PORT_EAST)
          begin
            dr17_src   = src;
            dr17_east  = src + 1;
            dr17_north = src + MESH_X;
            dr17_dst   = dst;
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // Keep the source and its north neighbor awake with reads of their own slices
  task automatic dr17_keep_awake_loop();
    int unsigned round;
    round = 0;
    while (dr17_keep_awake) begin
      bn_axi_txn src_read;
      bn_axi_txn north_read;
      src_read   = make_read(node_addr(node_id(dr17_src), 32'h0000_a000 + 32'(round % 8) * 64), 6, 0);
      north_read = make_read(node_addr(node_id(dr17_north), 32'h0000_a000 + 32'(round % 8) * 64), 6,
                             0);
      directed_q[node_id(dr17_src)].push_back(src_read);
      directed_q[node_id(dr17_north)].push_back(north_read);
      while (src_read.t_end == 0 || north_read.t_end == 0) @(posedge clk[0]);
      wait_cycles(plusarg_uint("keep_awake_every", 150));
      round++;
    end
    dr17_keep_stopped = 1'b1;
  endtask

  // Wait until the east neighbor and the destination are off while the other two stay awake
  task automatic dr17_wait_for_case(string when);
    dr17_keep_awake   = 1'b1;
    dr17_keep_stopped = 1'b0;
    fork
      dr17_keep_awake_loop();
    join_none
    review_wait_node_off(dr17_east, when);
    review_wait_node_off(dr17_dst, when);
    dr17_keep_awake = 1'b0;
    while (!dr17_keep_stopped) @(posedge clk[0]);
    wait_cycles(20);
    $display("%0t cycle %0d: %s, power states source %0d east %0d north %0d destination %0d", $time,
             cycle, when, tile_pwr[dr17_src], tile_pwr[dr17_east], tile_pwr[dr17_north],
             tile_pwr[dr17_dst]);
    check(tile_pwr[dr17_east] == PWR_OFF && tile_pwr[dr17_dst] == PWR_OFF, $sformatf(
          "east neighbor %0d and destination %0d off %s", dr17_east, dr17_dst, when));
    check(tile_pwr[dr17_src] != PWR_OFF && tile_pwr[dr17_north] != PWR_OFF, $sformatf(
          "source %0d and north neighbor %0d not off %s", dr17_src, dr17_north, when));
  endtask

  // Follow a read from its AR handshake at the source to the destination slice. Record whether
  // the east neighbor was asleep and woken, and the north neighbor awake, in every cycle in which
  // the source router can make its selection, and count the flits the north neighbor routed.
  task automatic dr17_follow_read(time pushed, output bit east_asleep,
                                  output int unsigned woken_cycles, output bit north_awake,
                                  output longint unsigned north_flits);
    longint unsigned north_before;
    int unsigned waited;
    east_asleep  = 1'b1;
    woken_cycles = 0;
    north_awake  = 1'b1;
    waited = 0;
    while (s_ar_hs[dr17_src] <= pushed && waited < 200) begin
      @(posedge clk[0]);
      waited++;
    end
    if (s_ar_hs[dr17_src] <= pushed) fail("read not accepted at the source within 200 cycles");
    north_before = dr17_routed[dr17_north];

    // The head is written into the router within the NI's bound of 4 cycles
    for (int c = 0; c <= 4; c++) begin
      east_asleep &= dr17_east_asleep[dr17_src];
      woken_cycles += int'(dr17_east_wake[dr17_src]);
      north_awake &= !dr17_north_asleep[dr17_src];
      @(posedge clk[0]);
    end

    waited = 0;
    while (m_ar_first[dr17_dst] <= pushed && waited < 2000) begin
      @(posedge clk[0]);
      waited++;
    end
    if (m_ar_first[dr17_dst] <= pushed) fail("read did not reach the destination slice");
    north_flits = dr17_routed[dr17_north] - north_before;
  endtask

  // A write on the fixed pick waits at the source for the east neighbor, which the source is
  // waking. A read pushed behind it must be judged with that neighbor at its own cost, and so
  // leaves on the fixed pick. With no write ahead the east neighbor is asleep and not being
  // woken, and the read must take the awake north neighbor instead.
  task automatic run_dr17_woken_pick();
    bn_axi_txn write;
    bn_axi_txn read;
    time pushed;
    bit east_asleep;
    int unsigned woken_cycles;
    bit north_awake;
    longint unsigned north_flits;
    if (!dr17_find_nodes()) fail("no source has East and North admissible with East as the pick");
    $display("dr17 method: source %0d, east %0d, north %0d, destination %0d (balanced, cost)",
             dr17_src, dr17_east, dr17_north, dr17_dst);
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();

    // Fixed pick being woken
    dr17_wait_for_case("before the woken case");
    write = make_write(node_addr(node_id(dr17_dst), 32'h0000_b000), 3, 0);
    directed_q[node_id(dr17_src)].push_back(write);
    for (int c = 0; c < 200 && !dr17_east_wake[dr17_src]; c++) @(posedge clk[0]);
    check(dr17_east_wake[dr17_src], "source drives wake toward its east neighbor for the write");
    read = make_read(node_addr(node_id(dr17_dst), 32'h0000_b100), 4, 0);
    pushed = $time;
    directed_q[node_id(dr17_src)].push_back(read);
    dr17_follow_read(pushed, east_asleep, woken_cycles, north_awake, north_flits);
    $display("dr17 woken: east asleep %0d, woken in %0d of 5 cycles, north awake %0d at the selection",
             east_asleep, woken_cycles, north_awake);
    $display("dr17 woken: north neighbor routed %0d flits before the read reached the slice",
             north_flits);
    check(east_asleep && woken_cycles == 5 && north_awake,
          "woken case: east neighbor asleep and woken, north awake, while the read is selected");
    check(north_flits == 0, "read beside a woken fixed pick leaves on the fixed pick (East)");
    while (write.t_end == 0 || read.t_end == 0) @(posedge clk[0]);
    check(write.resp[0] == RESP_OKAY && read.resp[0] == RESP_OKAY, "woken case answered OKAY");

    // Fixed pick asleep and not being woken
    dr17_wait_for_case("before the sleeping case");
    read = make_read(node_addr(node_id(dr17_dst), 32'h0000_b200), 4, 0);
    pushed = $time;
    directed_q[node_id(dr17_src)].push_back(read);
    dr17_follow_read(pushed, east_asleep, woken_cycles, north_awake, north_flits);
    $display("dr17 sleeping: east asleep %0d, woken in %0d of 5 cycles, north awake %0d at the selection",
             east_asleep, woken_cycles, north_awake);
    $display("dr17 sleeping: north neighbor routed %0d flits before the read reached the slice",
             north_flits);
    check(east_asleep && woken_cycles == 0 && north_awake,
          "sleeping case: east neighbor asleep and not woken, north awake, while the read is selected");
    check(north_flits != 0, "read beside a sleeping fixed pick leaves toward the awake north");
    check(pwr_left_off[dr17_east] < pushed, $sformatf(
          "east neighbor %0d stayed off until the read reached the slice", dr17_east));
    while (read.t_end == 0) @(posedge clk[0]);
    check(read.resp[0] == RESP_OKAY, "sleeping case answered OKAY");
    pwr_handshake_summary();
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_dr17_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "dr17_woken_pick": run_dr17_woken_pick();
      default: found = 1'b0;
    endcase
  endtask
