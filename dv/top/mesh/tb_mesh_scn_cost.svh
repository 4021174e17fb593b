// Mesh scenarios: cost

  // Default cost settings of the register block
  localparam int unsigned COST_SHIFT_RESET = 4;
  localparam int unsigned COST_CLAMP_RESET = 16;

  // Each router's table as its neighbors see it, and its routed-flit count rebuilt from routed_i
  int unsigned     cost_seen        [N][NUM_NODES];
  int unsigned     cost_expect      [N][NUM_NODES];
  int unsigned     cost_count       [N];
  int unsigned     cost_wrong       [N];
  longint unsigned cost_wrong_last  [N];
  longint unsigned cost_count_last  [N];
  int unsigned     cost_peak;
  int unsigned     cost_entries;
  int unsigned     cost_shift = COST_SHIFT_RESET;
  int unsigned     cost_clamp = COST_CLAMP_RESET;

  for (genvar n = 0; n < N; n++) begin : g_cost_watch
    localparam int unsigned Z = n / T;
    localparam int unsigned TILE = n % T;

    cost_msg_t entry;
    logic [ROUTED_W-1:0] routed;

    // Read the tier's nets above the tile, which the hierarchical 4x4x4 build can reach
    if (TILE % MESH_X < MESH_X - 1) begin : g_east
      assign entry = g_tier[Z].u_tier.east_fwd_out[TILE].cost;
    end else begin : g_west
      assign entry = g_tier[Z].u_tier.west_fwd_out[TILE].cost;
    end
    assign routed = g_tier[Z].u_tier.tile_routed[TILE];

    always @(posedge clk[Z]) begin
      if (!dev_rst_n[Z]) begin
        cost_count[n] <= 0;
      end else begin
        cost_count[n] <= bn_cost_model_pkg::decay_step(cost_count[n], routed, cost_shift,
                                                       cost_clamp);
        if (cost_count[n] != 0) cost_count_last[n] <= cycle;
        if (entry.valid) begin
          int unsigned dst;
          dst = entry.dst;
          cost_entries++;
          if (entry.value > cost_peak) cost_peak = entry.value;
          if (cost_seen[n][dst] == cost_expect[n][dst] && entry.value != cost_expect[n][dst])
            cost_wrong[n]++;
          if (cost_seen[n][dst] != cost_expect[n][dst] && entry.value == cost_expect[n][dst])
            cost_wrong[n]--;
          cost_seen[n][dst] = entry.value;
        end
        if (cost_wrong[n] != 0) cost_wrong_last[n] <= cycle;
      end
    end
  end

  // Start every table at the legal hop count, as after reset
  task automatic cost_watch_start();
    bn_cost_model_pkg::bn_cost_mesh mesh;
    mesh = new(MODE_BALANCED, MESH_X, MESH_Y, MESH_Z);
    mesh.settle();
    for (int n = 0; n < N; n++) begin
      cost_wrong[n] = 0;
      cost_count_last[n] = 0;
      cost_wrong_last[n] = 0;
      for (int d = 0; d < NUM_NODES; d++) begin
        cost_expect[n][d] = 0;
        cost_seen[n][d] = 0;
      end
      for (int m = 0; m < N; m++) begin
        int unsigned hops;
        hops = mesh.legal_hops(node_id(n), node_id(m));
        if (hops != mesh.settled[node_id(n)][node_id(m)])
          fail($sformatf("cost model: search gives %0d hops from %0d to %0d, fixed point %0d", hops,
                         node_id(n), node_id(m), mesh.settled[node_id(n)][node_id(m)]));
        cost_expect[n][node_id(m)] = hops;
        cost_seen[n][node_id(m)] = hops;
      end
    end
    cost_peak = 0;
    cost_entries = 0;
  endtask

  // Send a hotspot burst from every initiator to the central tiles of the top tier
  task automatic cost_hotspot_burst(int unsigned quota);
    logic [NUM_NODES-1:0] hot;
    hot = '0;
    for (int y = 0; y < int'(MESH_Y); y++) begin
      for (int x = 0; x < int'(MESH_X); x++) begin
        bit central_x;
        bit central_y;
        central_x = MESH_X <= 2 || (x >= int'(MESH_X) / 2 - 1 && x <= int'(MESH_X) / 2);
        central_y = MESH_Y <= 2 || (y >= int'(MESH_Y) / 2 - 1 && y <= int'(MESH_Y) / 2);
        if (central_x && central_y) hot[(MESH_Z-1)*TIER_IDS+y*(1<<COORD_W)+x] = 1'b1;
      end
    end
    for (int n = 0; n < N; n++) gen_target[n] = hot;
    $display("%0t cycle %0d: hotspot burst of %0d transactions per initiator to nodes %h", $time,
             cycle, quota, hot);
    start_traffic(quota, '1);
    wait_done();
    $display("%0t cycle %0d: burst done, %0d entries sent, peak value %0d", $time, cycle,
             cost_entries, cost_peak);
  endtask

  // Tables return to the hop count within 64 times the diameter once every count is zero
  task automatic cost_check_settled();
    int unsigned     bound;
    longint unsigned zero_at;
    longint unsigned worst;
    int unsigned     worst_node;
    int unsigned     wrong;
    bound = 64 * ((MESH_X - 1) + (MESH_Y - 1) + (MESH_Z - 1));

    // Find the cycle from which every count is zero, then let the tables settle
    wait_cycles(cost_clamp * 2 + 200);
    zero_at = 0;
    for (int n = 0; n < N; n++) if (cost_count_last[n] + 1 > zero_at) zero_at = cost_count_last[n] + 1;
    wait_cycles(2 * bound + 200);
    worst = 0;
    worst_node = 0;
    wrong = 0;
    for (int n = 0; n < N; n++) begin
      longint unsigned settled_in;
      settled_in = cost_wrong_last[n] + 1 > zero_at ? cost_wrong_last[n] + 1 - zero_at : 0;
      if (settled_in > worst) begin
        worst = settled_in;
        worst_node = node_id(n);
      end
      wrong += cost_wrong[n];
    end
    $display("cost convergence: every count zero from cycle %0d, worst table settled %0d cycles later (node %0d), bound %0d",
             zero_at, worst, worst_node, bound);
    check(wrong == 0, $sformatf("every table entry at the legal hop count (%0d differ)", wrong));
    check(worst <= longint'(bound), $sformatf("worst convergence %0d cycles <= %0d", worst, bound));
  endtask

  task automatic run_cost_convergence();
    cost_watch_start();
    wait_cycles(plusarg_uint("start_delay", 200));
    cost_hotspot_burst(plusarg_uint("quota", 20));
    check(cost_peak >= 8, $sformatf("hotspot raised the tables (peak %0d)", cost_peak));
    cost_check_settled();
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_cost_scenario(string name, output bit found);
    found = 1'b0;
    case (name)
      "cost_convergence": begin
        found = 1'b1;
        run_cost_convergence();
      end
      default: found = 1'b0;
    endcase
  endtask
