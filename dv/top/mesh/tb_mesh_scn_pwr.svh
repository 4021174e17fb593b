// Mesh scenarios: pwr

  localparam int unsigned WAKE_PENALTY_MAX = 10;
  localparam int unsigned IDLE_GATE_CYCLES = 2000;

  // Power state events per node, traced with +trace_handshake=1
  bit handshake_trace;
  int unsigned pwr_gate_events[N];
  int unsigned pwr_wake_events[N];
  int unsigned pwr_off_events[N];
  int unsigned pwr_req_rises[N];
  time pwr_left_active[N];
  time pwr_left_off[N];
  time pwr_req_rose[N];
  time pwr_ar_valid_at[N];

  for (genvar n = 0; n < N; n++) begin : g_pwr_watch
    pwr_state_e previous;
    logic req_before;
    logic ar_pending;

    always @(posedge clk[n/T]) begin
      previous <= tile_pwr[n];
      if (handshake_trace && previous != tile_pwr[n])
        $display("%0t trace: node %0d power state %0d", $time, n, tile_pwr[n]);
      if (dev_rst_n[n/T] && previous != tile_pwr[n]) begin
        if (previous == PWR_ACTIVE) pwr_left_active[n] = $time;
        if (previous == PWR_OFF) pwr_left_off[n] = $time;
        if (tile_pwr[n] == PWR_GATED) pwr_gate_events[n]++;
        if (previous == PWR_GATED && tile_pwr[n] == PWR_ACTIVE) pwr_wake_events[n]++;
        if (tile_pwr[n] == PWR_OFF) pwr_off_events[n]++;
      end
    end

    // Stamp the first cycle of each power-off request and of each new read request
    always @(posedge clk[n/T]) begin
      req_before <= pctl_off_req[n/T][n%T];
      ar_pending <= s_arvalid[n] && !s_arready[n];
      if (pctl_off_req[n/T][n%T] === 1'b1 && req_before !== 1'b1) begin
        pwr_req_rose[n] = $time;
        pwr_req_rises[n]++;
      end
      if (s_arvalid[n] && !ar_pending) pwr_ar_valid_at[n] = $time;
    end
  end

  // Sleep and hold on the bond, checked as raw outputs of the two tiers
  localparam int unsigned BOND_HOLD_BIT = 20;
  localparam int unsigned HANDSHAKE_GRACE = 8;
  localparam int unsigned STALE_WINDOW = 6;
  int unsigned link_errors[MESH_Z][T][2];
  int unsigned link_stale_hits[MESH_Z][T][2];
  int unsigned link_cycles[MESH_Z][T][2];
  int unsigned req_hold_errors[N];
  bit handshake_check;
  logic [MESH_Z-1:0] tier_settled;

  initial begin
    handshake_check = plusarg_uint("check_handshake", 0) != 0;
    handshake_trace = plusarg_uint("trace_handshake", 0) != 0;
  end

  // Judge a link only while both tiers have been out of reset for a few cycles
  for (genvar z = 0; z < MESH_Z; z++) begin : g_settle
    int unsigned since_reset;
    always @(posedge clk[z]) begin
      if (!dev_rst_n[z]) since_reset <= 0;
      else if (since_reset < HANDSHAKE_GRACE) since_reset <= since_reset + 1;
    end
    assign tier_settled[z] = dev_rst_n[z] && since_reset >= HANDSHAKE_GRACE;
  end

  // Each direction of each vertical link: X sends sleep, Y answers hold
  for (genvar z = 0; z + 1 < MESH_Z; z++) begin : g_handshake
    for (genvar t = 0; t < T; t++) begin : g_tile
      for (genvar dir = 0; dir < 2; dir++) begin : g_dir
        localparam int unsigned ZX = dir == 0 ? z : z + 1;
        localparam int unsigned ZY = dir == 0 ? z + 1 : z;
        bond_fwd_t fwd;
        logic sleep_now;
        logic hold_now;
        logic sleep_before;
        logic hold_before;
        time sleep_fell;
        time hold_fell;

        assign fwd = bond_fwd_t'(dir == 0 ? up_fwd_o[z][t] : down_fwd_o[z+1][t]);
        assign sleep_now = fwd.sleep;
        assign hold_now = dir == 0 ? down_bwd_o[z+1][t][BOND_HOLD_BIT]
                                   : up_bwd_o[z][t][BOND_HOLD_BIT];

        // Sleep rises only on a hold that has fallen, and falls only on a hold that has risen
        always @(posedge clk[ZX]) begin
          sleep_before <= sleep_now;
          if (handshake_trace && sleep_now != sleep_before)
            $display("%0t trace: tier %0d tile %0d sleep %0d toward tier %0d (hold %0d)", $time, ZX,
                     t, sleep_now, ZY, hold_now);
          if (handshake_check && tier_settled[ZX] && tier_settled[ZY]) begin
            if (sleep_now && !sleep_before) begin
              if (hold_now) begin
                link_errors[z][t][dir]++;
                $display("%0t handshake: tier %0d tile %0d raised sleep toward tier %0d on a hold",
                         $time, ZX, t, ZY);
              end
              if (sleep_fell != 0 && hold_fell > sleep_fell
                  && $time - hold_fell <= time'(STALE_WINDOW * PERIOD))
                link_stale_hits[z][t][dir]++;
            end
            if (!sleep_now && sleep_before) begin
              sleep_fell = $time;
              if (!hold_now) begin
                link_errors[z][t][dir]++;
                $display("%0t handshake: tier %0d tile %0d lowered sleep toward tier %0d early",
                         $time, ZX, t, ZY);
              end
            end
          end
        end

        // Hold rises only while sleep reads 1, and falls only once it reads 0
        always @(posedge clk[ZY]) begin
          hold_before <= hold_now;
          if (handshake_trace && hold_now != hold_before)
            $display("%0t trace: tier %0d tile %0d hold %0d toward tier %0d (sleep %0d)", $time, ZY,
                     t, hold_now, ZX, sleep_now);
          if (handshake_check && tier_settled[ZX] && tier_settled[ZY]) begin
            link_cycles[z][t][dir]++;
            if (hold_now && !hold_before && !sleep_now) begin
              link_errors[z][t][dir]++;
              $display("%0t handshake: tier %0d tile %0d raised hold toward tier %0d without sleep",
                       $time, ZY, t, ZX);
            end
            if (!hold_now && hold_before) begin
              hold_fell = $time;
              if (sleep_now) begin
                link_errors[z][t][dir]++;
                $display("%0t handshake: tier %0d tile %0d dropped hold toward tier %0d early",
                         $time, ZY, t, ZX);
              end
            end
          end
        end
      end
    end
  end

  // A power-off request rises only while every hold on the bond toward the tile reads 1
  for (genvar n = 0; n < N; n++) begin : g_req_hold
    localparam int unsigned Z = n / T;
    localparam int unsigned Tile = n % T;
    logic req_before;
    always @(posedge clk[Z]) begin
      req_before <= pctl_off_req[Z][Tile];
      if (handshake_check && tier_settled[Z] && pctl_off_req[Z][Tile] && !req_before) begin
        if ((Z + 1 < MESH_Z && !down_bwd_o[(Z+1)%MESH_Z][Tile][BOND_HOLD_BIT])
            || (Z > 0 && !up_bwd_o[(Z+MESH_Z-1)%MESH_Z][Tile][BOND_HOLD_BIT])) begin
          req_hold_errors[n]++;
          $display("%0t handshake: node %0d requested power-off without every bond hold", $time, n);
        end
      end
    end
  end

  function automatic int unsigned pwr_stale_hits();
    int unsigned sum;
    sum = 0;
    for (int z = 0; z < int'(MESH_Z); z++)
      for (int t = 0; t < int'(T); t++) sum += link_stale_hits[z][t][0] + link_stale_hits[z][t][1];
    return sum;
  endfunction

  // Sum the monitor's counts and judge them
  function automatic void pwr_handshake_summary();
    int unsigned errors;
    int unsigned cycles;
    if (!handshake_check) return;
    errors = 0;
    cycles = 0;
    for (int z = 0; z < int'(MESH_Z); z++) begin
      for (int t = 0; t < int'(T); t++) begin
        errors += link_errors[z][t][0] + link_errors[z][t][1];
        cycles += link_cycles[z][t][0] + link_cycles[z][t][1];
      end
    end
    for (int n = 0; n < int'(N); n++) errors += req_hold_errors[n];
    $display("handshake: %0d link-cycles judged, %0d errors, %0d drains waiting on a hold",
             cycles, errors, pwr_stale_hits());
    check(cycles != 0, "the bond handshake monitor ran");
    check(errors == 0, "sleep, hold and power-off requests on the bond kept their order");
  endfunction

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

  // Last change of each tier's pointers, credit counts and wake toward the tier above and below
  localparam int unsigned STILL_CYCLES = 100;
  time bond_up_changed[MESH_Z][T];
  time bond_down_changed[MESH_Z][T];

  for (genvar z = 0; z < MESH_Z; z++) begin : g_bond_watch
    for (genvar t = 0; t < T; t++) begin : g_tile
      logic [VLINK_PTR_W+NUM_VCS*CREDIT_W:0] up_before;
      logic [VLINK_PTR_W+NUM_VCS*CREDIT_W:0] down_before;
      logic [VLINK_PTR_W+NUM_VCS*CREDIT_W:0] up_now;
      logic [VLINK_PTR_W+NUM_VCS*CREDIT_W:0] down_now;
      bond_fwd_t up_fwd;
      bond_fwd_t down_fwd;
      bond_bwd_t up_bwd;
      bond_bwd_t down_bwd;

      assign up_fwd = bond_fwd_t'(up_fwd_o[z][t]);
      assign down_fwd = bond_fwd_t'(down_fwd_o[z][t]);
      assign up_bwd = bond_bwd_t'(up_bwd_o[z][t]);
      assign down_bwd = bond_bwd_t'(down_bwd_o[z][t]);
      assign up_now = {up_fwd.wptr_gray, up_bwd.credit_gray, up_fwd.wake};
      assign down_now = {down_fwd.wptr_gray, down_bwd.credit_gray, down_fwd.wake};

      always @(posedge clk[z]) begin
        up_before   <= up_now;
        down_before <= down_now;
        if (up_now != up_before || up_fwd.wake) bond_up_changed[z][t] = $time;
        if (down_now != down_before || down_fwd.wake) bond_down_changed[z][t] = $time;
      end
    end
  end

  // A link's session ends in the cycle an end raises pctl_off_req. Each end holds alive low for
  // 12 cycles and clears its pointers and credit counts within them, and the far end sees the
  // session end through a two-flop synchronizer, so a link with an end off is still from 16
  // cycles after the later session end.
  localparam int unsigned SESSION_CLEAR_CYCLES = 16;

  // Count vertical links that moved or asked for a wake later than allowed. A link between two
  // clock-gated routers must have been still for STILL_CYCLES.
  function automatic int unsigned pwr_links_awake(bit report);
    int unsigned awake;
    awake = 0;
    for (int z = 0; z + 1 < int'(MESH_Z); z++) begin
      for (int t = 0; t < int'(T); t++) begin
        int unsigned lower;
        int unsigned upper;
        time last;
        time ended;
        lower = z * T + t;
        upper = (z + 1) * T + t;
        last = bond_up_changed[z][t] > bond_down_changed[z+1][t] ? bond_up_changed[z][t]
                                                                  : bond_down_changed[z+1][t];
        if (tile_pwr[lower] == PWR_OFF || tile_pwr[upper] == PWR_OFF) begin
          ended = 0;
          if (tile_pwr[lower] == PWR_OFF && pwr_req_rose[lower] > ended)
            ended = pwr_req_rose[lower];
          if (tile_pwr[upper] == PWR_OFF && pwr_req_rose[upper] > ended)
            ended = pwr_req_rose[upper];
          if (last > ended + time'(SESSION_CLEAR_CYCLES * PERIOD)) begin
            awake++;
            if (report)
              $display("link tier %0d-%0d tile %0d: moved %0d cycles after its session ended", z,
                       z + 1, t, pwr_cycles(ended, last));
          end
        end else if ($time - last < time'(STILL_CYCLES * PERIOD)) begin
          awake++;
          if (report)
            $display("link tier %0d-%0d tile %0d: active %0d cycles ago", z, z + 1, t,
                     pwr_cycles(last, $time));
        end
      end
    end
    return awake;
  endfunction

  // Largest number of cycles a link with both ends off moved after the later session end
  function automatic int pwr_session_lag();
    int lag;
    lag = 0;
    for (int z = 0; z + 1 < int'(MESH_Z); z++) begin
      for (int t = 0; t < int'(T); t++) begin
        int unsigned lower;
        int unsigned upper;
        time last;
        time ended;
        lower = z * T + t;
        upper = (z + 1) * T + t;
        if (tile_pwr[lower] != PWR_OFF || tile_pwr[upper] != PWR_OFF) continue;
        last = bond_up_changed[z][t] > bond_down_changed[z+1][t] ? bond_up_changed[z][t]
                                                                  : bond_down_changed[z+1][t];
        ended = pwr_req_rose[lower] > pwr_req_rose[upper] ? pwr_req_rose[lower]
                                                          : pwr_req_rose[upper];
        if (last > ended && pwr_cycles(ended, last) > lag) lag = pwr_cycles(ended, last);
      end
    end
    return lag;
  endfunction

  // A clock-gated router drives sleep 0, so no link between two gated routers may hold
  function automatic int unsigned pwr_links_not_gated(bit report);
    int unsigned count;
    count = 0;
    for (int z = 0; z + 1 < int'(MESH_Z); z++) begin
      for (int t = 0; t < int'(T); t++) begin
        bond_fwd_t lower_fwd;
        bond_bwd_t lower_bwd;
        bond_fwd_t upper_fwd;
        bond_bwd_t upper_bwd;
        lower_fwd = bond_fwd_t'(up_fwd_o[z][t]);
        lower_bwd = bond_bwd_t'(up_bwd_o[z][t]);
        upper_fwd = bond_fwd_t'(down_fwd_o[z+1][t]);
        upper_bwd = bond_bwd_t'(down_bwd_o[z+1][t]);
        if (tile_pwr[z*T+t] != PWR_GATED || tile_pwr[(z+1)*T+t] != PWR_GATED) continue;
        if (lower_fwd.sleep || upper_fwd.sleep || lower_bwd.hold || upper_bwd.hold
            || !lower_fwd.alive || !upper_fwd.alive) begin
          count++;
          if (report)
            $display("link tier %0d-%0d tile %0d: sleep %0d %0d, hold %0d %0d, alive %0d %0d", z,
                     z + 1, t, lower_fwd.sleep, upper_fwd.sleep, lower_bwd.hold, upper_bwd.hold,
                     lower_fwd.alive, upper_fwd.alive);
        end
      end
    end
    return count;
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

  function automatic int unsigned pwr_index(node_t node);
    return int'(node.z) * T + int'(node.y) * MESH_X + int'(node.x);
  endfunction

  // Walk a read or response through a mesh in which only the awake routers are powered. An
  // admissible port toward an awake router beats every port toward a sleeping one, so the
  // packet takes the fixed pick among the awake ports, or among all ports when none is awake.
  function automatic logic [N-1:0] pwr_model_path(int unsigned src, int unsigned dst,
                                                  logic [N-1:0] awake, output string route);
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
      port_mask_t adm;
      port_mask_t toward_awake;
      port_e out_port;
      adm = bn_route_model_pkg::model_adm(node, target, in_port, MODE_BALANCED);
      toward_awake = '0;
      for (int p = 1; p < NUM_PORTS; p++)
        if (adm[p] && awake[pwr_index(node_step(node, port_e'(p)))]) toward_awake[p] = 1'b1;
      out_port = bn_route_model_pkg::model_pick(toward_awake != '0 ? toward_awake : adm);
      node = node_step(node, out_port);
      in_port = port_opposite(out_port);
      path[pwr_index(node)] = 1'b1;
      route = $sformatf("%s %s %0d", route, bn_route_model_pkg::port_name(out_port),
                        pwr_index(node));
    end
    return path;
  endfunction

  function automatic string pwr_node_list(logic [N-1:0] nodes);
    string list;
    list = "";
    for (int n = 0; n < N; n++) if (nodes[n]) list = $sformatf("%s %0d", list, n);
    return list;
  endfunction

  function automatic int unsigned pwr_ones(logic [N-1:0] nodes);
    int unsigned count;
    count = 0;
    for (int n = 0; n < N; n++) count += int'(nodes[n]);
    return count;
  endfunction

  function automatic int unsigned pwr_off_threshold();
    return plusarg_uint("off_threshold", 32'(bn_csr_map_pkg::OFF_THRESHOLD_RESET));
  endfunction

  // Idle cycles to wait for every router to reach Off, with room for the controller's ramp
  function automatic int unsigned pwr_off_wait();
    return plusarg_uint("off_wait", pwr_off_threshold() + 600);
  endfunction

  // Lower the thresholds in every tier when the run asks for it
  task automatic pwr_set_thresholds();
    if ($test$plusargs("off_threshold=")) begin
      for (int z = 0; z < int'(MESH_Z); z++)
        apb_write_ok(z, bn_csr_map_pkg::REG_OFF_THRESHOLD, 32'(pwr_off_threshold()));
      $display("%0t cycle %0d: OFF_THRESHOLD %0d in every tier", $time, cycle,
               pwr_off_threshold());
    end
    if ($test$plusargs("gate_threshold=")) begin
      for (int z = 0; z < int'(MESH_Z); z++)
        apb_write_ok(z, bn_csr_map_pkg::REG_GATE_THRESHOLD,
                     32'(plusarg_uint("gate_threshold", 16)));
      $display("%0t cycle %0d: GATE_THRESHOLD %0d in every tier", $time, cycle,
               plusarg_uint("gate_threshold", 16));
    end
  endtask

  // Wait until every router is off with its request acknowledged
  task automatic pwr_wait_all_off(string when);
    int unsigned limit;
    int unsigned waited;
    limit = pwr_off_wait();
    waited = 0;
    while (waited < limit && (pwr_count(PWR_OFF) != N || !(&pctl_off_ack))) begin
      wait_cycles(1);
      waited++;
    end
    $display("%0t cycle %0d: %0d cycles waited for power-off %s (%s)", $time, cycle, waited, when,
             pwr_census());
    check(pwr_count(PWR_OFF) == N, $sformatf("every router off %s (%s)", when, pwr_census()));
    check(&pctl_off_req && &pctl_off_ack, $sformatf(
          "every tile requested power-off and was acknowledged %s", when));
  endtask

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
    check(pwr_links_not_gated(1'b1) == 0,
          "every link between gated routers is up with sleep and hold at 0");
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

  // Send one read into a mesh that is off and compare the routers it woke with the model
  task automatic pwr_check_off_path(int unsigned src, int unsigned dst, int unsigned offset,
                                    output int cycles);
    time all_off_at;
    logic [N-1:0] woke;
    logic [N-1:0] request;
    logic [N-1:0] response;
    string request_route;
    string response_route;
    all_off_at = $time;
    pwr_request_latency(src, dst, 1'b0, offset, 0, cycles);
    wait_cycles(20);
    woke = '0;
    for (int n = 0; n < N; n++) woke[n] = pwr_left_off[n] > all_off_at;
    request = pwr_model_path(src, dst, '0, request_route);
    response = pwr_model_path(dst, src, request, response_route);
    $display("off path %0d to %0d: request %s, response %s", src, dst, request_route,
             response_route);
    $display("off path %0d to %0d: %0d routers left Off (%s ), %0d on the model path (%s )", src,
             dst, pwr_ones(woke), pwr_node_list(woke), pwr_ones(request | response),
             pwr_node_list(request | response));
    check(woke == (request | response), $sformatf(
          "read %0d to %0d woke exactly the %0d routers on its path", src, dst,
          pwr_ones(request | response)));
  endtask

  // Wake from Off on the longest path, and report the added latency of the first flit
  task automatic run_pwr_wake_off();
    int unsigned far;
    int asleep;
    int awake;
    far = N - 1;
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    $display("%0t cycle %0d: idle until every router is off", $time, cycle);
    pwr_wait_all_off("after traffic");
    $display("links with both ends off moved up to %0d cycles after the later session end",
             pwr_session_lag());
    check(pwr_links_awake(1'b1) == 0, "every vertical link still since its session ended");
    for (int z = 0; z + 1 < int'(MESH_Z); z++) begin
      for (int t = 0; t < int'(T); t++) begin
        bond_fwd_t up_fwd;
        up_fwd = bond_fwd_t'(up_fwd_o[z][t]);
        check(up_fwd.sleep && !up_fwd.alive, $sformatf(
              "tier %0d tile %0d reports sleep and no link toward the tier above", z, t));
      end
    end

    // Time a read from Off, then the same read behind a warm one
    pwr_check_off_path(0, far, 32'h0000_5000, asleep);
    pwr_request_latency(0, far, 1'b0, 32'h0000_5040, plusarg_uint("trail", 12), awake);
    $display("wake from off, read node 0 to %0d: %0d cycles, %0d awake, %0d added (reported)", far,
             asleep, awake, asleep - awake);
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    check(1'b1, "traffic completed after the wake from off");
    pwr_handshake_summary();
  endtask

  // One read at a time into a mesh that is off wakes only the routers on its path
  task automatic run_pwr_off_path();
    int unsigned sources[3];
    int unsigned destinations[3];
    int cycles;
    sources = '{0, N - 1, MESH_X - 1};
    destinations = '{N - 1, 0, N - T};
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    $display("path method: one read into a mesh that is off, routers that left Off against the");
    $display("path method: fixed pick among ports toward awake routers, else among all ports");
    foreach (sources[k]) begin
      pwr_wait_all_off($sformatf("before read %0d", k));
      pwr_check_off_path(sources[k], destinations[k], 32'h0000_5200 + 64 * k, cycles);
      $display("read %0d to %0d from off: %0d cycles", sources[k], destinations[k], cycles);
    end
    pwr_handshake_summary();
  endtask

  // Random traffic in rounds with idle gaps long enough to gate, or to switch off
  task automatic run_pwr_random(bit with_off);
    int unsigned rounds;
    int unsigned quota;
    int unsigned gates;
    int unsigned wakes;
    int unsigned offs;
    int unsigned off_twice;
    rounds = plusarg_uint("rounds", 6);
    quota  = plusarg_uint("quota", 10);
    handshake_check = with_off;
    wait_cycles(plusarg_uint("start_delay", 200));
    if (with_off) pwr_set_thresholds();
    for (int round = 0; round < int'(rounds); round++) begin
      logic [N-1:0] nodes;
      int unsigned gap;
      for (int n = 0; n < N; n++) nodes[n] = test_rng.percent(60);
      start_traffic(quota, nodes);
      wait_done();
      if (with_off && round % 2 == 1) gap = pwr_off_wait();
      else gap = test_rng.range(20, plusarg_uint("gap_max", 400));
      $display("%0t cycle %0d: round %0d done (%s), idle %0d cycles", $time, cycle, round,
               pwr_census(), gap);
      wait_cycles(gap);
    end
    gates = 0;
    wakes = 0;
    offs  = 0;
    off_twice = 0;
    for (int n = 0; n < N; n++) begin
      gates += pwr_gate_events[n];
      wakes += pwr_wake_events[n];
      offs  += pwr_off_events[n];
      if (pwr_off_events[n] >= 2) off_twice++;
    end
    $display("cover power events: %0d gated, %0d woken from gated, %0d off, %0d power cycles",
             gates, wakes, offs, pctl_on_total());
    $display("cover power events: %0d routers switched off, woken and switched off again",
             off_twice);
    check(gates != 0 && wakes != 0, "routers gated and woke under random traffic");
    if (with_off) check(offs != 0 && pctl_on_total() != 0, "routers switched off and back on");

    // Four rounds give two off gaps with traffic between them
    if (with_off && rounds >= 4)
      check(off_twice != 0, "some router switched off again after a wake from off");
    pwr_handshake_summary();
  endtask

  function automatic int unsigned pctl_on_total();
    int unsigned sum;
    sum = 0;
    for (int n = 0; n < N; n++) sum += pctl_ons[n];
    return sum;
  endfunction

  // The first cycle that reads Clock-gated, or the first with the power-off request high
  function automatic time pwr_commit_mark(int unsigned node, bit to_off);
    return to_off ? pwr_req_rose[node] : pwr_left_active[node];
  endfunction

  // Start a trial from the same state every time
  task automatic pwr_commit_settle(bit to_off, string when);
    if (to_off) pwr_wait_all_off(when);
    else pwr_wait_asleep(plusarg_uint("gate_wait", 200), when);
  endtask

  // Sweep a request across the cycle in which the router commits to sleep. A calibration read
  // finds the commit cycle from the tile's power state or power-off request, and the sweep
  // then places the request's first ARVALID cycle on each cycle around it.
  task automatic run_pwr_commit(bit to_off);
    int unsigned node;
    int unsigned span;
    int unsigned commit_hits;
    int unsigned late_hits;
    int mark_offset;
    int commit_offset;
    int abort_offset;
    int lag;
    int first;
    int awake;
    bn_axi_txn warm;
    bn_axi_txn late;
    time done_at;
    time pushed;
    string mark_name;
    node = plusarg_uint("commit_node", T + 1) % N;
    span = plusarg_uint("span", 12);
    mark_name = to_off ? "pctl_off_req" : "Clock-gated";
    handshake_check = to_off;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    pwr_request_latency(node, node, 1'b0, 32'h0000_6000, plusarg_uint("trail", 12), awake);

    // Calibrate the commit cycle after one read
    pwr_commit_settle(to_off, "before the calibration");
    warm = make_read(node_addr(node_id(node), 32'h0000_6040), 1, 0);
    run_txn(node_id(node), warm);
    done_at = $time;
    for (int c = 0; c < int'(pwr_off_wait()) && pwr_commit_mark(node, to_off) <= done_at; c++)
      wait_cycles(1);
    if (pwr_commit_mark(node, to_off) <= done_at)
      fail($sformatf("node %0d never reached %s after the calibration read", node, mark_name));
    mark_offset = pwr_cycles(done_at, pwr_commit_mark(node, to_off));
    commit_offset = mark_offset - (to_off ? 2 : 1);
    abort_offset = to_off ? commit_offset + 1 : commit_offset;

    // Measure how long a queued read takes to reach ARVALID
    late = make_read(node_addr(node_id(node), 32'h0000_6080), 1, 0);
    pushed = $time;
    run_txn(node_id(node), late);
    lag = pwr_cycles(pushed, pwr_ar_valid_at[node]);
    first = commit_offset - lag - int'(span / 2);
    if (first < 0) first = 0;
    $display("commit method: node %0d reads its own slice, idles, and reads again (%s marks",
             node, mark_name);
    $display("commit method: the commit), %s after %0d cycles, so the commit cycle is %0d",
             mark_name, mark_offset, commit_offset);
    $display("commit method: ARVALID follows the queue by %0d cycles, delays %0d to %0d are swept",
             lag, first, first + int'(span) - 1);

    commit_hits = 0;
    late_hits = 0;
    for (int delay = first; delay < first + int'(span); delay++) begin
      int request_at;
      int latency;
      bit committed;
      time mark;
      pwr_commit_settle(to_off, $sformatf("before delay %0d", delay));
      warm = make_read(node_addr(node_id(node), 32'h0000_6040), 1, 0);
      run_txn(node_id(node), warm);
      done_at = $time;
      wait_cycles(delay);
      late = make_read(node_addr(node_id(node), 32'h0000_6080), 1, 0);
      run_txn(node_id(node), late);
      check(late.resp[0] == RESP_OKAY, "read across the commit answered OKAY");
      request_at = pwr_cycles(done_at, pwr_ar_valid_at[node]);
      latency = pwr_cycles(s_ar_hs[node], m_ar_first[node]);
      mark = pwr_commit_mark(node, to_off);
      committed = mark > done_at && mark <= late.t_end;
      $display("commit delay %0d: ARVALID in cycle %0d, %s, latency %0d cycles", delay, request_at,
               committed ? $sformatf("%s in cycle %0d", mark_name, pwr_cycles(done_at, mark)) :
               "stayed awake", latency);

      // A request up to the commit (or the isolate cycle of power-off) aborts the sequence
      if (request_at <= abort_offset)
        check(!committed, $sformatf("request in cycle %0d keeps node %0d awake", request_at, node));
      else
        check(committed && pwr_cycles(done_at, mark) == mark_offset, $sformatf(
              "request in cycle %0d finds %s in cycle %0d as calibrated", request_at, mark_name,
              mark_offset));
      if (request_at == commit_offset) commit_hits++;
      if (request_at == abort_offset + 1) late_hits++;
      if (!to_off)
        check(latency - awake <= int'(WAKE_PENALTY_MAX), $sformatf(
              "delay %0d wake penalty %0d <= %0d", delay, latency - awake, WAKE_PENALTY_MAX));
    end
    $display("cover commit collision (%s): %0d in the commit cycle, %0d just past the last abort",
             to_off ? "off" : "gated", commit_hits, late_hits);
    check(commit_hits != 0, "the sweep placed a request in the commit cycle");
    check(late_hits != 0, "the sweep placed a request just after the last abort point");
    pwr_handshake_summary();
  endtask

  // Reset one tier while every router sleeps, then traffic from the first cycle after it
  task automatic run_pwr_reset_asleep(bit off);
    int unsigned tier;
    tier = plusarg_uint("reset_tier", 1);
    handshake_check = off;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    if (off) pwr_wait_all_off("before the reset");
    else wait_cycles(200);
    pwr_check_all_asleep("before the reset");
    pulse_reset(MESH_Z'(1) << tier, plusarg_uint("use_por", 0) != 0, 20);
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    check(1'b1, "traffic completed after the reset of a sleeping tier");
    wait_cycles(IDLE_GATE_CYCLES);
    pwr_check_all_asleep("after the reset and traffic");
    pwr_handshake_summary();
  endtask

  // A router that drains again right after a power cycle must wait until the old hold falls
  task automatic run_pwr_stale_hold();
    int unsigned tier;
    int unsigned node;
    int unsigned after_read;
    int unsigned after_reset;
    int cycles;
    tier = plusarg_uint("reset_tier", 1);
    node = tier * T;
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    pwr_wait_all_off("before the stale-hold trials");
    apb_write_ok(tier, bn_csr_map_pkg::REG_OFF_THRESHOLD, 32'(plusarg_uint("stale_threshold", 1)));
    $display("%0t cycle %0d: OFF_THRESHOLD %0d in tier %0d", $time, cycle,
             plusarg_uint("stale_threshold", 1), tier);

    // Wake one router with a read of its own slice and let it drain at once
    pwr_request_latency(node, node, 1'b0, 32'h0000_7000, 0, cycles);
    pwr_wait_all_off("after the read in the short-threshold tier");
    after_read = pwr_stale_hits();
    $display("stale hold: %0d drains waited on a hold, after a read woke node %0d",
             after_read, node);

    // Reset the tier while it is off, so that every router there wakes with no traffic. The run
    // sets controller ramps of 100 to 300 cycles, so the routers of the tier power up far apart
    // and each finds no powered neighbor, brings no link up and drains again at once.
    pulse_reset(MESH_Z'(1) << tier, 1'b0, 20);
    pwr_wait_all_off("after the reset of the short-threshold tier");
    after_reset = pwr_stale_hits() - after_read;
    $display("cover stale hold: %0d drains waited on a hold after the read, %0d after reset",
             after_read, after_reset);
    check(after_read + after_reset != 0,
          "a router drained again while a bond hold from its last power cycle was high");

    // Restore the threshold and check traffic
    apb_write_ok(tier, bn_csr_map_pkg::REG_OFF_THRESHOLD, 32'(pwr_off_threshold()));
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
    check(1'b1, "traffic completed after the stale-hold trials");
    pwr_handshake_summary();
  endtask

  // Session ends and starts of each vertical link, from the alive flag of each end
  int unsigned link_alive_falls[MESH_Z][T][2];
  int unsigned link_alive_rises[MESH_Z][T][2];

  for (genvar z = 0; z + 1 < MESH_Z; z++) begin : g_alive_watch
    for (genvar t = 0; t < T; t++) begin : g_tile
      for (genvar dir = 0; dir < 2; dir++) begin : g_dir
        localparam int unsigned ZX = dir == 0 ? z : z + 1;
        bond_fwd_t fwd;
        logic alive_before;

        assign fwd = bond_fwd_t'(dir == 0 ? up_fwd_o[z][t] : down_fwd_o[z+1][t]);

        always @(posedge clk[ZX]) begin
          alive_before <= fwd.alive;
          if (tier_settled[z] && tier_settled[z+1]) begin
            if (alive_before && !fwd.alive) link_alive_falls[z][t][dir]++;
            if (!alive_before && fwd.alive) link_alive_rises[z][t][dir]++;
          end
        end
      end
    end
  end

  function automatic int unsigned pwr_alive_changes(bit rises);
    int unsigned sum;
    sum = 0;
    for (int z = 0; z + 1 < int'(MESH_Z); z++)
      for (int t = 0; t < int'(T); t++)
        for (int dir = 0; dir < 2; dir++)
          sum += rises ? link_alive_rises[z][t][dir] : link_alive_falls[z][t][dir];
    return sum;
  endfunction

  // Count vertical links whose two ends are both in the given state
  function automatic int unsigned pwr_links_in(pwr_state_e state);
    int unsigned count;
    count = 0;
    for (int z = 0; z + 1 < int'(MESH_Z); z++)
      for (int t = 0; t < int'(T); t++)
        if (tile_pwr[z*T+t] == state && tile_pwr[(z+1)*T+t] == state) count++;
    return count;
  endfunction

  // No packet was cut and no response was discarded in any tier
  task automatic pwr_check_nothing_cut();
    for (int z = 0; z < int'(MESH_Z); z++) begin
      logic [31:0] poisoned;
      logic [31:0] stale;
      apb_read_ok(z, bn_csr_map_pkg::REG_POISON_COUNT, poisoned);
      apb_read_ok(z, bn_csr_map_pkg::REG_STALE_COUNT, stale);
      check(poisoned == 0 && stale == 0, $sformatf(
            "tier %0d POISON_COUNT and STALE_COUNT read 0 (%0d and %0d)", z, poisoned, stale));
    end
  endtask

  // Traffic in bursts across offset or drifting tier clocks. After even rounds the mesh idles
  // until every router and vertical link sleeps, after odd rounds until every router is off.
  task automatic run_pwr_phase();
    int unsigned rounds;
    int unsigned quota;
    int unsigned gated_links;
    int unsigned off_links;
    int unsigned gates;
    int unsigned wakes;
    int unsigned offs;
    rounds = plusarg_uint("rounds", 6);
    quota = plusarg_uint("quota", 6);
    gated_links = 0;
    off_links = 0;
    handshake_check = 1'b1;
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    for (int round = 0; round < int'(rounds); round++) begin
      logic [N-1:0] nodes;
      for (int n = 0; n < N; n++) nodes[n] = round == 0 || test_rng.percent(60);
      start_traffic(quota, nodes);
      wait_done();
      $display("%0t cycle %0d: round %0d done (%s)", $time, cycle, round, pwr_census());

      // Sleep, then count the links that went down with both ends
      if (round % 2 == 1) begin
        pwr_wait_all_off($sformatf("after round %0d", round));
        $display("links with both ends off moved up to %0d cycles after the later session end",
                 pwr_session_lag());
        check(pwr_links_awake(1'b1) == 0, $sformatf(
              "every vertical link still since its session ended, round %0d", round));
        off_links += pwr_links_in(PWR_OFF);
      end else begin
        pwr_wait_asleep(plusarg_uint("gate_wait", 300), $sformatf("after round %0d", round));
        check(pwr_links_not_gated(1'b1) == 0, $sformatf(
              "every link between gated routers up with sleep and hold at 0, round %0d", round));
        gated_links += pwr_links_in(PWR_GATED);
      end
      $display("%0t cycle %0d: round %0d asleep (%s), %0d links gated and %0d off so far", $time,
               cycle, round, pwr_census(), gated_links, off_links);

      // Start the next burst at a random offset from the last state change
      wait_cycles(test_rng.range(0, 40));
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
    $display("cover link events: %0d links seen still between gated routers, %0d between off",
             gated_links, off_links);
    $display("cover link events: %0d link ends dropped alive and %0d raised it again",
             pwr_alive_changes(1'b0), pwr_alive_changes(1'b1));
    check(gates != 0 && wakes != 0, "routers gated and woke across the offset tiers");
    check(offs != 0 && pctl_on_total() != 0, "routers switched off and back on");
    check(gated_links != 0 && off_links != 0, "vertical links gated and went down with power off");
    check(pwr_alive_changes(1'b0) != 0 && pwr_alive_changes(1'b1) != 0,
          "vertical link sessions ended and started again");
    pwr_check_nothing_cut();
    pwr_handshake_summary();
  endtask

  // Count the routers of the tiers in mask, outside the busy tier, that read the given state
  function automatic int unsigned pwr_count_in(pwr_state_e state, logic [MESH_Z-1:0] mask,
                                               int unsigned busy);
    int unsigned count;
    count = 0;
    for (int n = 0; n < N; n++) if (mask[n/T] && n / T != busy && tile_pwr[n] == state) count++;
    return count;
  endfunction

  // Reset while every router outside one busy tier is clock-gated, off or waking from off, with
  // an AXI request and an APB write in the first open cycle of every reset tier
  task automatic run_pwr_reset_first();
    string state;
    pwr_state_e wanted;
    logic [MESH_Z-1:0] mask;
    logic [N-1:0] busy_nodes;
    bit use_por;
    int unsigned busy;
    int unsigned waker;
    int unsigned source;
    int unsigned quota;
    int unsigned expected;
    int unsigned waited;
    bn_axi_txn wake_read;
    if (!$value$plusargs("pwr_at=%s", state)) state = "gated";
    wanted = state == "gated" ? PWR_GATED : state == "off" ? PWR_OFF : PWR_WAKING;
    use_por = plusarg_uint("use_por", 0) != 0;
    mask = plusarg_uint("all_tiers", 0) != 0 ? '1 : MESH_Z'(1) << plusarg_uint("reset_tier", 1);
    busy = plusarg_uint("busy_tier", MESH_Z - 1);
    waker = plusarg_uint("waking_node", T + 1) % N;
    source = plusarg_uint("waking_src", waker) % N;
    quota = plusarg_uint("quota", 10);
    busy_nodes = tier_nodes(busy);
    handshake_check = state != "gated";
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    start_traffic(quota, '1);
    wait_done();
    if (state == "gated") pwr_wait_asleep(plusarg_uint("gate_wait", 300), "before the reset");
    else pwr_wait_all_off("before the reset");

    // Keep the busy tier's initiators reading and writing among themselves
    for (int n = 0; n < N; n++) if (busy_nodes[n]) gen_target[n] = tier_ids(busy);
    start_traffic(plusarg_uint("busy_quota", 40), busy_nodes);
    wait_cycles(plusarg_uint("busy_lead", 60));

    // Cost entries from the busy tier can wake gated routers beyond it, so wait for the state
    expected = 0;
    for (int z = 0; z < int'(MESH_Z); z++) if (mask[z] && z != int'(busy)) expected += T;
    waited = 0;
    while (state != "waking" && pwr_count_in(wanted, mask, busy) != expected && waited < 2000)
    begin
      wait_cycles(1);
      waited++;
    end

    // Wake one router from Off and place the reset a few cycles into its wake
    if (state == "waking") begin
      wake_read = make_read(node_addr(node_id(waker), 32'h0000_7400), 1, 0);
      directed_q[node_id(source)].push_back(wake_read);
      while (tile_pwr[waker] != PWR_WAKING && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      wait_cycles(test_rng.range(0, plusarg_uint("waking_span", 8)));
    end

    $display("%0t cycle %0d: reset lands with %0d routers of the reset tiers %s (%s), %0d open",
             $time, cycle, pwr_count_in(wanted, mask, busy), state, pwr_census(), sb.open_count());
    if (state == "waking")
      check(tile_pwr[waker] == PWR_WAKING, $sformatf("node %0d waking at the reset", waker));
    else
      check(pwr_count_in(wanted, mask, busy) == expected, $sformatf(
            "every router of the reset tiers outside tier %0d %s", busy, state));
    check(sb.open_count() != 0, "transactions open at the reset");

    // Reset with accesses in the first open cycle, then traffic everywhere
    rfa_arm(mask);
    pulse_reset(mask, use_por, plusarg_uint("reset_len", 20));
    for (int n = 0; n < N; n++)
      gen_target[n] = tier_ids(0) | tier_ids(1) | tier_ids(2) | tier_ids(3);
    start_traffic(quota, '1);
    rfa_judge(mask);
    wait_done();
    check(1'b1, "traffic completed after the reset");

    // A read from a tier that was not reset is answered, aborted or not
    if (state == "waking" && !mask[source/T])
      check(wake_read.t_end != 0, $sformatf("read %0d to %0d that woke node %0d answered %0d",
                                            source, waker, waker, wake_read.resp[0]));
    wait_cycles(IDLE_GATE_CYCLES);
    pwr_check_all_asleep("after the reset and traffic");
    pwr_handshake_summary();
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
      "pwr_off_path": run_pwr_off_path();
      "pwr_stale_hold": run_pwr_stale_hold();
      "pwr_random_gate": run_pwr_random(1'b0);
      "pwr_random_off": run_pwr_random(1'b1);
      "pwr_commit_gate": run_pwr_commit(1'b0);
      "pwr_commit_off": run_pwr_commit(1'b1);
      "pwr_reset_gated": run_pwr_reset_asleep(1'b0);
      "pwr_reset_off": run_pwr_reset_asleep(1'b1);
      "pwr_load": run_pwr_load();
      "pwr_phase": run_pwr_phase();
      "pwr_reset_first": run_pwr_reset_first();
      default: found = 1'b0;
    endcase
  endtask
