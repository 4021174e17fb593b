// Mesh scenarios: sustained load

  localparam int unsigned SAT_UNIFORM = 0;
  localparam int unsigned SAT_TRANSPOSE = 1;
  localparam int unsigned SAT_HOTSPOT = 2;

  localparam int unsigned SAT_AXES = 3;

  typedef struct {
    real load;
    real offered;
    real accepted;
    real latency;
    bit  drained;
    real multi_share;
    real stale_share;
    real lag_mean;
    real lag_p90;
    real lag_max;
    real differs_share;
    real count_mean;
    real count_max;
    real count_clamp_share;
    real value_mean;
    real value_p90;
    real value_max;
    real value_max_share;
    real util[MESH_Z][SAT_AXES];
  } sat_step_t;

  typedef struct {
    string     pattern;
    string     mode;
    string     routing;
    string     selection;
    real       zero_load;
    real       saturation;
    bit        reached;
    real       accepted_max;
    int        steps;
    sat_step_t below;
    sat_step_t above;
    bit        has_below;
  } sat_row_t;

  // Counters of the monitor bound into every router of the tile library
  import "DPI-C" function void bn_sat_mon_enable(input int on);
  import "DPI-C" function void bn_sat_mon_clear();
  import "DPI-C" function longint bn_sat_mon_flits(input int node, input int port);
  import "DPI-C" function real bn_sat_mon_figure(input string name);

  // Generator controls shared by every node
  bit                   sat_on;
  int unsigned          sat_threshold;
  bit                   sat_window;
  int unsigned          sat_pattern;
  int unsigned          sat_hot_pct;
  logic [NUM_NODES-1:0] sat_hot_mask;
  int unsigned          sat_shots        [N];
  int unsigned          sat_partner      [N];

  // Generator counters per node
  longint unsigned      sat_window_flits [N];
  longint unsigned      sat_accepted     [N];
  longint unsigned      sat_meas_created [N];
  longint unsigned      sat_meas_done    [N];
  longint unsigned      sat_meas_lat_sum [N];
  int unsigned          sat_backlog      [N];

  sat_row_t             sat_rows         [$];

  // The generator's knobs are plain variables of a model, written in blocking order.
  /* verilator lint_off BLKSEQ */
  for (genvar n = 0; n < N; n++) begin : g_sat_link
    localparam int unsigned Z = n / T;

    // Copy the controls into the node's generator and read its counters back
    always @(posedge clk[Z]) begin
      g_node[n].u_node.u_init.load_on = sat_on;
      g_node[n].u_node.u_init.load_threshold = sat_threshold;
      g_node[n].u_node.u_init.load_window = sat_window;
      g_node[n].u_node.u_init.load_pattern = sat_pattern;
      g_node[n].u_node.u_init.load_partner = sat_partner[n];
      g_node[n].u_node.u_init.load_hot_pct = sat_hot_pct;
      g_node[n].u_node.u_init.load_hot_mask = sat_hot_mask;
      g_node[n].u_node.u_init.load_shots = sat_shots[n];
      sat_window_flits[n] = g_node[n].u_node.u_init.load_window_flits;
      sat_accepted[n] = g_node[n].u_node.u_init.load_accepted_flits;
      sat_meas_created[n] = g_node[n].u_node.u_init.load_meas_created;
      sat_meas_done[n] = g_node[n].u_node.u_init.load_meas_done;
      sat_meas_lat_sum[n] = g_node[n].u_node.u_init.load_meas_lat_sum;
      sat_backlog[n] = g_node[n].u_node.u_init.aw_q.size() + g_node[n].u_node.u_init.ar_q.size();
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic longint unsigned sat_sum(longint unsigned values[N]);
    longint unsigned total;
    total = 0;
    for (int n = 0; n < N; n++) total += values[n];
    return total;
  endfunction

  function automatic int unsigned sat_backlog_total();
    int unsigned total;
    total = 0;
    for (int n = 0; n < N; n++) total += sat_backlog[n];
    return total;
  endfunction

  // Mean flits per transaction: a read is 1 request flit plus a head and its data, a write a
  // head and its data plus 1 response flit, for 1 to load_lines whole lines of two beats
  function automatic real sat_mean_flits();
    return 2.0 + real'(plusarg_uint("load_lines", 4) + 1);
  endfunction

  function automatic string sat_pattern_name(int unsigned pattern);
    case (pattern)
      SAT_UNIFORM: return "uniform";
      SAT_TRANSPOSE: return "transpose";
      default: return "hotspot";
    endcase
  endfunction

  // Set the pattern: transpose partners and the hotspot on the central tiles of the top tier
  task automatic sat_set_pattern(int unsigned pattern);
    sat_pattern = pattern;
    sat_hot_pct = plusarg_uint("sat_hot_pct", 20);
    sat_hot_mask = '0;
    for (int n = 0; n < N; n++) begin
      int unsigned x;
      int unsigned y;
      int unsigned z;
      x = n % MESH_X;
      y = (n % T) / MESH_X;
      z = n / T;
      sat_partner[n] = node_id((MESH_Z - 1 - z) * T + (MESH_Y - 1 - y) * MESH_X + (MESH_X - 1 - x));
      if (z == MESH_Z - 1 &&
          (MESH_X <= 2 || (x >= MESH_X / 2 - 1 && x <= MESH_X / 2)) &&
          (MESH_Y <= 2 || (y >= MESH_Y / 2 - 1 && y <= MESH_Y / 2)))
        sat_hot_mask[node_id(n)] = 1'b1;
    end
  endtask

  // Wait until every generator is idle and nothing is open, or fail after limit cycles
  task automatic sat_wait_idle(int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (!all_done() || sat_backlog_total() != 0) begin
      @(posedge clk[0]);
      waited++;
      if (waited > limit)
        fail($sformatf("%s: network not drained after %0d cycles, %0d open, %0d queued", what,
                       limit, sb.open_count(), sat_backlog_total()));
    end
  endtask

  // Zero-load latency: one transaction in flight at a time, from sources spread over the mesh
  task automatic sat_zero_load(output real latency);
    int unsigned samples;
    longint unsigned done_before;
    longint unsigned sum_before;
    samples = plusarg_uint("sat_zero_samples", 64);
    done_before = sat_sum(sat_meas_done);
    sum_before = sat_sum(sat_meas_lat_sum);
    sat_threshold = 0;
    sat_window = 1'b1;
    sat_on = 1'b1;
    wait_cycles(4);
    for (int k = 0; k < int'(samples); k++) begin
      int source;
      longint unsigned target_done;
      source = int'(test_rng.range(0, N - 1));
      target_done = sat_sum(sat_meas_done) + 1;
      sat_shots[source]++;
      while (sat_sum(sat_meas_done) < target_done) @(posedge clk[0]);
      wait_cycles(8);
    end
    sat_window = 1'b0;
    sat_on = 1'b0;
    wait_cycles(4);
    latency = real'(sat_sum(sat_meas_lat_sum) - sum_before) /
        real'(sat_sum(sat_meas_done) - done_before);
  endtask

  // Directed links that leave plane z along an axis
  function automatic int unsigned sat_links(int unsigned z, int unsigned axis);
    case (axis)
      0: return 2 * (MESH_X - 1) * MESH_Y;
      1: return 2 * (MESH_Y - 1) * MESH_X;
      default: return ((z + 1 < MESH_Z) ? T : 0) + ((z > 0) ? T : 0);
    endcase
  endfunction

  // Read the router monitors after a measurement window
  function automatic void sat_monitor_figures(int unsigned window, ref sat_step_t step);
    longint unsigned flits[MESH_Z][SAT_AXES];
    flits = '{default: 0};
    for (int n = 0; n < N; n++) begin
      for (int p = 1; p < NUM_PORTS; p++)
        flits[n/T][(p-1)/2] += 64'(bn_sat_mon_flits(int'(node_id(n)), p));
    end
    for (int z = 0; z < MESH_Z; z++) begin
      for (int a = 0; a < SAT_AXES; a++) begin
        step.util[z][a] = sat_links(z, a) == 0 ? 0.0 :
            real'(flits[z][a]) / real'(sat_links(z, a) * window);
      end
    end
    step.multi_share = bn_sat_mon_figure("multi_share");
    step.stale_share = bn_sat_mon_figure("stale_share");
    step.lag_mean = bn_sat_mon_figure("lag_mean");
    step.lag_p90 = bn_sat_mon_figure("lag_p90");
    step.lag_max = bn_sat_mon_figure("lag_max");
    step.differs_share = bn_sat_mon_figure("differs_share");
    step.count_mean = bn_sat_mon_figure("count_mean");
    step.count_max = bn_sat_mon_figure("count_max");
    step.count_clamp_share = bn_sat_mon_figure("count_clamp_share");
    step.value_mean = bn_sat_mon_figure("value_mean");
    step.value_p90 = bn_sat_mon_figure("value_p90");
    step.value_max = bn_sat_mon_figure("value_max");
    step.value_max_share = bn_sat_mon_figure("value_max_share");
  endfunction

  // One load step: warm-up, measurement window, then drain of the measured transactions
  task automatic sat_step(real load, output sat_step_t step);
    int unsigned warmup;
    int unsigned window;
    int unsigned drain_limit;
    int unsigned waited;
    longint unsigned created_before;
    longint unsigned offered_before;
    longint unsigned accepted_before;
    longint unsigned done_before;
    longint unsigned sum_before;
    longint unsigned created;
    longint unsigned done;
    longint unsigned open;
    real lat_sum;
    step.load = load;
    warmup = plusarg_uint("sat_warmup", 500);
    window = plusarg_uint("sat_window", 1000);
    drain_limit = plusarg_uint("sat_drain_limit", 4000);

    // Run open loop at the offered load
    sat_threshold = 32'(longint'(load / sat_mean_flits() * 4294967296.0));
    sat_on = 1'b1;
    wait_cycles(warmup);

    // Measure over the window
    created_before = sat_sum(sat_meas_created);
    offered_before = sat_sum(sat_window_flits);
    accepted_before = sat_sum(sat_accepted);
    done_before = sat_sum(sat_meas_done);
    sum_before = sat_sum(sat_meas_lat_sum);
    bn_sat_mon_clear();
    bn_sat_mon_enable(1);
    sat_window = 1'b1;
    wait_cycles(window);
    sat_window = 1'b0;
    bn_sat_mon_enable(0);
    sat_monitor_figures(window, step);
    wait_cycles(2);
    step.offered = real'(sat_sum(sat_window_flits) - offered_before) / real'(window * N);
    step.accepted = real'(sat_sum(sat_accepted) - accepted_before) / real'(window * N);
    created = sat_sum(sat_meas_created) - created_before;

    // Keep the load on until every measured transaction has completed
    waited = 0;
    while (sat_sum(sat_meas_done) - done_before < created && waited < drain_limit) begin
      @(posedge clk[0]);
      waited++;
    end
    done = sat_sum(sat_meas_done) - done_before;
    open = created - done;
    step.drained = open == 0;

    // Count a transaction still open at the cut-off at its age then, so the mean is a lower bound
    lat_sum = real'(sat_sum(sat_meas_lat_sum) - sum_before) + real'(open) * real'(waited);
    step.latency = created != 0 ? lat_sum / real'(created) : 0.0;
    $display("%0t cycle %0d: load %0.3f offered %0.3f accepted %0.3f flits/cycle/node, latency %0.1f cycles over %0d transactions%s, %0d queued at the sources",
             $time, cycle, load, step.offered, step.accepted, step.latency, created,
             step.drained ? "" : $sformatf(" (%0d still open after %0d cycles)", open, waited),
             sat_backlog_total());
    $display("%0t cycle %0d: load %0.3f adaptive heads with a choice %0.3f, stale rank %0.3f, lag mean %0.1f p90 %0.0f max %0.0f cycles, choice differs from the copies %0.3f",
             $time, cycle, load, step.multi_share, step.stale_share, step.lag_mean, step.lag_p90,
             step.lag_max, step.differs_share);
    $display("%0t cycle %0d: load %0.3f count mean %0.2f max %0.0f at clamp %0.3f, sent cost mean %0.1f p90 %0.0f max %0.0f, share at %0d %0.4f",
             $time, cycle, load, step.count_mean, step.count_max, step.count_clamp_share,
             step.value_mean, step.value_p90, step.value_max, COST_MAX, step.value_max_share);
    $fflush();

    // Stop the sources and let the network empty before the next step
    sat_on = 1'b0;
    sat_wait_idle(plusarg_uint("sat_flush_limit", 60000), $sformatf("load %0.3f", load));
    wait_cycles(50);
  endtask

  // Read the step loads, in hundredths of a flit per cycle per node
  function automatic void sat_loads(ref real loads[$]);
    string text;
    int unsigned value;
    bit digits;
    if (!$value$plusargs("sat_loads=%s", text)) text = "10,20,30,35,40,45,50";
    value = 0;
    digits = 1'b0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] >= "0" && text[i] <= "9") begin
        value = value * 10 + int'(text[i]) - int'("0");
        digits = 1'b1;
      end else if (digits) begin
        loads.push_back(real'(value) / 100.0);
        value = 0;
        digits = 1'b0;
      end
    end
  endfunction

  // Routing and selection names of a mode code
  function automatic string sat_routing_name(int unsigned route);
    case (route)
      bn_csr_map_pkg::ROUTE_BALANCED: return "balanced";
      bn_csr_map_pkg::ROUTE_CONVENTIONAL: return "conventional";
      default: return "xyz";
    endcase
  endfunction

  function automatic string sat_selection_name(int unsigned route, int unsigned sel);
    if (route == bn_csr_map_pkg::ROUTE_XYZ) return "fixed";
    return sel == bn_csr_map_pkg::SEL_COST ? "cost" : "buffer";
  endfunction

  // Sweep one pattern in the current mode and record its row
  task automatic sat_sweep(int unsigned pattern, int unsigned route, int unsigned sel,
                           ref real loads[$]);
    sat_row_t row;
    string mode;
    real previous_load;
    real previous_latency;
    row.pattern = sat_pattern_name(pattern);
    row.routing = sat_routing_name(route);
    row.selection = sat_selection_name(route, sel);
    row.mode = {row.routing, "/", row.selection};
    row.reached = 1'b0;
    row.has_below = 1'b0;
    row.accepted_max = 0.0;
    row.steps = 0;
    mode = row.mode;
    sat_set_pattern(pattern);
    $display("%0t cycle %0d: sweep of %s traffic, %s", $time, cycle, row.pattern, mode);

    sat_zero_load(row.zero_load);
    $display("%0t cycle %0d: %s %s zero-load latency %0.1f cycles", $time, cycle, row.pattern,
             mode, row.zero_load);
    $fflush();
    row.saturation = loads[loads.size()-1];

    // Step up until the mean latency reaches three times zero-load, then interpolate linearly
    previous_load = 0.0;
    previous_latency = row.zero_load;
    foreach (loads[i]) begin
      sat_step_t step;
      sat_step(loads[i], step);
      row.steps++;
      row.above = step;
      if (route != bn_csr_map_pkg::ROUTE_XYZ && bn_sat_mon_figure("heads") <= 0.0)
        fail($sformatf("%s %s: the router monitors saw no adaptive head at load %0.3f",
                       row.pattern, mode, loads[i]));
      if (step.accepted > row.accepted_max) row.accepted_max = step.accepted;
      if (i == 0)
        check(step.drained && step.accepted > 0.8 * step.offered && step.accepted < 1.2 * step.offered,
              $sformatf("%s %s: first step carried its load (offered %0.3f, accepted %0.3f)",
                        row.pattern, mode, step.offered, step.accepted));
      if (step.latency >= 3.0 * row.zero_load) begin
        row.reached = 1'b1;
        row.saturation = previous_load + (loads[i] - previous_load) *
            (3.0 * row.zero_load - previous_latency) / (step.latency - previous_latency);
        break;
      end
      row.below = step;
      row.has_below = 1'b1;
      previous_load = loads[i];
      previous_latency = step.latency;
    end
    sat_rows.push_back(row);
  endtask

  function automatic string sat_pad(string text, int unsigned width);
    string padded;
    padded = text;
    while (padded.len() < int'(width)) padded = {padded, " "};
    return padded;
  endfunction

  // Print one row of the monitor table
  function automatic void sat_report_step(sat_row_t row, string which, sat_step_t step);
    $display("satmon | %s | %s | %s | %s | %5.2f | %5.3f | %5.3f | %5.3f | %5.1f | %3.0f | %3.0f | %5.3f | %5.2f | %4.0f | %5.3f | %5.1f | %3.0f | %3.0f | %6.4f |",
             sat_pad(row.pattern, 9), sat_pad(row.routing, 12), sat_pad(row.selection, 6),
             sat_pad(which, 5), step.load, step.accepted, step.multi_share, step.stale_share,
             step.lag_mean, step.lag_p90, step.lag_max, step.differs_share, step.count_mean,
             step.count_max, step.count_clamp_share, step.value_mean, step.value_p90,
             step.value_max, step.value_max_share);
  endfunction

  function automatic void sat_report_links(sat_row_t row, string which, sat_step_t step);
    string text;
    text = "";
    for (int z = 0; z < MESH_Z; z++)
      text = {text, $sformatf(" %5.3f %5.3f %5.3f |", step.util[z][0], step.util[z][1], step.util[z][2])};
    $display("satlink | %s | %s | %s | %s | %5.2f |%s", sat_pad(row.pattern, 9),
             sat_pad(row.routing, 12), sat_pad(row.selection, 6), sat_pad(which, 5), step.load, text);
  endfunction

  // Print the table, compare the modes and judge the requirement
  function automatic void sat_report();
    string plane_head;
    $display("saturation table: saturation is where mean latency reaches 3 x zero-load,");
    $display("saturation table: interpolated linearly between the two steps around it.");
    $display("sat | %s | %s | %s | zero-load | saturation | max accepted |", sat_pad("pattern", 9),
             sat_pad("routing", 12), sat_pad("selection", 9));
    foreach (sat_rows[i])
      $display("sat | %s | %s | %s | %9.1f | %s%9.3f | %12.3f |", sat_pad(sat_rows[i].pattern, 9),
               sat_pad(sat_rows[i].routing, 12), sat_pad(sat_rows[i].selection, 9),
               sat_rows[i].zero_load, sat_rows[i].reached ? " " : ">", sat_rows[i].saturation,
               sat_rows[i].accepted_max);

    // Monitor figures at the last load below saturation and the first at or above it
    $display("monitor table: choice is the share of adaptive heads with more than one admissible output;");
    $display("monitor table: stale is the share of those whose rank missed a newer neighbor copy, lag the cycles since");
    $display("monitor table: that copy changed; differs is the share choosing otherwise than the copies held then;");
    $display("monitor table: c is the routed-flit count per router cycle, sent the cost entries on the sideband.");
    $display("satmon | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s |",
             sat_pad("pattern", 9), sat_pad("routing", 12), sat_pad("select", 6), "step ", " load",
             "accep", "choic", "stale", "lag  ", "p90", "max", "diffs", "c mea", "cmax",
             "c@clp", "sent ", "p90", "max", "at 254");
    foreach (sat_rows[i]) begin
      if (sat_rows[i].has_below) sat_report_step(sat_rows[i], "below", sat_rows[i].below);
      sat_report_step(sat_rows[i], sat_rows[i].reached ? "above" : "last", sat_rows[i].above);
    end
    plane_head = "";
    for (int z = 0; z < MESH_Z; z++) plane_head = {plane_head, $sformatf(" z=%0d x     y     z     |", z)};
    $display("link table: flits per directed link and cycle, per plane and axis (z counts the Up and Down links leaving the plane)");
    $display("satlink | %s | %s | %s | %s | %s |%s", sat_pad("pattern", 9), sat_pad("routing", 12),
             sat_pad("select", 6), "step ", " load", plane_head);
    foreach (sat_rows[i]) begin
      if (sat_rows[i].has_below) sat_report_links(sat_rows[i], "below", sat_rows[i].below);
      sat_report_links(sat_rows[i], sat_rows[i].reached ? "above" : "last", sat_rows[i].above);
    end

    foreach (sat_rows[i]) begin
      foreach (sat_rows[j]) begin
        if (sat_rows[j].pattern != sat_rows[i].pattern || i == j) continue;
        if (sat_rows[i].mode != "balanced/cost" || sat_rows[j].mode != "conventional/buffer")
          continue;
        if (sat_rows[i].saturation < sat_rows[j].saturation)
          $display("sat LOSS: %s traffic saturates at %0.3f in balanced mode with cost selection, below %0.3f in conventional mode with buffer-level selection",
                   sat_rows[i].pattern, sat_rows[i].saturation, sat_rows[j].saturation);
        else
          $display("sat gain: %s traffic saturates at %0.3f in balanced mode with cost selection against %0.3f in conventional mode with buffer-level selection",
                   sat_rows[i].pattern, sat_rows[i].saturation, sat_rows[j].saturation);
      end
    end

    // Judge the uniform target on the full mesh only
    foreach (sat_rows[i]) begin
      if (MESH_X != 4 || MESH_Y != 4 || MESH_Z != 4) continue;
      if (sat_rows[i].pattern != "uniform" || sat_rows[i].mode != "balanced/cost") continue;
      check(sat_rows[i].saturation >= 0.30, $sformatf(
            "uniform saturation in balanced mode with cost selection %0.3f >= 0.30 flits/cycle/node",
            sat_rows[i].saturation));
    end
  endfunction

  // Parse the mode list: both, all, balanced, or names such as balanced/cost and xyz
  task automatic sat_mode_list(string text, ref int unsigned routes[$],
                             ref int unsigned sels[$]);
    string names[$];
    string word;
    case (text)
      "both": names = '{"balanced/cost", "conventional/buffer"};
      "balanced": names = '{"balanced/cost"};
      "all":
      names = '{
          "balanced/cost",
          "balanced/buffer",
          "conventional/cost",
          "conventional/buffer",
          "xyz"
      };
      default: begin
        word = "";
        for (int i = 0; i <= text.len(); i++) begin
          if (i == text.len() || text[i] == ",") begin
            if (word.len() != 0) names.push_back(word);
            word = "";
          end else begin
            word = {word, string'(text[i])};
          end
        end
      end
    endcase
    foreach (names[i]) begin
      case (names[i])
        "balanced/cost": begin
          routes.push_back(bn_csr_map_pkg::ROUTE_BALANCED);
          sels.push_back(bn_csr_map_pkg::SEL_COST);
        end
        "balanced/buffer": begin
          routes.push_back(bn_csr_map_pkg::ROUTE_BALANCED);
          sels.push_back(bn_csr_map_pkg::SEL_BUFFER);
        end
        "conventional/cost": begin
          routes.push_back(bn_csr_map_pkg::ROUTE_CONVENTIONAL);
          sels.push_back(bn_csr_map_pkg::SEL_COST);
        end
        "conventional/buffer": begin
          routes.push_back(bn_csr_map_pkg::ROUTE_CONVENTIONAL);
          sels.push_back(bn_csr_map_pkg::SEL_BUFFER);
        end
        "xyz": begin
          routes.push_back(bn_csr_map_pkg::ROUTE_XYZ);
          sels.push_back(bn_csr_map_pkg::SEL_COST);
        end
        default: fail($sformatf("unknown mode %s in +sat_modes=%s", names[i], text));
      endcase
    end
  endtask

  // Sweep the chosen patterns in each chosen mode, starting from the reset mode
  task automatic run_saturation();
    string patterns;
    string modes;
    real loads[$];
    int unsigned chosen[$];
    int unsigned routes[$];
    int unsigned sels[$];
    int unsigned route_now;
    int unsigned sel_now;
    logic [31:0] cost_cfg;
    sat_loads(loads);
    if (!$value$plusargs("sat_patterns=%s", patterns)) patterns = "all";
    if (!$value$plusargs("sat_modes=%s", modes)) modes = "both";
    case (patterns)
      "uniform": chosen.push_back(SAT_UNIFORM);
      "transpose": chosen.push_back(SAT_TRANSPOSE);
      "hotspot": chosen.push_back(SAT_HOTSPOT);
      "all": chosen = '{SAT_UNIFORM, SAT_TRANSPOSE, SAT_HOTSPOT};
      default: fail($sformatf("unknown +sat_patterns=%s", patterns));
    endcase
    sat_mode_list(modes, routes, sels);
    if (loads.size() == 0) fail("+sat_loads gives no step");
    if (routes.size() == 0) fail($sformatf("+sat_modes=%s gives no mode", modes));
    $display("saturation: %0d steps from %0.2f to %0.2f flits/cycle/node, %0.1f flits per transaction on average, %0d%% of hotspot traffic to the hotspot, %0d modes",
             loads.size(), loads[0], loads[loads.size()-1], sat_mean_flits(),
             plusarg_uint("sat_hot_pct", 20), routes.size());
    wait_cycles(plusarg_uint("start_delay", 200));

    // Set other cost settings in every tier, when asked
    if ($value$plusargs("sat_cost_cfg=%h", cost_cfg)) begin
      $display("saturation: COST_CFG %08h in every tier", cost_cfg);
      for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_COST_CFG, cost_cfg);
    end

    route_now = bn_csr_map_pkg::ROUTE_BALANCED;
    sel_now = bn_csr_map_pkg::SEL_COST;
    foreach (routes[m]) begin
      if (routes[m] != route_now || sels[m] != sel_now) set_mode_all(routes[m], sels[m]);
      route_now = routes[m];
      sel_now = sels[m];
      foreach (chosen[i]) sat_sweep(chosen[i], routes[m], sels[m], loads);
    end
    sat_report();
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_sat_scenario(string name, output bit found);
    found = 1'b0;
    case (name)
      "saturation": begin
        found = 1'b1;
        run_saturation();
      end
      default: found = 1'b0;
    endcase
  endtask
