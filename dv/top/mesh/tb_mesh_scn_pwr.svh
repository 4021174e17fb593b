// Mesh scenarios: pwr

  localparam int unsigned WAKE_PENALTY_MAX = 10;
  localparam int unsigned IDLE_GATE_CYCLES = 2000;

  // Power state events per node
  int unsigned pwr_gate_events[N];
  int unsigned pwr_wake_events[N];
  int unsigned pwr_off_events[N];
  time pwr_left_active[N];
  time pwr_entered_off[N];

  for (genvar n = 0; n < N; n++) begin : g_pwr_watch
    pwr_state_e previous;

    always @(posedge clk[n/T]) begin
      previous <= tile_pwr[n];
      if (dev_rst_n[n/T] && previous != tile_pwr[n]) begin
        if (previous == PWR_ACTIVE) pwr_left_active[n] = $time;
        if (tile_pwr[n] == PWR_GATED) pwr_gate_events[n]++;
        if (previous == PWR_GATED && tile_pwr[n] == PWR_ACTIVE) pwr_wake_events[n]++;
        if (tile_pwr[n] == PWR_OFF) begin
          pwr_off_events[n]++;
          pwr_entered_off[n] = $time;
        end
      end
    end
  end

  function automatic bit pwr_asleep(int unsigned n);
    return tile_pwr[n] == PWR_GATED || tile_pwr[n] == PWR_OFF;
  endfunction

  function automatic int unsigned pwr_count(pwr_state_e state);
    int unsigned count;
    count = 0;
    for (int n = 0; n < N; n++) if (tile_pwr[n] == state) count++;
    return count;
  endfunction

  function automatic string pwr_census();
    return $sformatf("%0d active, %0d gated, %0d off, %0d waking", pwr_count(PWR_ACTIVE),
                     pwr_count(PWR_GATED), pwr_count(PWR_OFF), pwr_count(PWR_WAKING));
  endfunction

  // Last change of each vertical link's pointers and credit counts, per tier and tile
  localparam int unsigned STILL_CYCLES = 100;
  time bond_changed[MESH_Z][T];

  for (genvar z = 0; z < MESH_Z; z++) begin : g_bond_watch
    for (genvar t = 0; t < T; t++) begin : g_tile
      logic [2*VLINK_PTR_W-1:0] pointers;
      logic [2*NUM_VCS*CREDIT_W-1:0] credits;

      always @(posedge clk[z]) begin
        bond_fwd_t up_fwd;
        bond_fwd_t down_fwd;
        bond_bwd_t up_bwd;
        bond_bwd_t down_bwd;
        up_fwd = bond_fwd_t'(up_fwd_o[z][t]);
        down_fwd = bond_fwd_t'(down_fwd_o[z][t]);
        up_bwd = bond_bwd_t'(up_bwd_o[z][t]);
        down_bwd = bond_bwd_t'(down_bwd_o[z][t]);
        pointers <= {up_fwd.wptr_gray, down_fwd.wptr_gray};
        credits <= {up_bwd.credit_gray, down_bwd.credit_gray};
        if (pointers != {up_fwd.wptr_gray, down_fwd.wptr_gray}
            || credits != {up_bwd.credit_gray, down_bwd.credit_gray}
            || up_fwd.wake || down_fwd.wake)
          bond_changed[z][t] = $time;
      end
    end
  end

  // Count vertical links between two tiers that moved, asked for a wake or report an awake end
  function automatic int unsigned pwr_links_awake(bit report);
    int unsigned awake;
    awake = 0;
    for (int z = 0; z + 1 < int'(MESH_Z); z++) begin
      for (int t = 0; t < int'(T); t++) begin
        time last;
        bond_fwd_t lower_fwd;
        bond_bwd_t lower_bwd;
        bond_fwd_t upper_fwd;
        bond_bwd_t upper_bwd;
        lower_fwd = bond_fwd_t'(up_fwd_o[z][t]);
        lower_bwd = bond_bwd_t'(up_bwd_o[z][t]);
        upper_fwd = bond_fwd_t'(down_fwd_o[z+1][t]);
        upper_bwd = bond_bwd_t'(down_bwd_o[z+1][t]);
        last = bond_changed[z][t] > bond_changed[z+1][t] ? bond_changed[z][t] : bond_changed[z+1][t];
        if ($time - last < time'(STILL_CYCLES * PERIOD) || lower_fwd.sleep || upper_fwd.sleep
            || lower_bwd.hold || upper_bwd.hold) begin
          awake++;
          if (report)
            $display(
                "link tier %0d-%0d tile %0d: active %0d cycles ago, sleep %0d %0d, awake %0d %0d",
                z, z + 1, t, pwr_cycles(last, $time), lower_fwd.sleep, upper_fwd.sleep,
                lower_bwd.hold, upper_bwd.hold);
        end
      end
    end
    return awake;
  endfunction

  // Check that every router and vertical link is asleep
  function automatic void pwr_check_all_asleep(string when);
    int unsigned awake_routers;
    awake_routers = 0;
    for (int n = 0; n < N; n++) begin
      if (!pwr_asleep(n)) begin
        awake_routers++;
        $display("node %0d: pwr_state_o %0d %s", n, tile_pwr[n], when);
      end
    end
    check(awake_routers == 0, $sformatf("every router gated or off %s (%s)", when, pwr_census()));
    check(pwr_links_awake(1'b1) == 0, $sformatf("every vertical link still %s", when));
  endfunction

  // Walk XYZ from one port index to another, marking each router passed
  function automatic logic [N-1:0] pwr_xyz_path(int unsigned src, int unsigned dst);
    logic [N-1:0] path;
    int x;
    int y;
    int z;
    path = '0;
    x = int'(src % MESH_X);
    y = int'((src % T) / MESH_X);
    z = int'(src / T);
    path[src] = 1'b1;
    while (x != int'(dst % MESH_X)) begin
      x += (x < int'(dst % MESH_X)) ? 1 : -1;
      path[z*T+y*MESH_X+x] = 1'b1;
    end
    while (y != int'((dst % T) / MESH_X)) begin
      y += (y < int'((dst % T) / MESH_X)) ? 1 : -1;
      path[z*T+y*MESH_X+x] = 1'b1;
    end
    while (z != int'(dst / T)) begin
      z += (z < int'(dst / T)) ? 1 : -1;
      path[z*T+y*MESH_X+x] = 1'b1;
    end
    return path;
  endfunction

  function automatic int pwr_cycles(time from, time to);
    return int'((to - from) / time'(PERIOD));
  endfunction

  // Time one read or write request from its port handshake to the slice; the first flit counts
  task automatic pwr_request_latency(int unsigned src, int unsigned dst, bit write,
                                     int unsigned offset, int unsigned trail, output int cycles);
    bn_axi_txn first;
    bn_axi_txn warm;
    addr_t addr;
    addr = node_addr(node_id(dst), addr_t'(offset));

    // Send a warm request ahead on the same path when asked
    if (trail != 0) begin
      warm = write ? make_write(addr, 2, 0) : make_read(addr, 2, 0);
      directed_q[node_id(src)].push_back(warm);
      while (warm.t_start == 0) @(posedge clk[0]);
      wait_cycles(trail);
    end

    first = write ? make_write(addr, 1, 0) : make_read(addr, 1, 0);
    directed_q[node_id(src)].push_back(first);
    while (first.t_end == 0) @(posedge clk[0]);
    if (trail != 0) while (warm.t_end == 0) @(posedge clk[0]);
    if (write) cycles = pwr_cycles(s_wlast_hs[src], m_aw_first[dst]);
    else cycles = pwr_cycles(s_ar_hs[src], m_ar_first[dst]);
    if (!write) check(first.resp[0] == RESP_OKAY, "timed read answered OKAY");
    else check(first.resp[0] == RESP_OKAY, "timed write answered OKAY");
  endtask

  // Wait until every router reports asleep and every vertical link has been still for a while
  task automatic pwr_wait_asleep(int unsigned limit, string when);
    int unsigned waited;
    waited = 0;
    while (waited < limit + STILL_CYCLES
           && (pwr_count(PWR_GATED) + pwr_count(PWR_OFF) != N || pwr_links_awake(1'b0) != 0)) begin
      wait_cycles(1);
      waited++;
    end
    pwr_check_all_asleep(when);
  endtask

  // Compare one path asleep and awake, for reads and writes
  task automatic pwr_measure_path(string name, int unsigned src, int unsigned dst,
                                  int unsigned trail, bit from_off, inout int worst);
    for (int kind = 0; kind < 2; kind++) begin
      int asleep;
      int awake;
      int penalty;
      string what;
      what = $sformatf("%s %s", name, kind == 0 ? "read" : "write");
      pwr_wait_asleep(plusarg_uint("gate_wait", 200), $sformatf("before the %s", what));
      if (from_off)
        check(tile_pwr[src] == PWR_OFF && tile_pwr[dst] == PWR_OFF, $sformatf(
              "source and destination off before the %s", what));
      pwr_request_latency(src, dst, kind == 1, 32'h0000_4000 + 64 * kind, 0, asleep);
      pwr_request_latency(src, dst, kind == 1, 32'h0000_4100 + 64 * kind, trail, awake);
      penalty = asleep - awake;
      $display("wake %s (node %0d to %0d): %0d cycles from %s, %0d awake, penalty %0d", what,
               src, dst, asleep, from_off ? "off" : "gated", awake, penalty);
      if (penalty > worst) worst = penalty;
      if (!from_off)
        check(penalty <= int'(WAKE_PENALTY_MAX), $sformatf(
              "%s wake penalty %0d <= %0d cycles", what, penalty, WAKE_PENALTY_MAX));
    end
  endtask

  // Traffic, then idle until gated, and traffic again
  task automatic run_pwr_idle_gate();
    int unsigned quota;
    time idle_from;
    int slowest;
    quota = plusarg_uint("quota", 20);
    wait_cycles(plusarg_uint("start_delay", 200));
    start_traffic(quota, '1);
    wait_done();
    idle_from = $time;
    $display("%0t cycle %0d: traffic done, idle for %0d cycles", $time, cycle, IDLE_GATE_CYCLES);
    wait_cycles(IDLE_GATE_CYCLES);
    pwr_check_all_asleep($sformatf("after %0d idle cycles", IDLE_GATE_CYCLES));
    slowest = 0;
    for (int n = 0; n < N; n++) begin
      if (pwr_left_active[n] > idle_from && pwr_cycles(idle_from, pwr_left_active[n]) > slowest)
        slowest = pwr_cycles(idle_from, pwr_left_active[n]);
    end
    $display("last router gated %0d cycles after the last transaction ended", slowest);
    check(pctl_off_req == '0, "no power-off request before OFF_THRESHOLD");
    start_traffic(quota, '1);
    wait_done();
    check(1'b1, "traffic completed after the wake");
  endtask

  // Wake penalty from clock gating per hop and end to end
  task automatic run_pwr_wake_gated();
    int unsigned far;
    int unsigned trail;
    int worst;
    far = N - 1;
    trail = plusarg_uint("trail", 12);
    worst = 0;
    wait_cycles(plusarg_uint("start_delay", 200));
    $display("wake method: one request per path after every router has gated, then the same");
    $display("wake method: request %0d cycles behind a warm request on the same path", trail);
    pwr_measure_path("local", 0, 0, trail, 1'b0, worst);
    pwr_measure_path("x hop", 0, 1, trail, 1'b0, worst);
    pwr_measure_path("y hop", 0, MESH_X, trail, 1'b0, worst);
    pwr_measure_path("up hop", 0, T, trail, 1'b0, worst);
    pwr_measure_path("down hop", T, 0, trail, 1'b0, worst);
    pwr_measure_path("far corner", 0, far, trail, 1'b0, worst);
    pwr_measure_path("far corner back", far, 0, trail, 1'b0, worst);
    $display("worst wake penalty from gated: %0d cycles", worst);
  endtask

  // Wake from Off on the longest path; only routers on its way may wake
  task automatic run_pwr_wake_off();
    int unsigned far;
    int unsigned off_wait;
    logic [N-1:0] path;
    far = N - 1;
    off_wait = plusarg_uint("off_wait", 65536 + 400);
    wait_cycles(plusarg_uint("start_delay", 200));
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    $display("%0t cycle %0d: idle for %0d cycles to reach Off", $time, cycle, off_wait);
    wait_cycles(off_wait);
    check(pwr_count(PWR_OFF) == N, $sformatf("every router off (%s)", pwr_census()));
    check(&pctl_off_req && &pctl_off_ack, "every tile requested power-off and was acknowledged");
    check(pwr_links_awake(1'b1) == 0, "every vertical link still with power off");
    for (int z = 0; z + 1 < int'(MESH_Z); z++) begin
      for (int t = 0; t < int'(T); t++) begin
        bond_fwd_t up_fwd;
        up_fwd = bond_fwd_t'(up_fwd_o[z][t]);
        check(up_fwd.sleep && !up_fwd.alive, $sformatf(
              "tier %0d tile %0d reports sleep and no link toward the tier above", z, t));
      end
    end
    path = pwr_xyz_path(0, far) | pwr_xyz_path(far, 0);

    // Time a read from Off, then the same read behind a warm one
    begin
      int asleep;
      int awake;
      pwr_request_latency(0, far, 1'b0, 32'h0000_5000, 0, asleep);
      wait_cycles(20);
      for (int n = 0; n < N; n++) begin
        if (!path[n])
          check(tile_pwr[n] == PWR_OFF, $sformatf(
                "node %0d off the path stays off (state %0d)", n, tile_pwr[n]));
      end
      pwr_request_latency(0, far, 1'b0, 32'h0000_5040, plusarg_uint("trail", 12), awake);
      $display("wake from off, read node 0 to %0d: %0d cycles, %0d awake, %0d added (reported)",
               far, asleep, awake, asleep - awake);
    end
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    check(1'b1, "traffic completed after the wake from off");
  endtask

  // Random traffic in rounds with idle gaps long enough to gate, or to switch off
  task automatic run_pwr_random(bit with_off);
    int unsigned rounds;
    int unsigned quota;
    int unsigned gates;
    int unsigned wakes;
    int unsigned offs;
    rounds = plusarg_uint("rounds", 6);
    quota  = plusarg_uint("quota", 10);
    wait_cycles(plusarg_uint("start_delay", 200));
    for (int round = 0; round < int'(rounds); round++) begin
      logic [N-1:0] nodes;
      int unsigned gap;
      for (int n = 0; n < N; n++) nodes[n] = test_rng.percent(60);
      start_traffic(quota, nodes);
      wait_done();
      if (with_off && round % 2 == 1) gap = plusarg_uint("off_wait", 65536 + 400);
      else gap = test_rng.range(20, plusarg_uint("gap_max", 400));
      $display("%0t cycle %0d: round %0d done (%s), idle %0d cycles", $time, cycle, round,
               pwr_census(), gap);
      wait_cycles(gap);
    end
    gates = 0;
    wakes = 0;
    offs  = 0;
    for (int n = 0; n < N; n++) begin
      gates += pwr_gate_events[n];
      wakes += pwr_wake_events[n];
      offs  += pwr_off_events[n];
    end
    $display("cover power events: %0d gated, %0d woken from gated, %0d off, %0d power cycles",
             gates, wakes, offs, pctl_on_total());
    check(gates != 0 && wakes != 0, "routers gated and woke under random traffic");
    if (with_off) check(offs != 0 && pctl_on_total() != 0, "routers switched off and back on");
  endtask

  function automatic int unsigned pctl_on_total();
    int unsigned sum;
    sum = 0;
    for (int n = 0; n < N; n++) sum += pctl_ons[n];
    return sum;
  endfunction

  // Sweep a request across the cycle in which the router commits to sleep
  task automatic run_pwr_commit(bit to_off);
    int unsigned node;
    int unsigned base;
    int unsigned span;
    int unsigned hits;
    int unsigned boundaries;
    bit slept_before;
    int awake;
    node = plusarg_uint("commit_node", T + 1) % N;
    span = plusarg_uint("span", 24);
    base = to_off ? plusarg_uint("off_threshold", 65536) - span / 2 : 0;
    hits = 0;
    boundaries = 0;
    slept_before = 1'b0;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_request_latency(node, node, 1'b0, 32'h0000_6000, plusarg_uint("trail", 12), awake);
    $display("commit method: node %0d reads its own slice, then again after a delay swept", node);
    $display("commit method: over %0d cycles from %0d; awake latency %0d cycles", span, base,
             awake);
    for (int delay = int'(base); delay < int'(base + span); delay++) begin
      bn_axi_txn warm;
      bn_axi_txn late;
      time done_at;
      int latency;
      bit slept;
      pwr_wait_asleep(plusarg_uint("gate_wait", 200), "before the commit trial");
      warm = make_read(node_addr(node_id(node), 32'h0000_6040), 1, 0);
      run_txn(node_id(node), warm);
      done_at = $time;
      wait_cycles(delay);
      late = make_read(node_addr(node_id(node), 32'h0000_6080), 1, 0);
      directed_q[node_id(node)].push_back(late);
      while (late.t_end == 0) @(posedge clk[0]);
      latency = pwr_cycles(s_ar_hs[node], m_ar_first[node]);
      check(late.resp[0] == RESP_OKAY, "read across the commit answered OKAY");

      // A hit is a handshake in the cycle the state left Active or the one before
      slept = to_off ? pwr_entered_off[node] > done_at : pwr_left_active[node] > done_at;
      if (slept && s_ar_hs[node] <= (to_off ? pwr_entered_off[node] : pwr_left_active[node])
          && (to_off ? pwr_entered_off[node] : pwr_left_active[node]) - s_ar_hs[node]
          <= time'(PERIOD))
        hits++;
      if (slept && !slept_before && delay != int'(base)) boundaries++;
      slept_before = slept;
      $display("commit delay %0d: %s, latency %0d cycles, state now %0d", delay,
               slept ? "slept first" : "stayed awake", latency, tile_pwr[node]);
      if (!to_off)
        check(latency - awake <= int'(WAKE_PENALTY_MAX), $sformatf(
              "delay %0d wake penalty %0d <= %0d", delay, latency - awake, WAKE_PENALTY_MAX));
    end
    $display("cover commit collision (%s): %0d same-cycle hits, %0d awake-to-asleep boundaries",
             to_off ? "off" : "gated", hits, boundaries);
    check(hits + boundaries != 0, "the sweep reached the commit cycle");
  endtask

  // Reset one tier while every router sleeps, then traffic from the first cycle after it
  task automatic run_pwr_reset_asleep(bit off);
    int unsigned tier;
    tier = plusarg_uint("reset_tier", 1);
    wait_cycles(plusarg_uint("start_delay", 200));
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    wait_cycles(off ? plusarg_uint("off_wait", 65536 + 400) : 200);
    pwr_check_all_asleep("before the reset");
    pulse_reset(MESH_Z'(1) << tier, plusarg_uint("use_por", 0) != 0, 20);
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    check(1'b1, "traffic completed after the reset of a sleeping tier");
    wait_cycles(IDLE_GATE_CYCLES);
    pwr_check_all_asleep("after the reset and traffic");
  endtask

  // Uniform random traffic at a fixed offered load, counted in flits injected per node and cycle
  task automatic run_pwr_load();
    int unsigned load_permille;
    int unsigned read_pct;
    int unsigned count_start;
    int unsigned count_cycles;
    longint unsigned per_million;
    longint unsigned window_flits;
    int unsigned issued;
    load_permille = plusarg_uint("load_permille", 50);
    read_pct = plusarg_uint("read_pct", 75);
    count_start = plusarg_uint("count_start", 1500);
    count_cycles = plusarg_uint("count_cycles", 20000);

    // Reads and writes of len 0 to 7 both carry len + 3 flits, 6.5 on average
    per_million = longint'(load_permille) * 1000 * 2 / 13;
    window_flits = 0;
    issued = 0;
    $display("load method: %0d.%01d%% offered load, %0d%% reads, uniform destinations, %0d cycles",
             load_permille / 10, load_permille % 10, read_pct, count_cycles);
    wait_cycles(plusarg_uint("start_delay", 200));
`ifdef BN_PWR_VCD
    fork
      begin
        string vcd_file;
        if (!$value$plusargs("vcd=%s", vcd_file)) vcd_file = "tile.vcd";
        wait_cycles(count_start - 200);
        $dumpfile(vcd_file);
        $dumpvars(0, g_tier[1].u_tier.g_tile[0].u_tile);
        wait_cycles(plusarg_uint("vcd_cycles", 4000));
        $dumpoff;
        $display("%0t cycle %0d: VCD of tier 1 tile 0 written", $time, cycle);
      end
    join_none
`endif
    while (cycle < 64'(count_start) + 64'(count_cycles)) begin
      for (int n = 0; n < int'(N); n++) begin
        if (64'(test_rng.next() % 1_000_000) < per_million) begin
          int unsigned dst;
          int unsigned len;
          addr_t addr;
          bn_axi_txn t;
          do dst = test_rng.range(0, N - 1); while (dst == n);
          len  = test_rng.range(0, 7);
          addr = node_addr(node_id(dst), addr_t'(test_rng.range(0, 4095)) << 8);
          if (test_rng.percent(read_pct)) t = make_read(addr, test_rng.range(0, 3), len);
          else t = make_write(addr, test_rng.range(0, 3), len);
          directed_q[node_id(n)].push_back(t);
          issued++;
          if (cycle >= longint'(count_start)) window_flits += 64'(len + 3);
        end
      end
      wait_cycles(1);
    end
    $display("load: %0d transactions, %0d flits offered in the window, %0d.%03d flits/cycle/node",
             issued, window_flits, window_flits * 1000 / (64'(count_cycles) * N) / 1000,
             window_flits * 1000 / (64'(count_cycles) * N) % 1000);
    wait_done();
    check(1'b1, "every transaction of the load run completed");
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_pwr_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "pwr_idle_gate": run_pwr_idle_gate();
      "pwr_wake_gated": run_pwr_wake_gated();
      "pwr_wake_off": run_pwr_wake_off();
      "pwr_random_gate": run_pwr_random(1'b0);
      "pwr_random_off": run_pwr_random(1'b1);
      "pwr_commit_gate": run_pwr_commit(1'b0);
      "pwr_commit_off": run_pwr_commit(1'b1);
      "pwr_reset_gated": run_pwr_reset_asleep(1'b0);
      "pwr_reset_off": run_pwr_reset_asleep(1'b1);
      "pwr_load": run_pwr_load();
      default: found = 1'b0;
    endcase
  endtask
