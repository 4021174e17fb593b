// Mesh scenarios: sustained load

  localparam int unsigned SAT_UNIFORM = 0;
  localparam int unsigned SAT_TRANSPOSE = 1;
  localparam int unsigned SAT_HOTSPOT = 2;

  typedef struct {
    real offered;
    real accepted;
    real latency;
    bit  drained;
  } sat_step_t;

  typedef struct {
    string pattern;
    string mode;
    real   zero_load;
    real   saturation;
    bit    reached;
    real   accepted_max;
    int    steps;
  } sat_row_t;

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
    sat_window = 1'b1;
    wait_cycles(window);
    sat_window = 1'b0;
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

  // Sweep one pattern in the current mode and record its row
  task automatic sat_sweep(int unsigned pattern, string mode, ref real loads[$]);
    sat_row_t row;
    real previous_load;
    real previous_latency;
    row.pattern = sat_pattern_name(pattern);
    row.mode = mode;
    row.reached = 1'b0;
    row.accepted_max = 0.0;
    row.steps = 0;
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

  // Print the table, compare the modes and judge the requirement
  function automatic void sat_report();
    $display("saturation table: saturation is where mean latency reaches 3 x zero-load,");
    $display("saturation table: interpolated linearly between the two steps around it.");
    $display("sat | %s | %s | zero-load | saturation | max accepted |", sat_pad("pattern", 9),
             sat_pad("mode", 19));
    foreach (sat_rows[i])
      $display("sat | %s | %s | %9.1f | %s%9.3f | %12.3f |", sat_pad(sat_rows[i].pattern, 9),
               sat_pad(sat_rows[i].mode, 19), sat_rows[i].zero_load,
               sat_rows[i].reached ? " " : ">", sat_rows[i].saturation, sat_rows[i].accepted_max);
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

  // Sweep the chosen patterns in balanced mode with cost selection, then in conventional mode
  task automatic run_saturation();
    string patterns;
    string modes;
    real loads[$];
    int unsigned chosen[$];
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
    if (loads.size() == 0) fail("+sat_loads gives no step");
    $display("saturation: %0d steps from %0.2f to %0.2f flits/cycle/node, %0.1f flits per transaction on average, %0d%% of hotspot traffic to the hotspot",
             loads.size(), loads[0], loads[loads.size()-1], sat_mean_flits(),
             plusarg_uint("sat_hot_pct", 20));
    wait_cycles(plusarg_uint("start_delay", 200));

    foreach (chosen[i]) sat_sweep(chosen[i], "balanced/cost", loads);
    if (modes == "both") begin
      set_mode_all(1, 1);
      foreach (chosen[i]) sat_sweep(chosen[i], "conventional/buffer", loads);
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
