// Mesh scenarios: selection beside a neighbor that is being woken

  // What each tile sees of its east and north neighbors on the tier's nets and of the router
  // above on the bond, and the flits each router routes
  logic [N-1:0] dr17_east_wake;
  logic [N-1:0] dr17_north_wake;
  logic [N-1:0] dr17_east_asleep;
  logic [N-1:0] dr17_north_asleep;
  logic [N-1:0] dr17_up_asleep;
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
      assign dr17_north_wake[n] = g_tier[Z].u_tier.north_fwd_out[TILE].wake;
      assign dr17_north_asleep[n] = g_tier[Z].u_tier.south_fwd_out[TILE+MESH_X].sleep
          || !g_tier[Z].u_tier.south_fwd_out[TILE+MESH_X].alive
          || !g_tier[Z].u_tier.south_bwd_out[TILE+MESH_X].ready;
    end else begin : g_north_edge
      assign dr17_north_wake[n]   = 1'b0;
      assign dr17_north_asleep[n] = 1'b1;
    end

    if (Z + 1 < MESH_Z) begin : g_up
      bond_fwd_t down_fwd;
      assign down_fwd = bond_fwd_t'(down_fwd_o[Z+1][TILE]);
      assign dr17_up_asleep[n] = down_fwd.sleep || !down_fwd.alive;
    end else begin : g_up_edge
      assign dr17_up_asleep[n] = 1'b1;
    end

    always @(posedge clk[Z]) begin
      if (dev_rst_n[Z]) dr17_routed[n] <= dr17_routed[n] + longint'(g_tier[Z].u_tier.tile_routed[TILE]);
    end
  end

  // Nodes of the case: the source, its fixed pick and the router above it, and the destination
  int unsigned dr17_src;
  int unsigned dr17_pick;
  int unsigned dr17_up;
  int unsigned dr17_dst;
  port_e dr17_pick_port;

  // Find a source whose admissible set from Local toward the node one step east or north and one
  // tier up holds that port and Up, with that port as the fixed pick
  function automatic bit dr17_find_nodes();
    for (int z = 0; z + 1 < int'(MESH_Z); z++) begin
      for (int y = 0; y < int'(MESH_Y); y++) begin
        for (int x = 0; x < int'(MESH_X); x++) begin
          for (int d = 0; d < 2; d++) begin
            int unsigned src;
            int unsigned step;
            port_e port;
            port_mask_t adm;
            port = d == 0 ? PORT_EAST : PORT_NORTH;
            if (d == 0 && x + 1 >= int'(MESH_X)) continue;
            if (d == 1 && y + 1 >= int'(MESH_Y)) continue;
            src  = z * T + y * MESH_X + x;
            step = d == 0 ? 1 : MESH_X;
            adm  = bn_route_model_pkg::model_adm(node_t'(NODE_W'(node_id(src))),
                                                 node_t'(NODE_W'(node_id(src + step + T))),
                                                 PORT_LOCAL, MODE_BALANCED);
            if (adm[port] && adm[PORT_UP] && bn_route_model_pkg::model_pick(adm) == port) begin
              dr17_src       = src;
              dr17_pick      = src + step;
              dr17_up        = src + T;
              dr17_dst       = src + step + T;
              dr17_pick_port = port;
              return 1'b1;
            end
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic dr17_pick_wake();
    return dr17_pick_port == PORT_EAST ? dr17_east_wake[dr17_src] : dr17_north_wake[dr17_src];
  endfunction

  function automatic logic dr17_pick_asleep();
    return dr17_pick_port == PORT_EAST ? dr17_east_asleep[dr17_src] : dr17_north_asleep[dr17_src];
  endfunction

  // Follow a read from its AR handshake at the source, with the source awake, to the destination
  // slice. Record in every cycle in which the source router can make its selection whether the
  // fixed pick was asleep and woken and the router above awake, and count the flits that the
  // router above routed.
  task automatic dr17_follow_read(time pushed, output bit pick_asleep,
                                  output int unsigned woken_cycles, output bit up_awake,
                                  output longint unsigned up_flits);
    longint unsigned up_before;
    int unsigned waited;
    pick_asleep  = 1'b1;
    woken_cycles = 0;
    up_awake     = 1'b1;
    waited = 0;
    while (s_ar_hs[dr17_src] <= pushed && waited < 200) begin
      @(posedge clk[0]);
      waited++;
    end
    if (s_ar_hs[dr17_src] <= pushed) fail("read not accepted at the source within 200 cycles");
    up_before = dr17_routed[dr17_up];

    // The head is written into the router within the NI's bound of 4 cycles
    for (int c = 0; c <= 4; c++) begin
      pick_asleep &= dr17_pick_asleep();
      woken_cycles += int'(dr17_pick_wake());
      up_awake &= !dr17_up_asleep[dr17_src];
      @(posedge clk[0]);
    end

    waited = 0;
    while (m_ar_first[dr17_dst] <= pushed && waited < 2000) begin
      @(posedge clk[0]);
      waited++;
    end
    if (m_ar_first[dr17_dst] <= pushed) fail("read did not reach the destination slice");
    up_flits = dr17_routed[dr17_up] - up_before;
  endtask

  // The source's tier powers off while the tier above stays awake. A write on the fixed pick wakes
  // the source and waits for the fixed pick's router, which the source is waking. A read pushed
  // behind it must be judged with that router at its own cost, and so leaves on the fixed pick.
  // With no write ahead the fixed pick is asleep and not being woken, and the read must go up.
  task automatic run_dr17_woken_pick();
    int unsigned tier;
    bn_axi_txn write;
    bn_axi_txn warm;
    bn_axi_txn read;
    time pushed;
    bit pick_asleep;
    int unsigned woken_cycles;
    bit up_awake;
    longint unsigned up_flits;
    if (!dr17_find_nodes()) fail("no source has a fixed pick in its tier with Up also admissible");
    tier = dr17_src / T;
    $display("dr17 method: source %0d, fixed pick %s to %0d, up %0d, destination %0d", dr17_src,
             bn_route_model_pkg::port_name(dr17_pick_port), dr17_pick, dr17_up, dr17_dst);
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    apb_write_ok(tier, bn_csr_map_pkg::REG_OFF_THRESHOLD, 32'(pwr_off_threshold()));
    $display("%0t cycle %0d: OFF_THRESHOLD %0d in tier %0d only", $time, cycle,
             pwr_off_threshold(), tier);

    // Fixed pick being woken
    review_wait_tier_off(tier, "before the woken case");
    write = make_write(node_addr(node_id(dr17_dst), 32'h0000_b000), 3, 0);
    directed_q[node_id(dr17_src)].push_back(write);
    for (int c = 0; c < 400 && !dr17_pick_wake(); c++) @(posedge clk[0]);
    check(dr17_pick_wake(), "source drives wake toward its fixed pick for the write");
    read = make_read(node_addr(node_id(dr17_dst), 32'h0000_b100), 4, 0);
    pushed = $time;
    directed_q[node_id(dr17_src)].push_back(read);
    dr17_follow_read(pushed, pick_asleep, woken_cycles, up_awake, up_flits);
    $display("dr17 woken: pick asleep %0d, woken in %0d of 5 cycles, up awake %0d at the selection",
             pick_asleep, woken_cycles, up_awake);
    $display("dr17 woken: router above routed %0d flits before the read reached the slice",
             up_flits);
    check(pick_asleep && woken_cycles == 5 && up_awake,
          "woken case: fixed pick asleep and woken, router above awake, while the read is selected");
    check(up_flits == 0, "read beside a fixed pick that is being woken leaves on the fixed pick");
    while (write.t_end == 0 || read.t_end == 0) @(posedge clk[0]);
    check(write.resp[0] == RESP_OKAY && read.resp[0] == RESP_OKAY, "woken case answered OKAY");

    // Fixed pick asleep and not being woken, with the source woken first by a read of its slice
    review_wait_tier_off(tier, "before the sleeping case");
    warm = make_read(node_addr(node_id(dr17_src), 32'h0000_b200), 5, 0);
    run_txn(node_id(dr17_src), warm);
    read = make_read(node_addr(node_id(dr17_dst), 32'h0000_b300), 4, 0);
    pushed = $time;
    directed_q[node_id(dr17_src)].push_back(read);
    dr17_follow_read(pushed, pick_asleep, woken_cycles, up_awake, up_flits);
    $display("dr17 sleeping: pick asleep %0d, woken in %0d of 5 cycles, up awake %0d at the selection",
             pick_asleep, woken_cycles, up_awake);
    $display("dr17 sleeping: router above routed %0d flits before the read reached the slice",
             up_flits);
    check(pick_asleep && woken_cycles == 0 && up_awake,
          "sleeping case: fixed pick asleep and not woken, router above awake, while the read is selected");
    check(up_flits != 0, "read beside a sleeping fixed pick goes up to the awake router");
    check(tile_pwr[dr17_pick] == PWR_OFF, $sformatf(
          "fixed pick %0d still off when the read reached the slice", dr17_pick));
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
