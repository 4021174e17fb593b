// Mesh rule counts of the flow checkers

  // Read the table that every bound flow checker counts into
  import "DPI-C" function longint unsigned bn_chk_total(input string rule);
  import "DPI-C" function void bn_chk_clear();

  // Print every count, and check the rules this run names in +flow_rules (comma separated)
  function automatic void flow_report();
    string rules[$];
    string wanted;
    string rule;
    rules = '{
        "no_flit_down",
        "no_credit_down",
        "off_out_home",
        "off_in_home",
        "off_unlent",
        "reset_while_draining",
        "vert_off"
    };
    foreach (rules[k]) $display("flow checker: %s reached %0d times", rules[k], bn_chk_total(rules[k]));
    if (!$value$plusargs("flow_rules=%s", wanted)) return;

    // Split the list and require each rule once at least
    rule = "";
    for (int c = 0; c <= wanted.len(); c++) begin
      if (c == wanted.len() || wanted[c] == ",") begin
        if (rule != "")
          check(bn_chk_total(rule) != 0, $sformatf("flow checker rule %s reached (%0d times)", rule,
                                                   bn_chk_total(rule)));
        rule = "";
      end else begin
        rule = {rule, string'(wanted[c])};
      end
    end
  endfunction

  // A tier reset that lands while a router drains, seen from its awake neighbors in the tier.
  // The router reads its own slice and idles into the drain while its East and North neighbors
  // read their own slices, so they stay awake. COST_CFG.CLAMP is 0 in the tier, so their routed
  // flits change no cost entry and reach the draining router as nothing at all. A calibration run
  // finds the cycle in which its sleep rises on the bond, and each trial then places the reset on
  // one cycle around that edge.
  task automatic drain_read(int unsigned node, addr_t offset);
    bn_axi_txn read;
    read = make_read(node_addr(node_id(node), offset), 1, 0);
    run_txn(node_id(node), read);
  endtask

  // Read the slices of both neighbors at once
  task automatic drain_neighbor_reads(int unsigned east, int unsigned north);
    fork
      drain_read(east, 32'h0000_c800);
      drain_read(north, 32'h0000_c800);
    join
  endtask

  // Wake the neighbors, then the router, and keep the neighbors awake until the drain is near.
  // Returns the time the router's own read ended.
  task automatic drain_setup(int unsigned node, int unsigned east, int unsigned north,
                             output time done_at);
    longint unsigned from;
    drain_neighbor_reads(east, north);
    drain_read(node, 32'h0000_c400);
    done_at = $time;
    from = cycle;
    for (int k = 1; k <= int'(plusarg_uint("keep_reads", 3)); k++) begin
      while (cycle < from + 64'(k * plusarg_uint("keep_every", 200))) wait_cycles(1);
      drain_neighbor_reads(east, north);
    end
  endtask

  task automatic run_reset_while_draining();
    int unsigned tier;
    int unsigned node;
    int unsigned east;
    int unsigned north;
    int unsigned span;
    int mark_offset;
    int elapsed;
    longint unsigned counted;
    time done_at;
    tier = plusarg_uint("reset_tier", 1);
    node = tier * T;
    east = node + 1;
    north = node + MESH_X;
    span = plusarg_uint("span", 16);
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    apb_write_ok(tier, bn_csr_map_pkg::REG_OFF_THRESHOLD, 32'(pwr_off_threshold()));
    apb_write_ok(tier, bn_csr_map_pkg::REG_COST_CFG,
                 bn_csr_map_pkg::COST_CFG_RESET & ~bn_csr_map_pkg::COST_CFG_CLAMP_MASK);
    $display("%0t cycle %0d: OFF_THRESHOLD %0d and COST_CFG.CLAMP 0 in tier %0d only", $time, cycle,
             pwr_off_threshold(), tier);

    // Calibrate the drain from the end of the router's read
    review_wait_node_off(node, "before the calibration");
    drain_setup(node, east, north, done_at);
    for (int c = 0; c < int'(pwr_off_wait()) && review_sleep_rose[tier][0] <= done_at; c++)
      wait_cycles(1);
    if (review_sleep_rose[tier][0] <= done_at)
      fail($sformatf("node %0d never raised sleep after the calibration read", node));
    mark_offset = pwr_cycles(done_at, review_sleep_rose[tier][0]);
    $display("drain reset method: node %0d raises sleep %0d cycles after its read ends", node,
             mark_offset);
    $display("drain reset method: neighbors %0d and %0d in states %0d and %0d", east, north,
             tile_pwr[east], tile_pwr[north]);
    check(tile_pwr[east] inside {PWR_ACTIVE, PWR_GATED}
          && tile_pwr[north] inside {PWR_ACTIVE, PWR_GATED},
          $sformatf("neighbors %0d and %0d awake when node %0d drains", east, north, node));

    // Sweep the reset over the cycles around the drain
    counted = bn_chk_total("reset_while_draining");
    for (int delay = mark_offset - int'(span) / 2; delay < mark_offset + int'(span) / 2; delay++)
    begin
      review_wait_node_off(node, $sformatf("before delay %0d", delay));
      drain_setup(node, east, north, done_at);
      elapsed = pwr_cycles(done_at, $time);
      if (elapsed > delay)
        fail($sformatf("neighbor reads ran %0d cycles past the read, beyond delay %0d", elapsed,
                       delay));
      wait_cycles(delay - elapsed);
      $display("%0t cycle %0d: reset of tier %0d %0d cycles after the read, states %0d %0d %0d",
               $time, cycle, tier, delay, tile_pwr[node], tile_pwr[east], tile_pwr[north]);
      pulse_reset(MESH_Z'(1) << tier, 1'b0, 10);
      wait_cycles(300);
    end
    $display("drain reset: %0d resets counted while a neighbor drained",
             bn_chk_total("reset_while_draining") - counted);

    // Traffic everywhere once the sweep is over, with the cost network back at its reset values
    apb_write_ok(tier, bn_csr_map_pkg::REG_COST_CFG, bn_csr_map_pkg::COST_CFG_RESET);
    start_traffic(plusarg_uint("quota", 6), '1);
    wait_done();
    check(1'b1, "traffic completed after the resets");
    pwr_handshake_summary();
  endtask

  // Eight-beat reads from one tier to the tier above while the source tier's rst_n pulses. The
  // source router comes out of each reset waking, with sleep = 1, and is often reset again
  // before it lowers it, so the tier above sees its bond sessions end without a power-off.
  task automatic run_reset_pulse_reads();
    int unsigned src_tier;
    int unsigned dst_tier;
    int unsigned pulses;
    bit pulsing;
    src_tier = plusarg_uint("reset_tier", 0);
    dst_tier = plusarg_uint("read_tier", 1);
    pulses = plusarg_uint("pulses", 40);
    wait_cycles(plusarg_uint("start_delay", 200));
    $display("%0t cycle %0d: reads from tier %0d to tier %0d, %0d rst_n pulses of tier %0d", $time,
             cycle, src_tier, dst_tier, pulses, src_tier);

    // Keep the read slots of the source initiators full while the pulses run
    pulsing = 1'b1;
    fork
      begin
        for (int k = 0; k < int'(pulses); k++) begin
          wait_cycles(test_rng.range(plusarg_uint("pulse_gap_min", 20),
                                     plusarg_uint("pulse_gap_max", 50)));
          pulse_reset(MESH_Z'(1) << src_tier, 1'b0, test_rng.range(1, 4));
        end
        pulsing = 1'b0;
      end
      while (pulsing) begin
        for (int t = 0; t < int'(T); t++) begin
          int unsigned src;
          int unsigned dst;
          src = node_id(src_tier * T + t);
          dst = node_id(dst_tier * T + test_rng.range(0, T - 1));
          if (directed_q[src].size() < 2)
            directed_q[src].push_back(make_read(node_addr(dst, addr_t'(test_rng.range(0, 63) * 256)),
                                                test_rng.range(0, 3), 7));
        end
        wait_cycles(1);
      end
    join

    // Let the last reads finish, then read once more across the bond
    wait_done();
    start_traffic(plusarg_uint("quota", 4), tier_nodes(src_tier) | tier_nodes(dst_tier));
    wait_done();
    check(1'b1, "traffic completed after the reset pulses");
  endtask

  // Stamp the cycle each tile raises alive toward its West neighbor
  time flow_alive_rose[N];

  for (genvar n = 0; n < N; n++) begin : g_flow_alive
    localparam int unsigned Z = n / T;
    localparam int unsigned Tile = n % T;
    logic alive_before;

    always @(posedge clk[Z]) begin
      alive_before <= g_tier[Z].u_tier.west_fwd_out[Tile].alive;
      if (g_tier[Z].u_tier.west_fwd_out[Tile].alive && !alive_before) flow_alive_rose[n] = $time;
    end
  end

  // A router that leaves Off while its West neighbor commits to power-off. The neighbor reads its
  // own slice and idles into the drain, and the router reads its own slice a swept number of
  // cycles later, so that its alive and ready rise on each cycle around the neighbor's commit.
  task automatic run_off_neighbor_wake();
    int unsigned tier;
    int unsigned node;
    int unsigned east;
    int unsigned span;
    int mark;
    int lag;
    int first;
    time done_at;
    time pushed;
    tier = plusarg_uint("wake_tier", 1);
    node = tier * T;
    east = node + 1;
    span = plusarg_uint("span", 16);
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();

    // Time the neighbor's power-off request from the end of its read
    pwr_wait_all_off("before the calibration");
    drain_read(node, 32'h0000_c400);
    done_at = $time;
    for (int c = 0; c < int'(pwr_off_wait()) && pwr_req_rose[node] <= done_at; c++) wait_cycles(1);
    if (pwr_req_rose[node] <= done_at)
      fail($sformatf("node %0d never requested power-off after its read", node));
    mark = pwr_cycles(done_at, pwr_req_rose[node]);

    // Time the router's alive from its queued read
    pwr_wait_all_off("before the wake calibration");
    pushed = $time;
    drain_read(east, 32'h0000_c800);
    lag = pwr_cycles(pushed, flow_alive_rose[east]);
    first = mark - lag - int'(span) / 2;
    if (first < 0) first = 0;
    $display("wake method: node %0d requests power-off %0d cycles after its read ends,", node, mark);
    $display("wake method: node %0d raises alive %0d cycles after its read is queued,", east, lag);
    $display("wake method: delays %0d to %0d are swept", first, first + int'(span) - 1);

    // Sweep the router's read over the neighbor's commit
    for (int delay = first; delay < first + int'(span); delay++) begin
      pwr_wait_all_off($sformatf("before delay %0d", delay));
      drain_read(node, 32'h0000_c400);
      done_at = $time;
      wait_cycles(delay);
      drain_read(east, 32'h0000_c800);
      $display("%0t cycle %0d: delay %0d, node %0d alive %0d cycles after the read of node %0d",
               $time, cycle, delay, east, pwr_cycles(done_at, flow_alive_rose[east]), node);
    end
    start_traffic(plusarg_uint("quota", 4), '1);
    wait_done();
    check(1'b1, "traffic completed after the sweep");
    pwr_handshake_summary();
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_flow_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_while_draining": run_reset_while_draining();
      "reset_pulse_reads": run_reset_pulse_reads();
      "off_neighbor_wake": run_off_neighbor_wake();
      default: found = 1'b0;
    endcase
  endtask
