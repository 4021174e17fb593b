// Mesh scenarios: reset release skew

  // Tell the scoreboard when a tier reports over the bond that it has left recovery
  for (genvar z = 0; z < MESH_Z; z++) begin : g_exit_watch
    logic up_q;
    logic down_q;

    always @(posedge clk[z]) begin
      bond_tier_t up;
      bond_tier_t down;
      up   = bond_tier_t'(up_tier_o[z]);
      down = bond_tier_t'(down_tier_o[z]);
      if (sb != null && ((up.held_busy && up_q === 1'b0) || (down.held_busy && down_q === 1'b0)))
        sb.recovery_exit($time);
      up_q   <= up.held_busy;
      down_q <= down.held_busy;
    end
  end

  // One skew point: the edge of each tier's own clock at which each reset pin rises, counted
  // from a common start. SKEW_BASE edges come first, so that offsets may be negative. The pulse
  // axis counts from the assertion instead, so that the pins may rise inside the sequencer's hold.
  localparam int SKEW_BASE = 16;

  int skew_por[MESH_Z];
  int skew_rst[MESH_Z];
  logic [MESH_Z-1:0] skew_mask;
  bit skew_use_por;
  int unsigned skew_frac;
  bit skew_watch;
  time skew_open[N];
  int unsigned skew_open_edge[N];
  int unsigned skew_failed_points;
  string skew_failed_list;

  // Find each node's first cycle after its tier's reset. The reset pin model gives it once it
  // runs, because the ports of a short pulse are still open when the pins rise. At power-on the
  // port alone shows it.
  for (genvar n = 0; n < N; n++) begin : g_skew_watch
    localparam int unsigned Z = n / T;
    int unsigned edges;
    time low_at = 0;
    bit modeled = 1'b0;

    always @(posedge clk[Z]) begin
      if (!dev_rst_n[Z]) begin
        edges = 0;
        low_at = $time;
        modeled = pin_started[Z];
      end else if (skew_watch && skew_open[n] == 0) begin
        edges++;
        if (pin_check && modeled) begin
          if (pin_first_at[n] > low_at) begin
            skew_open[n] = pin_first_at[n];
            skew_open_edge[n] = pin_first_at[n] == $time ? edges : edges - 1;
          end
        end else if (s_arready[n] || s_awready[n]) begin
          skew_open[n] = $time;
          skew_open_edge[n] = edges;
        end
      end
    end
  end

  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic int unsigned port_of(int unsigned id);
    for (int n = 0; n < N; n++) if (node_id(n) == id) return n;
    return N;
  endfunction

  function automatic string offsets_text();
    string text;
    text = "";
    for (int z = 0; z < MESH_Z; z++) begin
      if (!skew_mask[z]) continue;
      text = {text, $sformatf(" t%0d:", z)};
      if (skew_use_por) text = {text, $sformatf("por%0d/", skew_por[z])};
      text = {text, $sformatf("rst%0d", skew_rst[z])};
    end
    return $sformatf("%s, %0d ps after the edge", text.substr(1, text.len() - 1), skew_frac);
  endfunction

  // Set the offsets of point d along the chosen axis
  function automatic void skew_set(string axis, int d, int unsigned tier);
    for (int z = 0; z < MESH_Z; z++) begin
      skew_por[z] = 0;
      skew_rst[z] = 0;
      case (axis)
        "por_rst": skew_rst[z] = d;
        "tier": begin
          skew_por[z] = d * z;
          skew_rst[z] = d * z;
        end
        "single":
        if (z == int'(tier)) begin
          skew_por[z] = d;
          skew_rst[z] = d;
        end
        "single_rst": if (z == int'(tier)) skew_rst[z] = d;
        "pulse": begin
          skew_por[z] = d - SKEW_BASE;
          skew_rst[z] = d - SKEW_BASE;
        end
        default: ;
      endcase
    end
  endfunction

  // Release each tier's pins at its offsets when asked, and tell the scoreboard as they rise
  // and as the ports open. The event controls stay in static processes, because Verilator cannot evaluate an edge
  // of a clock picked by a variable in a forked process.
  bit skew_go[MESH_Z];
  bit skew_tell;
  int unsigned skew_opens[MESH_Z];

  for (genvar z = 0; z < MESH_Z; z++) begin : g_skew_release
    initial begin
      skew_go[z] = 1'b0;
      forever begin
        wait (skew_go[z]);
        fork
          begin
            repeat (SKEW_BASE + skew_por[z]) @(posedge clk[z]);
            #(skew_frac);
            por_n[z] = 1'b1;
          end
          begin
            repeat (SKEW_BASE + skew_rst[z]) @(posedge clk[z]);
            #(skew_frac);
            rst_n[z] = 1'b1;
          end
        join
        $display("%0t cycle %0d: tier %0d pins released", $time, cycle, z);

        // End the event for the scoreboard once the tier's ports open. After a short pulse the
        // sequencer still holds the tier, and the other tiers may take and inject requests until
        // they see the event, which the specification only bounds by the reset tier leaving reset.
        if (skew_tell) begin
          int unsigned waited;
          bit opened;
          sb.tier_released(z * TIER_IDS);
          waited = 0;
          do begin
            @(posedge clk[z]);
            waited++;
            opened = 1'b0;
            if (pin_check && pin_started[z]) begin
              opened = pin_opens[z] != skew_opens[z];
            end else begin
              for (int n = z * T; n < (z + 1) * T; n++)
                if (s_arready[n] || s_awready[n]) opened = 1'b1;
            end
          end while (!opened && waited < 200);
          sb.reset_end();
        end
        skew_go[z] = 1'b0;
      end
    end
  end

  // Release the masked tiers at the point's offsets and wait until every one is out
  task automatic skew_release(bit tell_scoreboard);
    bit waiting;
    for (int z = 0; z < MESH_Z; z++) begin
      for (int n = z * T; n < (z + 1) * T; n++) begin
        skew_open[n] = 0;
        skew_open_edge[n] = 0;
      end
    end
    skew_watch = 1'b1;
    skew_tell  = tell_scoreboard;
    for (int z = 0; z < MESH_Z; z++) if (skew_mask[z]) skew_go[z] = 1'b1;
    do begin
      @(posedge clk[0]);
      waiting = 1'b0;
      for (int z = 0; z < MESH_Z; z++) if (skew_go[z]) waiting = 1'b1;
    end while (waiting);
  endtask

  // Judge the requests each reset tier took in its first open cycle: every one must be answered
  // OKAY, since the scenario has no slice errors, unmapped or over-long requests
  task automatic skew_judge(int point, string label);
    int unsigned taken;
    int unsigned okay;
    int unsigned errors;
    int unsigned open;
    int unsigned first_edge;
    int unsigned last_edge;
    int unsigned closed;
    first_edge = '1;
    last_edge = 0;
    closed = 0;
    for (int n = 0; n < N; n++) begin
      if (!skew_mask[n/T]) continue;
      if (skew_open[n] == 0) begin
        closed++;
        continue;
      end
      if (skew_open_edge[n] < first_edge) first_edge = skew_open_edge[n];
      if (skew_open_edge[n] > last_edge) last_edge = skew_open_edge[n];
    end
    taken = 0;
    okay = 0;
    errors = 0;
    open = 0;
    foreach (sb.accepted[i]) begin
      bn_ref_rec r;
      int unsigned n;
      string seen;
      bit good;
      r = sb.accepted[i];
      n = port_of(r.txn.node);
      if (n >= N || !skew_mask[n/T] || skew_open[n] == 0 || r.txn.t_start != skew_open[n])
        continue;
      taken++;
      good = 1'b0;
      if (!r.completed) begin
        seen = "never answered";
        open++;
      end else begin
        good = 1'b1;
        foreach (r.txn.resp[b]) if (r.txn.resp[b] != RESP_OKAY) good = 1'b0;
        if (good) begin
          okay++;
          continue;
        end
        errors++;
        seen = r.txn.write ? $sformatf("answered BRESP %0d at cycle %0d", r.txn.resp[0],
                                       sb.cycle_of(r.t_done)) :
            $sformatf("answered RRESP %p at cycle %0d", r.txn.resp, sb.cycle_of(r.t_done));
      end
      $display(
          "skew point %0d (%s): %s taken at cycle %0d, edge %0d of tier %0d after its pins rose, %s, expected OKAY",
          point, label, r.txn.describe(), sb.cycle_of(r.txn.t_start), skew_open_edge[n], n / T,
          seen);
    end
    $display(
        "skew point %0d (%s): ports opened at edges %0d to %0d after release, %0d requests taken in the first open cycle, %0d OKAY, %0d errors, %0d unanswered",
        point, label, last_edge == 0 ? 0 : first_edge, last_edge, taken, okay, errors, open);
    check(closed == 0, $sformatf("skew point %0d (%s): every port of the reset tiers opened (%0d did not)",
                                 point, label, closed));
    check(taken != 0, $sformatf("skew point %0d (%s): requests taken in the first open cycle",
                                point, label));
    check(errors == 0 && open == 0, $sformatf(
          "skew point %0d (%s): every request taken in the first open cycle answered OKAY (%0d errors, %0d unanswered of %0d)",
          point, label, errors, open, taken));
    if (errors != 0 || open != 0) begin
      skew_failed_points++;
      skew_failed_list = {skew_failed_list, $sformatf(" %0d", point)};
    end
  endtask

  // Wait until the traffic of a point has drained or the point's limit has passed
  task automatic skew_drain(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!all_done() && waited < limit) begin
      @(posedge clk[0]);
      waited++;
    end
    if (!all_done())
      $display("%0t cycle %0d: traffic not drained after %0d cycles, %0d transactions open", $time,
               cycle, limit, sb.open_count());
  endtask

  // Power-on release of the first point, or of every tier together
  task automatic reset_skew_poweron();
    string axis;
    if (!$value$plusargs("skew_axis=%s", axis)) axis = "por_rst";
    skew_mask = '1;
    skew_use_por = 1'b1;
    skew_frac = plusarg_uint("skew_frac", PERIOD / 3);
    skew_failed_points = 0;
    skew_failed_list = "";
    if (plusarg_uint("skew_first", 0) != 0) begin
      skew_set(axis, plusarg_int("skew_from", 0), plusarg_uint("skew_tier", 0));
      sb.keep_accepted = 1'b1;
      start_traffic(plusarg_uint("quota", 4), '1);
    end else begin
      skew_set("", 0, 0);
    end
    $display("%0t cycle %0d: power-on release at %s", $time, cycle, offsets_text());
    skew_release(1'b0);
  endtask

  // Sweep the release offsets of the reset pins cycle by cycle, with every initiator of the
  // reset tiers issuing from its first cycle after reset
  task automatic run_reset_skew();
    string axis;
    int from;
    int to;
    int point;
    int unsigned tier;
    int unsigned quota;
    int unsigned limit;
    bit busy;
    logic [MESH_Z-1:0] mask;
    logic [N-1:0] nodes;
    if (!$value$plusargs("skew_axis=%s", axis)) axis = "por_rst";
    from  = plusarg_int("skew_from", 0);
    to    = plusarg_int("skew_to", 0);
    tier  = plusarg_uint("skew_tier", 0);
    quota = plusarg_uint("quota", 4);
    limit = plusarg_uint("point_limit", 6000);
    busy  = plusarg_uint("skew_busy", 0) != 0;
    mask  = MESH_Z'(plusarg_uint("skew_mask", (1 << MESH_Z) - 1));
    nodes = '0;
    for (int z = 0; z < MESH_Z; z++) if (mask[z]) nodes |= tier_nodes(z);
    point = 0;
    pin_enable();

    // Judge the power-on point
    if (plusarg_uint("skew_first", 0) != 0) begin
      while (skew_watch && !all_done()) skew_drain(limit);
      sb.keep_accepted = 1'b0;
      skew_judge(point, $sformatf("power-on, %s", offsets_text()));
      point++;
      from++;
    end else begin
      wait_cycles(plusarg_uint("start_delay", 200));
    end

    for (int d = from; d <= to; d++) begin
      string label;
      skew_mask = mask;
      skew_use_por = plusarg_uint("use_por", 1) != 0;
      skew_set(axis, d, tier);
      label = "rst_n";
      if (skew_use_por) label = "por_n";
      if (busy) label = {label, " in mid-traffic, ", offsets_text()};
      else label = {label, " while idle, ", offsets_text()};

      // Reset, in mid-traffic if asked
      // The assertion moves by reset_at_step cycles a point, plus a seeded draw of up to
      // reset_at_jitter cycles
      if (busy) begin
        start_traffic(quota, '1);
        wait_cycles(plusarg_uint("reset_at", 40) + point * plusarg_uint("reset_at_step", 0) +
                    test_rng.range(0, plusarg_uint("reset_at_jitter", 0)));
      end
      #(test_rng.range(1, PERIOD - 1));
      $display("%0t cycle %0d: skew point %0d: reset asserted on tiers %b with %0d transactions open",
               $time, cycle, point, mask, sb.open_count());
      for (int z = 0; z < MESH_Z; z++) begin
        skew_opens[z] = pin_opens[z];
        if (mask[z]) sb.reset_begin(z * TIER_IDS, TIER_IDS);
      end
      if (skew_use_por) por_n = por_n & ~mask;
      rst_n = rst_n & ~mask;
      if (axis != "pulse") wait_cycles(plusarg_uint("reset_len", 24));

      // Queue work for the first cycle after reset, then release at the point's offsets
      sb.accepted.delete();
      sb.keep_accepted = 1'b1;
      start_traffic(quota, busy ? '1 : nodes);
      skew_release(1'b1);
      skew_drain(limit);
      sb.keep_accepted = 1'b0;
      skew_judge(point, label);
      point++;
    end
    skew_watch = 1'b0;
    if (skew_failed_points != 0) skew_failed_list = {" (points", skew_failed_list, ")"};
    $display("skew sweep: %0d points, %0d failed%s", point, skew_failed_points, skew_failed_list);
    wait_done();
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_reset_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_skew": run_reset_skew();
      default: found = 1'b0;
    endcase
  endtask
