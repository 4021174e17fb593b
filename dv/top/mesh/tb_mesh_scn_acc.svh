// Mesh scenarios: acceptance

  // Measure zero-load latency in every routing and selection mode
  task automatic run_latency_modes();
    int unsigned routes[5];
    int unsigned sels[5];
    string labels[5];
    latency_figures_t figures[5];
    routes = '{bn_csr_map_pkg::ROUTE_BALANCED, bn_csr_map_pkg::ROUTE_BALANCED,
               bn_csr_map_pkg::ROUTE_CONVENTIONAL, bn_csr_map_pkg::ROUTE_CONVENTIONAL,
               bn_csr_map_pkg::ROUTE_XYZ};
    sels = '{bn_csr_map_pkg::SEL_COST, bn_csr_map_pkg::SEL_BUFFER, bn_csr_map_pkg::SEL_COST,
             bn_csr_map_pkg::SEL_BUFFER, bn_csr_map_pkg::SEL_COST};
    labels = '{"balanced cost", "balanced buffer", "conventional cost", "conventional buffer",
               "xyz"};
    wait_cycles(plusarg_uint("start_delay", 200));
    foreach (routes[m]) begin
      if (m != 0) set_mode_all(routes[m], sels[m]);

      // Confirm the mode in every tier before timing it
      for (int z = 0; z < int'(MESH_Z); z++) begin
        logic [31:0] mode;
        apb_read_ok(z, bn_csr_map_pkg::REG_MODE, mode);
        check(mode == bn_csr_map_pkg::mode_value(routes[m], sels[m]), $sformatf(
              "tier %0d MODE reads %08h for %s", z, mode, labels[m]));
      end

      // Let the cost tables settle after the mode change
      wait_cycles(plusarg_uint("mode_settle", 1000));
      measure_latency(labels[m], figures[m]);
    end

    // Print the worst figures of every mode
    $display("latency table (%0dx%0dx%0d, cycles): mode, per hop x y z, longest hop x y z, NI, far corner/bound",
             MESH_X, MESH_Y, MESH_Z);
    foreach (labels[m])
      $display("latency table: %-20s %0d %0d %0d   %0d %0d %0d   %0d to %0d   %0d/%0d", labels[m],
               figures[m].per_hop[0], figures[m].per_hop[1], figures[m].per_hop[2],
               figures[m].step[0], figures[m].step[1], figures[m].step[2], figures[m].ni_min,
               figures[m].ni_max, figures[m].far, figures[m].far_bound);
  endtask

  // Node number from coordinates
  function automatic int unsigned coord_id(int unsigned x, int unsigned y, int unsigned z);
    return z * TIER_IDS + y * (1 << COORD_W) + x;
  endfunction

  task automatic add_pair(ref int unsigned srcs[$], ref int unsigned dsts[$], input int unsigned src,
                         input int unsigned dst);
    srcs.push_back(src);
    dsts.push_back(dst);
  endtask

  // Count the routers on the pair's admissible paths where a minimal, legal turn is a dead end
  function automatic int unsigned corner_count(node_t src, node_t dst);
    node_t       at_node[$];
    port_e       at_port[$];
    node_t       dst_node;
    int unsigned corners;
    bit          seen[NUM_NODES][NUM_PORTS];
    seen = '{default: 1'b0};
    at_node.delete();
    at_port.delete();
    dst_node = dst;
    at_node.push_back(src);
    at_port.push_back(PORT_LOCAL);
    corners = 0;
    while (at_node.size() != 0) begin
      node_t      node;
      port_e      in_port;
      port_mask_t adm;
      port_mask_t minimal;
      node    = at_node.pop_front();
      in_port = at_port.pop_front();
      if (node == dst_node || seen[int'(node)][int'(in_port)]) continue;
      seen[int'(node)][int'(in_port)] = 1'b1;
      adm     = bn_route_model_pkg::model_adm(node, dst_node, in_port, MODE_BALANCED);
      minimal = bn_route_model_pkg::minimal_mask(node, dst_node);
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (adm[p]) begin
          at_node.push_back(node_step(node, port_e'(p)));
          at_port.push_back(port_opposite(port_e'(p)));
        end else if (minimal[p] && bn_route_model_pkg::legal_turn(node, in_port, port_e'(p),
                                                                  MODE_BALANCED)) begin
          corners++;
          $display("corner %s to %s: at %s from %s, %s is legal but leads to a dead end",
                   bn_route_model_pkg::node_name(src),
                   bn_route_model_pkg::node_name(dst_node), bn_route_model_pkg::node_name(node),
                   bn_route_model_pkg::port_name(in_port),
                   bn_route_model_pkg::port_name(port_e'(p)));
        end
      end
    end
    return corners;
  endfunction

  // Send writes on the fixed path and adaptive reads across planes whose turn rules force an early turn
  task automatic run_turn_corner();
    int unsigned srcs[$];
    int unsigned dsts[$];
    int unsigned rounds;
    logic [N-1:0] background;
    rounds = plusarg_uint("rounds", 4);

    // Pick pairs by the rules of each plane
    if (MESH_X >= 3 && MESH_Y >= 3) begin
      // Rule 2: eastbound toward an even column, so the y travel ends in an odd column
      add_pair(srcs, dsts, coord_id(0, 0, 1), coord_id(2, MESH_Y - 1, 1));
      add_pair(srcs, dsts, coord_id(0, MESH_Y - 1, 3), coord_id(2, 0, 3));

      // Rule 1: westbound from an odd column, so the x travel comes first
      add_pair(srcs, dsts, coord_id(MESH_X - 1, 0, 1), coord_id(0, MESH_Y - 1, 1));

      // Rule 5: southbound toward an even row, so the x travel ends in an odd row
      add_pair(srcs, dsts, coord_id(0, MESH_Y - 1, 0), coord_id(MESH_X - 1, 0, 0));

      // Rule 4: northbound toward an odd row, so the y travel ends in an even row
      add_pair(srcs, dsts, coord_id(0, 0, 2), coord_id(MESH_X - 1, MESH_Y - 1, 2));
    end else begin
      add_pair(srcs, dsts, coord_id(1, 0, 1), coord_id(0, 1, 1));
      add_pair(srcs, dsts, coord_id(1, 1, 3), coord_id(0, 0, 3));
      add_pair(srcs, dsts, coord_id(0, 1, 0), coord_id(1, 0, 0));
      add_pair(srcs, dsts, coord_id(0, 1, 2), coord_id(1, 0, 2));
    end

    // Rule 3: an odd plane forbids turning Down after in-plane travel
    add_pair(srcs, dsts, coord_id(0, 0, 1), coord_id(MESH_X - 1, MESH_Y - 1, 0));
    add_pair(srcs, dsts, coord_id(MESH_X - 1, 0, 3), coord_id(0, MESH_Y - 1, 2));

    // Confirm each pair from the routing model before sending
    foreach (srcs[i]) begin
      int unsigned corners;
      corners = corner_count(node_t'(srcs[i]), node_t'(dsts[i]));
      check(corners != 0, $sformatf("pair %0d to %0d has a dead-end turn on its paths (%0d found)",
                                    srcs[i], dsts[i], corners));
    end

    // Load the other initiators lightly, away from the pairs' targets, so the selection sees some cost
    background = '1;
    foreach (srcs[i]) begin
      for (int n = 0; n < N; n++) begin
        if (node_id(n) == srcs[i]) background[n] = 1'b0;
        gen_target[n][dsts[i]] = 1'b0;
      end
    end
    wait_cycles(plusarg_uint("start_delay", 200));
    start_traffic(plusarg_uint("quota", 10), background);

    // Write on the fixed path, then read back adaptively, in every round
    for (int r = 0; r < int'(rounds); r++) begin
      bn_axi_txn writes[$];
      bn_axi_txn reads[$];
      writes.delete();
      reads.delete();
      foreach (srcs[i]) begin
        bn_axi_txn wr;
        wr = make_write(node_addr(dsts[i], addr_t'(32'h0000_7000 + 256 * i)), r % 4, 7);
        writes.push_back(wr);
        directed_q[srcs[i]].push_back(wr);
      end
      foreach (writes[i]) while (writes[i].t_end == 0) @(posedge clk[0]);
      foreach (srcs[i]) begin
        bn_axi_txn rd;
        rd = make_read(node_addr(dsts[i], addr_t'(32'h0000_7000 + 256 * i)), r % 4, 7);
        reads.push_back(rd);
        directed_q[srcs[i]].push_back(rd);
      end
      foreach (reads[i]) while (reads[i].t_end == 0) @(posedge clk[0]);
      foreach (srcs[i]) begin
        check(writes[i].resp[0] == RESP_OKAY && reads[i].resp[0] == RESP_OKAY, $sformatf(
              "round %0d pair %0d to %0d answered OKAY", r, srcs[i], dsts[i]));
        check(same_data(reads[i], writes[i]), $sformatf(
              "round %0d pair %0d to %0d read returns the written data", r, srcs[i],
              dsts[i]));
      end
      $display("%0t cycle %0d: corner round %0d of %0d done", $time, cycle, r + 1, rounds);
    end
    wait_done();
  endtask

  // Drive the cost tables to their maximum under hotspot load, then let them recover
  task automatic run_cost_saturation();
    logic [31:0] cfg;
    cost_watch_start();
    wait_cycles(plusarg_uint("start_delay", 200));

    // Raise the clamp and slow the decay in every tier
    cost_shift = plusarg_uint("decay_shift", 15);
    cost_clamp = plusarg_uint("clamp", 255);
    cfg = (32'(cost_shift) << bn_csr_map_pkg::COST_CFG_DECAY_SHIFT_SHIFT) |
        (32'(cost_clamp) << bn_csr_map_pkg::COST_CFG_CLAMP_SHIFT) |
        (32'(1) << bn_csr_map_pkg::COST_CFG_HYST_SHIFT);
    $display("%0t cycle %0d: COST_CFG set to %08h in every tier", $time, cycle, cfg);
    for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_COST_CFG, cfg);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      logic [31:0] readback;
      apb_read_ok(z, bn_csr_map_pkg::REG_COST_CFG, readback);
      check(readback == cfg, $sformatf("tier %0d COST_CFG reads %08h", z, readback));
    end

    // Saturate, then judge the peak and the recovery
    cost_hotspot_burst(plusarg_uint("quota", 8));
    check(cost_peak == int'(COST_MAX), $sformatf("some cost entry reached %0d (peak %0d)", COST_MAX,
                                           cost_peak));
    cost_check_settled();
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_acc_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "latency_modes": run_latency_modes();
      "turn_corner": run_turn_corner();
      "cost_saturation": run_cost_saturation();
      default: found = 1'b0;
    endcase
  endtask
