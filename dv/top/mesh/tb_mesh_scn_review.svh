// Mesh scenarios: power-off review cases

  // Rising edges of each tile's sleep toward the tier above
  time review_sleep_rose[MESH_Z][T];
  int unsigned review_writes_in_drain[N];

  for (genvar z = 0; z + 1 < MESH_Z; z++) begin : g_review_sleep
    for (genvar t = 0; t < T; t++) begin : g_tile
      bond_fwd_t fwd;
      logic sleep_before;

      assign fwd = bond_fwd_t'(up_fwd_o[z][t]);

      always @(posedge clk[z]) begin
        sleep_before <= fwd.sleep;
        if (dev_rst_n[z] && fwd.sleep && !sleep_before) review_sleep_rose[z][t] = $time;
      end

      // Count slice writes that start while the tile asks its neighbors to stop sending
      always @(posedge clk[z]) begin
        if (dev_rst_n[z] && fwd.sleep && m_awvalid[z*T+t] && m_awready[z*T+t])
          review_writes_in_drain[z*T+t]++;
      end
    end
  end

  function automatic bit review_tier_off(int unsigned tier);
    for (int t = 0; t < int'(T); t++) begin
      if (tile_pwr[tier*T+t] != PWR_OFF || !pctl_off_ack[tier][t]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Wait until one router is off with its request acknowledged
  task automatic review_wait_node_off(int unsigned node, string when);
    int unsigned waited;
    waited = 0;
    while (waited < pwr_off_wait() && !(tile_pwr[node] == PWR_OFF && pctl_off_ack[node/T][node%T]))
    begin
      wait_cycles(1);
      waited++;
    end
    if (tile_pwr[node] != PWR_OFF)
      fail($sformatf("node %0d not off %0d cycles %s (%s)", node, waited, when, pwr_census()));
  endtask

  // Wait until every router of one tier is off with its request acknowledged
  task automatic review_wait_tier_off(int unsigned tier, string when);
    int unsigned waited;
    waited = 0;
    while (waited < pwr_off_wait() && !review_tier_off(tier)) begin
      wait_cycles(1);
      waited++;
    end
    $display("%0t cycle %0d: %0d cycles waited for tier %0d to power off %s (%s)", $time, cycle,
             waited, tier, when, pwr_census());
    check(review_tier_off(tier), $sformatf("every router of tier %0d off %s", tier, when));
  endtask

  // Path of a read and its response in XYZ mode, which admits one port at every router
  function automatic logic [N-1:0] review_xyz_path(int unsigned src, int unsigned dst,
                                                   output string route);
    logic [N-1:0] path;
    node_t node;
    node_t target;
    port_e in_port;
    node = node_t'(NODE_W'(node_id(src)));
    target = node_t'(NODE_W'(node_id(dst)));
    in_port = PORT_LOCAL;
    path = '0;
    path[src] = 1'b1;
    route = $sformatf("%0d", src);
    for (int hop = 0; hop < 3 * 4 && node != target; hop++) begin
      port_e out_port;
      out_port = bn_route_model_pkg::model_pick(
          bn_route_model_pkg::model_adm(node, target, in_port, MODE_XYZ));
      node = node_step(node, out_port);
      in_port = port_opposite(out_port);
      path[pwr_index(node)] = 1'b1;
      route = $sformatf("%s %s %0d", route, bn_route_model_pkg::port_name(out_port),
                        pwr_index(node));
    end
    return path;
  endfunction

  // Send one read into a mesh that is off and compare the routers it woke with a path
  task automatic review_check_woken(int unsigned src, int unsigned dst, bit xyz,
                                    int unsigned offset);
    time all_off_at;
    logic [N-1:0] woke;
    logic [N-1:0] expected;
    string request_route;
    string response_route;
    int cycles;
    all_off_at = $time;
    pwr_request_latency(src, dst, 1'b0, offset, 0, cycles);
    wait_cycles(20);
    woke = '0;
    for (int n = 0; n < N; n++) woke[n] = pwr_left_off[n] > all_off_at;
    if (xyz) begin
      expected = review_xyz_path(src, dst, request_route);
      expected |= review_xyz_path(dst, src, response_route);
    end else begin
      logic [N-1:0] request;
      request  = pwr_model_path(src, dst, '0, request_route);
      expected = request | pwr_model_path(dst, src, request, response_route);
    end
    $display("%s path %0d to %0d: request %s, response %s", xyz ? "xyz" : "balanced", src, dst,
             request_route, response_route);
    $display("%s path %0d to %0d: %0d routers left Off (%s ), %0d expected (%s ), %0d cycles",
             xyz ? "xyz" : "balanced", src, dst, pwr_ones(woke), pwr_node_list(woke),
             pwr_ones(expected), pwr_node_list(expected), cycles);
    check(woke == expected, $sformatf("read %0d to %0d in %s mode woke exactly the routers on its path",
                                      src, dst, xyz ? "XYZ" : "balanced"));
  endtask

  // Two nine-flit writes reach a router in the cycles after it starts to drain. The sweep places
  // them on each cycle around the rising edge of sleep found by a calibration read, and every
  // trial must complete both writes.
  task automatic run_drain_abort_writes();
    int unsigned tier;
    int unsigned node;
    int unsigned below;
    int unsigned above;
    int unsigned span;
    int unsigned trial_limit;
    int unsigned hits;
    int mark_offset;
    int lag;
    int first;
    bn_axi_txn warm;
    bn_axi_txn probe;
    time done_at;
    time pushed;
    tier = 1;
    node = tier * T;
    below = node - T;
    above = node + T;
    span = plusarg_uint("span", 14);
    trial_limit = plusarg_uint("trial_limit", 3000);
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    apb_write_ok(tier, bn_csr_map_pkg::REG_OFF_THRESHOLD, 32'(pwr_off_threshold()));
    $display("%0t cycle %0d: OFF_THRESHOLD %0d in tier %0d only", $time, cycle,
             pwr_off_threshold(), tier);

    // Calibrate the drain: a read of its own slice wakes the router, then it idles
    review_wait_node_off(node, "before the calibration");
    warm = make_read(node_addr(node_id(node), 32'h0000_8000), 1, 0);
    run_txn(node_id(node), warm);
    done_at = $time;
    for (int c = 0; c < int'(pwr_off_wait()) && review_sleep_rose[tier][0] <= done_at; c++)
      wait_cycles(1);
    if (review_sleep_rose[tier][0] <= done_at)
      fail($sformatf("node %0d never raised sleep after the calibration read", node));
    mark_offset = pwr_cycles(done_at, review_sleep_rose[tier][0]);

    // Measure how long a queued nine-flit write takes to its last W beat
    review_wait_node_off(node, "before the lag measurement");
    probe = make_write(node_addr(node_id(node), 32'h0000_8100), 2, 7);
    pushed = $time;
    run_txn(node_id(below), probe);
    lag = pwr_cycles(pushed, s_wlast_hs[below]);
    first = mark_offset - lag - int'(span) + 4;
    if (first < 0) first = 0;
    $display("drain method: node %0d reads its own slice and idles, sleep rises %0d cycles later",
             node, mark_offset);
    $display("drain method: nodes %0d and %0d each write 9 flits to node %0d, last W beat %0d",
             below, above, node, lag);
    $display("drain method: cycles after the push, delays %0d to %0d are swept", first,
             first + int'(span) - 1);

    hits = 0;
    for (int delay = first; delay < first + int'(span); delay++) begin
      bn_axi_txn from_below;
      bn_axi_txn from_above;
      bn_axi_txn check_below;
      bn_axi_txn check_above;
      int unsigned before_hits;
      int unsigned waited;
      addr_t below_addr;
      addr_t above_addr;
      review_wait_node_off(node, $sformatf("before delay %0d", delay));
      warm = make_read(node_addr(node_id(node), 32'h0000_8000), 1, 0);
      run_txn(node_id(node), warm);
      done_at = $time;
      before_hits = review_writes_in_drain[node];
      wait_cycles(delay);

      // Push both writes in one cycle
      below_addr = node_addr(node_id(node), 32'h0000_9000 + 32'(delay) * 32'h200);
      above_addr = below_addr + 32'h100;
      from_below = make_write(below_addr, 3, 7);
      from_above = make_write(above_addr, 3, 7);
      directed_q[node_id(below)].push_back(from_below);
      directed_q[node_id(above)].push_back(from_above);
      waited = 0;
      while ((from_below.t_end == 0 || from_above.t_end == 0) && waited < trial_limit) begin
        wait_cycles(1);
        waited++;
      end
      $display("drain delay %0d: last W beats in cycles %0d and %0d, sleep rose in cycle %0d, %0d",
               delay, pwr_cycles(done_at, s_wlast_hs[below]), pwr_cycles(done_at, s_wlast_hs[above]),
               review_sleep_rose[tier][0] > done_at ? pwr_cycles(done_at, review_sleep_rose[tier][0])
               : -1, review_writes_in_drain[node] - before_hits);
      if (from_below.t_end == 0 || from_above.t_end == 0)
        fail($sformatf(
             "delay %0d: writes from nodes %0d and %0d to node %0d open after %0d cycles (%s)",
             delay, below, above, node, trial_limit, pwr_census()));
      check(from_below.resp[0] == RESP_OKAY && from_above.resp[0] == RESP_OKAY, $sformatf(
            "delay %0d: both writes answered OKAY", delay));
      if (review_writes_in_drain[node] != before_hits) hits++;

      // Read both lines back from the node's own initiator
      check_below = make_read(below_addr, 4, 7);
      check_above = make_read(above_addr, 4, 7);
      run_txn(node_id(node), check_below);
      run_txn(node_id(node), check_above);
      check(same_data(check_below, from_below) && same_data(check_above, from_above), $sformatf(
            "delay %0d: both lines read back as written", delay));
    end
    $display("cover drain collision: %0d trials started a write at the slice while sleep was high",
             hits);
    check(hits != 0, "the sweep delivered a write into the router during its drain");
    pwr_handshake_summary();
  endtask

  // Write MODE while every router is off, then wake them with traffic in the new mode
  task automatic run_mode_write_off();
    int unsigned far;
    far = N - 1;
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    start_traffic(plusarg_uint("quota", 6), '1);
    wait_done();

    // Switch to XYZ with every router off
    pwr_wait_all_off("before the write of XYZ");
    set_mode_all(bn_csr_map_pkg::ROUTE_XYZ, bn_csr_map_pkg::SEL_COST);
    $display("%0t cycle %0d: MODE written with routers off (%s)", $time, cycle, pwr_census());
    pwr_wait_all_off("after the write of XYZ");
    review_check_woken(far, 0, 1'b1, 32'h0000_a000);
    start_traffic(plusarg_uint("quota", 6), '1);
    wait_done();
    check(1'b1, "traffic completed in XYZ mode after a mode write with routers off");

    // Switch back to balanced odd-even with every router off
    pwr_wait_all_off("before the write of balanced odd-even");
    set_mode_all(bn_csr_map_pkg::ROUTE_BALANCED, bn_csr_map_pkg::SEL_COST);
    $display("%0t cycle %0d: MODE written with routers off (%s)", $time, cycle, pwr_census());
    pwr_wait_all_off("after the write of balanced odd-even");
    review_check_woken(far, 0, 1'b0, 32'h0000_a080);
    start_traffic(plusarg_uint("quota", 6), '1);
    wait_done();
    check(1'b1, "traffic completed in balanced mode after a mode write with routers off");
    pwr_handshake_summary();
  endtask

  // Reset a tier while the routers of the tier below it are off
  task automatic run_reset_beside_off();
    int unsigned off_tier;
    int unsigned reset_tier;
    int unsigned polls;
    bit recovering;
    off_tier = plusarg_uint("off_tier", 1);
    reset_tier = plusarg_uint("reset_tier", 2);
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    apb_write_ok(off_tier, bn_csr_map_pkg::REG_OFF_THRESHOLD, 32'(pwr_off_threshold()));
    $display("%0t cycle %0d: OFF_THRESHOLD %0d in tier %0d only", $time, cycle,
             pwr_off_threshold(), off_tier);
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    review_wait_tier_off(off_tier, "before the reset");

    // Reset the neighbor tier and wait for every tier to leave recovery
    pulse_reset(MESH_Z'(1) << reset_tier, 1'b0, 20);
    polls = 0;
    recovering = 1'b1;
    while (recovering && polls < plusarg_uint("recover_polls", 400)) begin
      recovering = 1'b0;
      for (int z = 0; z < int'(MESH_Z); z++) begin
        logic [31:0] status;
        bit err;

        // A tier still in its link reset answers PSLVERR
        apb_read(z, bn_csr_map_pkg::REG_STATUS, status, err);
        if (err || (status & bn_csr_map_pkg::STATUS_RECOVER_MASK) != 0) recovering = 1'b1;
      end
      polls++;
    end
    $display("%0t cycle %0d: recovery polled %0d times after the reset of tier %0d (%s)", $time,
             cycle, polls, reset_tier, pwr_census());
    check(!recovering, $sformatf("every tier left recovery after the reset of tier %0d", reset_tier));
    check(review_tier_off(off_tier), $sformatf(
          "every router of tier %0d still off when recovery ended", off_tier));

    // Traffic from every initiator, which wakes the tier that is off
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    check(1'b1, "traffic completed after recovery beside an off tier");
    pwr_handshake_summary();
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_review_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "drain_abort_writes": run_drain_abort_writes();
      "mode_write_off": run_mode_write_off();
      "reset_beside_off": run_reset_beside_off();
      default: found = 1'b0;
    endcase
  endtask
