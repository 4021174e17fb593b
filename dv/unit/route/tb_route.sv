// Route function testbench

module tb_route;
  import bn_pkg::*;
  import bn_route_model_pkg::*;

  localparam int MESH_X = MESH_X_DEFAULT;
  localparam int MESH_Y = MESH_Y_DEFAULT;
  localparam int MESH_Z = MESH_Z_DEFAULT;
  localparam int NUM_CHANNELS = NUM_NODES * 8;
  localparam int MAX_ERRORS_SHOWN = 20;

  node_t       node;
  node_t       dst;
  port_e       in_port;
  route_mode_e mode;
  port_mask_t  adm;
  port_e       pick;

  bn_route u_route (
      .node   (node),
      .dst    (dst),
      .in_port(in_port),
      .mode   (mode),
      .adm    (adm),
      .pick   (pick)
  );

  string test_name;
  int    errors;
  int    states_checked;
  int    members_checked;
  int    edges_added;

  // Channel dependency graph over (node, output port) channels
  bit    depends[NUM_CHANNELS][NUM_CHANNELS];
  bit    pick_seen[NUM_CHANNELS][NUM_CHANNELS];
  int    pick_from[$];
  int    pick_to[$];
  byte   visit_mark[NUM_CHANNELS];
  int    cycle_path[$];

  function automatic int channel_id(input node_t from_node, input port_e out_port);
    return int'(from_node) * 8 + int'(out_port);
  endfunction

  function automatic string channel_name(input int id);
    return $sformatf("%s->%s", node_name(node_t'(id / 8)), port_name(port_e'(id % 8)));
  endfunction

  function automatic bit in_mesh(input node_t n);
    return int'(n.x) < MESH_X && int'(n.y) < MESH_Y && int'(n.z) < MESH_Z;
  endfunction

  function automatic bit step_in_mesh(input node_t n, input port_e dir);
    case (dir)
      PORT_EAST:  return int'(n.x) + 1 < MESH_X;
      PORT_WEST:  return n.x > 0;
      PORT_NORTH: return int'(n.y) + 1 < MESH_Y;
      PORT_SOUTH: return n.y > 0;
      PORT_UP:    return int'(n.z) + 1 < MESH_Z;
      PORT_DOWN:  return n.z > 0;
      default:    return 1'b0;
    endcase
  endfunction

  function automatic void report_error(input string text);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR %s", text);
  endfunction

  // Evaluate the design for one state
  task automatic evaluate(input node_t at_node, input node_t to_dst, input port_e from_port,
                          input route_mode_e in_mode, output port_mask_t rtl_adm,
                          output port_e rtl_pick);
    node    = at_node;
    dst     = to_dst;
    in_port = from_port;
    mode    = in_mode;
    #1;
    rtl_adm  = adm;
    rtl_pick = pick;
  endtask

  // Check one state against the rules and the model
  task automatic check_state(input node_t at_node, input node_t to_dst, input port_e from_port,
                             input route_mode_e in_mode, input port_mask_t rtl_adm,
                             input port_e rtl_pick, input bit adm_unknown, input bit pick_unknown);
    port_mask_t expected_adm;
    port_e      expected_pick;
    port_mask_t minimal;
    string      where;

    where = $sformatf(
        "%s node %s in %s dst %s",
        mode_name(
            in_mode
        ),
        node_name(
            at_node
        ),
        port_name(
            from_port
        ),
        node_name(
            to_dst
        )
    );
    model_route(at_node, to_dst, from_port, in_mode, expected_adm, expected_pick);
    minimal = minimal_mask(at_node, to_dst);
    states_checked++;

    // Check for unknown outputs
    if (adm_unknown || pick_unknown) begin
      report_error($sformatf("%s: unknown output adm=%b pick=%b", where, rtl_adm, rtl_pick));
      return;
    end

    // Compare with the maximal set
    if (rtl_adm !== expected_adm) begin
      report_error($sformatf(
                   "%s: adm %s, model %s", where, mask_name(rtl_adm), mask_name(expected_adm)));
    end
    if (rtl_adm == '0) report_error($sformatf("%s: empty admissible set", where));

    // Check every member on its own
    if (at_node == to_dst) begin
      if (rtl_adm != port_bit(PORT_LOCAL)) begin
        report_error($sformatf("%s: at destination adm %s", where, mask_name(rtl_adm)));
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rtl_adm[p]) begin
          members_checked++;
          if (!minimal[p]) begin
            report_error($sformatf("%s: %s is not minimal", where, port_name(port_e'(p))));
          end else if (!legal_turn(at_node, from_port, port_e'(p), in_mode)) begin
            report_error($sformatf("%s: turn to %s is illegal", where, port_name(port_e'(p))));
          end else if (!can_reach(
                  node_step(at_node, port_e'(p)), port_opposite(port_e'(p)), to_dst, in_mode
              )) begin
            report_error($sformatf("%s: %s leads to a dead end", where, port_name(port_e'(p))));
          end
        end
      end
    end

    // Check the fixed pick
    if (!rtl_adm[rtl_pick]) begin
      report_error($sformatf(
                   "%s: pick %s outside adm %s", where, port_name(rtl_pick), mask_name(rtl_adm)));
    end
    if (rtl_pick != expected_pick) begin
      report_error($sformatf(
                   "%s: pick %s, model %s", where, port_name(rtl_pick), port_name(expected_pick)));
    end
  endtask

  // Depth-first cycle search from one channel; 1 on the stack, 2 finished
  function automatic bit find_cycle(input int id);
    visit_mark[id] = 1;
    cycle_path.push_back(id);
    for (int next = 0; next < NUM_CHANNELS; next++) begin
      if (depends[id][next]) begin
        if (visit_mark[next] == 1) begin
          cycle_path.push_back(next);
          return 1'b1;
        end
        if (visit_mark[next] == 0 && find_cycle(next)) return 1'b1;
      end
    end
    visit_mark[id] = 2;
    void'(cycle_path.pop_back());
    return 1'b0;
  endfunction

  // Report a cycle in the current dependency graph
  task automatic check_graph(input string title, input int edge_count);
    bit    has_cycle;
    string cycle_text;

    foreach (visit_mark[i]) visit_mark[i] = 0;
    cycle_path.delete();
    has_cycle = 1'b0;
    for (int c = 0; c < NUM_CHANNELS && !has_cycle; c++) begin
      if (visit_mark[c] == 0) has_cycle = find_cycle(c);
    end
    if (has_cycle) begin
      cycle_text = "";
      foreach (cycle_path[i]) cycle_text = {cycle_text, " ", channel_name(cycle_path[i])};
      report_error($sformatf("%s: channel dependency cycle:%s", title, cycle_text));
    end else begin
      $display("  %s: channel dependency graph has %0d edges and no cycle", title, edge_count);
    end
  endtask

  // Walk every state a legal route can reach in one mode
  task automatic run_mode(input route_mode_e in_mode);
    int         mode_states;
    int         mode_start_errors;
    bit         visited           [NUM_NODES] [NUM_PORTS];
    node_t      queue_node        [        $];
    port_e      queue_port        [        $];
    port_mask_t rtl_adm;
    port_e      rtl_pick;
    port_mask_t expected_adm;
    port_mask_t follow;
    node_t      at_node;
    port_e      from_port;
    node_t      next_node;
    int         per_port          [NUM_PORTS];

    $display("Checking %s mode", mode_name(in_mode));
    mode_states       = 0;
    mode_start_errors = errors;
    edges_added       = 0;
    foreach (per_port[p]) per_port[p] = 0;
    foreach (depends[a, b]) depends[a][b] = 1'b0;
    foreach (pick_seen[a, b]) pick_seen[a][b] = 1'b0;
    pick_from.delete();
    pick_to.delete();

    for (int d = 0; d < NUM_NODES; d++) begin
      node_t to_dst;
      to_dst = node_t'(d);
      if (!in_mesh(to_dst)) continue;
      foreach (visited[n, p]) visited[n][p] = 1'b0;

      // Seed with injection at every node
      for (int n = 0; n < NUM_NODES; n++) begin
        if (!in_mesh(node_t'(n))) continue;
        queue_node.push_back(node_t'(n));
        queue_port.push_back(PORT_LOCAL);
        visited[n][PORT_LOCAL] = 1'b1;
      end

      // Follow the union of design and model sets
      while (queue_node.size() > 0) begin
        at_node   = queue_node.pop_front();
        from_port = queue_port.pop_front();
        evaluate(at_node, to_dst, from_port, in_mode, rtl_adm, rtl_pick);
        check_state(at_node, to_dst, from_port, in_mode, rtl_adm, rtl_pick, $isunknown(rtl_adm),
                    $isunknown(rtl_pick));
        mode_states++;
        per_port[from_port]++;
        if ($isunknown(rtl_adm) || $isunknown(rtl_pick)) continue;
        expected_adm = model_adm(at_node, to_dst, from_port, in_mode);
        follow = rtl_adm | expected_adm | port_bit(rtl_pick);
        for (int p = 1; p < NUM_PORTS; p++) begin
          if (!follow[p]) continue;
          if (!step_in_mesh(at_node, port_e'(p))) begin
            report_error($sformatf(
                         "%s node %s in %s dst %s: %s leaves the mesh",
                         mode_name(
                             in_mode
                         ),
                         node_name(
                             at_node
                         ),
                         port_name(
                             from_port
                         ),
                         node_name(
                             to_dst
                         ),
                         port_name(
                             port_e'(p)
                         )
                         ));
            continue;
          end

          // Add the dependency from the input channel to this output
          if (from_port != PORT_LOCAL && (rtl_adm[p] || rtl_pick == port_e'(p))) begin
            logic [31:0] from_channel;
            logic [31:0] to_channel;
            from_channel = channel_id(node_step(at_node, from_port), port_opposite(from_port));
            to_channel   = channel_id(at_node, port_e'(p));
            if (!depends[from_channel][to_channel]) edges_added++;
            depends[from_channel][to_channel] = 1'b1;
            if (rtl_pick == port_e'(p) && !pick_seen[from_channel][to_channel]) begin
              pick_seen[from_channel][to_channel] = 1'b1;
              pick_from.push_back(from_channel);
              pick_to.push_back(to_channel);
            end
          end

          next_node = node_step(at_node, port_e'(p));
          if (!visited[next_node][port_opposite(port_e'(p))]) begin
            visited[next_node][port_opposite(port_e'(p))] = 1'b1;
            queue_node.push_back(next_node);
            queue_port.push_back(port_opposite(port_e'(p)));
          end
        end
      end
      if (d % 16 == 15) begin
        $display("  %s: %0d destinations done, %0d states, %0d errors", mode_name(in_mode), d + 1,
                 mode_states, errors - mode_start_errors);
      end
    end

    $display("  %s: %0d states checked (L %0d E %0d W %0d N %0d S %0d U %0d D %0d)", mode_name(
             in_mode), mode_states, per_port[PORT_LOCAL], per_port[PORT_EAST], per_port[PORT_WEST],
             per_port[PORT_NORTH], per_port[PORT_SOUTH], per_port[PORT_UP], per_port[PORT_DOWN]);

    // Search both dependency graphs for a cycle
    check_graph($sformatf("%s, adaptive and fixed", mode_name(in_mode)), edges_added);
    foreach (depends[a, b]) depends[a][b] = 1'b0;
    foreach (pick_from[i]) depends[pick_from[i]][pick_to[i]] = 1'b1;
    check_graph($sformatf("%s, fixed pick only", mode_name(in_mode)), pick_from.size());
  endtask

  // Check that the cycle search finds the cycles of fully adaptive minimal routing
  task automatic run_checker_selftest();
    port_mask_t minimal;
    bit         has_cycle;

    $display("Checking the cycle search on fully adaptive minimal routing");
    foreach (depends[a, b]) depends[a][b] = 1'b0;
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int d = 0; d < NUM_NODES; d++) begin
        minimal = minimal_mask(node_t'(n), node_t'(d));
        for (int p = 1; p < NUM_PORTS; p++) begin
          if (!step_in_mesh(node_t'(n), port_e'(p)) || minimal[p]) continue;
          for (int q = 1; q < NUM_PORTS; q++) begin
            if (minimal[q]) begin
              depends[channel_id(node_step(node_t'(n), port_e'(p)), port_opposite(port_e'(p)))][
                  channel_id(node_t'(n), port_e'(q))] = 1'b1;
            end
          end
        end
      end
    end
    foreach (visit_mark[i]) visit_mark[i] = 0;
    cycle_path.delete();
    has_cycle = 1'b0;
    for (int c = 0; c < NUM_CHANNELS && !has_cycle; c++) begin
      if (visit_mark[c] == 0) has_cycle = find_cycle(c);
    end
    if (has_cycle) begin
      $display("  cycle found through %0d channels", cycle_path.size());
    end else begin
      report_error("cycle search missed the cycles of fully adaptive routing");
    end
  endtask

  // Show one corner case and check it against the model and a stated value
  task automatic directed_case(input string title, input route_mode_e in_mode, input node_t at_node,
                               input port_e from_port, input node_t to_dst,
                               input port_mask_t stated_adm);
    port_mask_t rtl_adm;
    port_e      rtl_pick;
    port_mask_t expected_adm;

    evaluate(at_node, to_dst, from_port, in_mode, rtl_adm, rtl_pick);
    expected_adm = model_adm(at_node, to_dst, from_port, in_mode);
    $display("Case %s: %s node %s in %s dst %s minimal %s -> design adm %s pick %s, model %s",
             title, mode_name(in_mode), node_name(at_node), port_name(from_port), node_name(to_dst
             ), mask_name(minimal_mask(at_node, to_dst)), mask_name(rtl_adm), port_name(rtl_pick),
             mask_name(expected_adm));
    if (expected_adm != stated_adm) begin
      report_error(
          $sformatf(
          "case %s: model %s, stated %s", title, mask_name(expected_adm), mask_name(stated_adm)));
    end
    if (stated_adm != '0) begin
      check_state(at_node, to_dst, from_port, in_mode, rtl_adm, rtl_pick, $isunknown(rtl_adm),
                  $isunknown(rtl_pick));
    end
  endtask

  task automatic run_corner_cases();
    node_t at_node;
    node_t to_dst;

    // Row rule 5 forbids the turn the destination row needs
    at_node = '{z: 2'd0, y: 2'd1, x: 2'd0};
    to_dst  = '{z: 2'd0, y: 2'd0, x: 2'd2};
    directed_case("row-5", MODE_BALANCED, at_node, PORT_NORTH, to_dst, port_bit(PORT_EAST));

    // Row rule 4 in an odd row
    at_node = '{z: 2'd2, y: 2'd1, x: 2'd0};
    to_dst  = '{z: 2'd2, y: 2'd2, x: 2'd2};
    directed_case("row-4", MODE_BALANCED, at_node, PORT_LOCAL, to_dst, port_bit(PORT_NORTH));

    // Column rule 1 forbids the West turn in the remaining column
    at_node = '{z: 2'd0, y: 2'd0, x: 2'd1};
    to_dst  = '{z: 2'd0, y: 2'd2, x: 2'd0};
    directed_case("column-1", MODE_CONV, at_node, PORT_LOCAL, to_dst, port_bit(PORT_WEST));

    // Column rule 2 at the destination column in an odd plane
    at_node = '{z: 2'd1, y: 2'd0, x: 2'd1};
    to_dst  = '{z: 2'd1, y: 2'd3, x: 2'd2};
    directed_case("column-2", MODE_BALANCED, at_node, PORT_WEST, to_dst, port_bit(PORT_NORTH));

    // Rule 3 leaves only Down at the source in an odd plane
    at_node = '{z: 2'd1, y: 2'd0, x: 2'd0};
    to_dst  = '{z: 2'd0, y: 2'd0, x: 2'd2};
    directed_case("rule-3", MODE_BALANCED, at_node, PORT_LOCAL, to_dst, port_bit(PORT_DOWN));

    // State no legal route enters; its set is empty by the rules
    at_node = '{z: 2'd1, y: 2'd0, x: 2'd1};
    to_dst  = '{z: 2'd0, y: 2'd0, x: 2'd2};
    directed_case("unreachable", MODE_BALANCED, at_node, PORT_WEST, to_dst, '0);

    // Dimension order
    at_node = '{z: 2'd0, y: 2'd0, x: 2'd0};
    to_dst  = '{z: 2'd3, y: 2'd3, x: 2'd3};
    directed_case("xyz", MODE_XYZ, at_node, PORT_LOCAL, to_dst, port_bit(PORT_EAST));
  endtask

  // Stop a hung run
  initial begin
    #50_000_000;
    $display("TEST FAILED %s: watchdog expired", test_name);
    $fatal(1);
  end

  initial begin
    logic [31:0] mode_arg;

    if (!$value$plusargs("test=%s", test_name)) test_name = "route";
    errors          = 0;
    states_checked  = 0;
    members_checked = 0;

    if ($test$plusargs("corner")) begin
      run_corner_cases();
      run_checker_selftest();
    end else if ($value$plusargs("mode=%d", mode_arg)) begin
      run_mode(route_mode_e'(mode_arg[1:0]));
    end else begin
      run_mode(MODE_BALANCED);
      run_mode(MODE_CONV);
      run_mode(MODE_XYZ);
    end

    $display("Route check: %0d states, %0d set members, %0d errors", states_checked,
             members_checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d route errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
