// Cost unit testbench

module tb_cost;
  import bn_pkg::*;
  import bn_route_model_pkg::*;
  import bn_cost_model_pkg::*;
  import bn_dv_pkg::*;

  localparam int unsigned MESH_X = 4;
  localparam int unsigned MESH_Y = 4;
  localparam int unsigned MESH_Z = 4;
  localparam int unsigned LOOKUPS = 8;
  localparam int unsigned MAX_ERRORS_SHOWN = 20;

  // The spec gives no update timing, so settling waits for a long quiet spell
  localparam int unsigned QUIET_CYCLES = 300;
  localparam int unsigned SETTLE_LIMIT = 20000;
  localparam int unsigned RESEND_LIMIT = 1000;

  // Links stay down this long after each reset, which covers one pass over every entry
  localparam int unsigned DOWN_CYCLES = 100;

  // Run settings
  string                        test_name;
  route_mode_e                  mode;
  node_t                        node;
  int unsigned                  max_cycles;
  bn_rand                       rng;
  bn_cost_table                 model;

  // Design under test
  logic                         clk;
  logic                         rst_n;
  logic         [          3:0] decay_shift;
  logic         [          7:0] clamp;
  logic         [          7:0] hyst;
  logic         [ ROUTED_W-1:0] routed;
  port_mask_t                   link_up;
  port_mask_t                   asleep;
  cost_msg_t    [NUM_PORTS-1:0] cost_in;
  node_t        [  LOOKUPS-1:0] lookup_dst;
  cost_msg_t                    cost_out;
  rank_t        [NUM_NODES-1:0] rank_table;
  port_mask_t                   asleep_seen;
  rank_t        [  LOOKUPS-1:0] rank;
  logic                         idle;

  bn_cost #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .node_i       (node),
      .mode_i       (mode),
      .decay_shift_i(decay_shift),
      .clamp_i      (clamp),
      .hyst_i       (hyst),
      .routed_i     (routed),
      .link_up_i    (link_up),
      .asleep_i     (asleep),
      .cost_i       (cost_in),
      .cost_o       (cost_out),
      .rank_o       (rank_table),
      .asleep_o     (asleep_seen),
      .idle_o       (idle)
  );

  // Look up ranks as an input port does, from the table and the registered sleep flags
  function automatic logic [1:0] pair_rank(input logic [1:0] stored, input bit first_dead,
                                           input bit second_dead);
    if (first_dead && second_dead) return 2'b00;
    if (first_dead) return 2'b10;
    if (second_dead) return 2'b01;
    return stored;
  endfunction

  function automatic rank_t table_rank(input node_t dst);
    bit    dead  [3];
    rank_t stored;
    rank_t result;
    stored = rank_table[dst];
    for (int a = 0; a < 3; a++) begin
      port_e port;
      port    = axis_port(node, dst, a);
      dead[a] = port == PORT_LOCAL || asleep_seen[port];
    end
    result.xy = pair_rank(stored.xy, dead[0], dead[1]);
    result.xz = pair_rank(stored.xz, dead[0], dead[2]);
    result.yz = pair_rank(stored.yz, dead[1], dead[2]);
    return result;
  endfunction

  always_comb begin
    for (int k = 0; k < int'(LOOKUPS); k++) rank[k] = table_rank(lookup_dst[k]);
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // Neighbor tables and their send queues
  int unsigned neighbor      [NUM_PORTS] [NUM_NODES];
  int unsigned send_queue    [NUM_PORTS] [        $];
  port_mask_t  link_present;
  port_mask_t  link_prev;

  // What the neighbors have received
  int          received      [NUM_NODES];
  int          sent_at       [NUM_NODES];
  bit          resend_seen   [NUM_NODES];
  int unsigned resend_count;
  int unsigned sends;
  longint      cycle;
  int unsigned errors;
  int unsigned reset_cycles;

  // Hysteresis watch: sends inside the window must move by the threshold
  bit          hyst_watch;
  int unsigned hyst_checked;
  int unsigned idle_low_seen;

  function automatic void report_error(input string text);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  function automatic bit is_node(input int unsigned dst);
    return in_mesh(node_t'(dst), MESH_X, MESH_Y, MESH_Z);
  endfunction

  function automatic int unsigned random_node();
    node_t dst;
    do dst = node_t'(rng.next()); while (!is_node(dst));
    return dst;
  endfunction

  function automatic port_e random_link();
    port_e port;
    do port = port_e'(rng.range(1, NUM_PORTS - 1)); while (!link_present[port]);
    return port;
  endfunction

  // Neighbor tables start at their own hop counts
  task automatic reset_neighbors();
    for (int p = 0; p < NUM_PORTS; p++) begin
      send_queue[p].delete();
      for (int d = 0; d < NUM_NODES; d++) begin
        neighbor[p][d] = link_present[p] ? hop_count(node_step(node, port_e'(p)), node_t'(d)) :
            COST_NONE;
      end
    end
  endtask

  // Change one neighbor entry and queue it for sending
  function automatic void neighbor_update(input port_e port, input int unsigned dst,
                                          input int unsigned value);
    neighbor[port][dst] = value > COST_MAX ? COST_MAX : value;
    send_queue[port].push_back(dst);
  endfunction

  function automatic void random_update(input int unsigned spread);
    port_e       port;
    int unsigned dst;
    port = random_link();
    dst  = random_node();
    neighbor_update(port, dst, hop_count(node_step(node, port), node_t'(dst)) + rng.range(0, spread
                    ));
  endfunction

  function automatic bit queues_empty();
    for (int p = 0; p < NUM_PORTS; p++) if (send_queue[p].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Drive neighbor entries, one per link and cycle, and watch what the unit sends
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(max_cycles)) finish(1'b0, "watchdog expired");

    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && cost_out.valid) report_error("cost entry sent during reset");
      for (int p = 0; p < NUM_PORTS; p++) cost_in[p] <= '0;
      link_prev = '0;
    end else begin
      reset_cycles = 0;
      model.routed(routed);

      // Bring-up of a link makes the neighbor resend its whole table
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (link_up[p] && !link_prev[p]) begin
          send_queue[p].delete();
          for (int d = 0; d < NUM_NODES; d++) if (is_node(d)) send_queue[p].push_back(d);
        end
      end
      link_prev = link_up;

      for (int p = 0; p < NUM_PORTS; p++) begin
        cost_msg_t entry;
        entry = '0;
        if (link_up[p] && send_queue[p].size() != 0) begin
          int unsigned dst;
          dst         = send_queue[p].pop_front();
          entry.valid = 1'b1;
          entry.dst   = node_t'(dst);
          entry.value = COST_W'(neighbor[p][dst]);
          model.neighbor_entry(port_e'(p), dst, neighbor[p][dst]);
        end
        cost_in[p] <= entry;
      end

      if (!idle) idle_low_seen++;
      if (cost_out.valid) begin
        int unsigned dst;
        dst = cost_out.dst;
        sends++;
        if (!is_node(dst)) report_error($sformatf("entry for %0d outside the mesh", dst));
        if (cost_out.value == COST_NONE) report_error($sformatf("entry %0d sent as 255", dst));
        if (hyst_watch && received[dst] >= 0) begin
          hyst_checked++;
          if (!model.moved_enough(received[dst], cost_out.value)) begin
            report_error($sformatf(
                         "entry %0d sent as %0d while dirty, last sent %0d, threshold %0d",
                         dst,
                         cost_out.value,
                         received[dst],
                         model.hyst
                         ));
          end
        end
        if (!resend_seen[dst]) begin
          resend_seen[dst] = 1'b1;
          resend_count++;
        end
        received[dst] = cost_out.value;
        sent_at[dst]  = int'(cycle);
      end
    end
  end

  task automatic finish(input bit pass, input string reason);
    if (pass && errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, (errors > 0 && pass) ? "errors reported" : reason);
      $fatal(1);
    end
  endtask

  function automatic void clear_resend();
    foreach (resend_seen[d]) resend_seen[d] = 1'b0;
    resend_count = 0;
  endfunction

  function automatic int unsigned mesh_nodes();
    return MESH_X * MESH_Y * MESH_Z;
  endfunction

  // Wait until the neighbors have sent everything and the unit has been quiet for a while
  task automatic settle(input string what);
    int unsigned waited;
    int unsigned calm;
    waited = 0;
    calm   = 0;
    while (calm < QUIET_CYCLES && waited < SETTLE_LIMIT) begin
      @(posedge clk);
      waited++;
      calm = (queues_empty() && !cost_out.valid) ? calm + 1 : 0;
    end
    if (waited >= SETTLE_LIMIT) begin
      report_error($sformatf("%s: not settled after %0d cycles", what, waited));
    end
  endtask

  // Compare every entry the neighbors hold with the model
  task automatic check_table(input string what);
    int unsigned wrong;
    wrong = 0;
    for (int d = 0; d < NUM_NODES; d++) begin
      int unsigned expected;
      if (!is_node(d)) continue;
      expected = model.value(d);
      if (received[d] != int'(expected)) begin
        wrong++;
        report_error($sformatf(
                     "%s: entry %s is %0d, expected %0d (c %0d, least copy %0d)",
                     what,
                     node_name(
                         node_t'(d)
                     ),
                     received[d],
                     expected,
                     model.c(),
                     model.least_copy(
                         d
                     )
                     ));
      end
    end
    $display("[%0d] %s: %0d entries checked, %0d wrong, c %0d, %0d entries sent so far", cycle,
             what, mesh_nodes(), wrong, model.c(), sends);
  endtask

  // Compare rank outputs for random lookups with the model
  task automatic check_ranks(input int unsigned rounds, input string what);
    int unsigned wrong;
    int unsigned ties;
    wrong = 0;
    ties  = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      @(negedge clk);
      for (int k = 0; k < int'(LOOKUPS); k++) begin
        lookup_dst[k] = node_t'(rng.percent(5) ? node : random_node());
      end
      #1;
      for (int k = 0; k < int'(LOOKUPS); k++) begin
        rank_t expected;
        expected = model.rank(lookup_dst[k]);
        if (expected.xy == 2'b00 || expected.xz == 2'b00 || expected.yz == 2'b00) ties++;
        if (rank[k] !== expected) begin
          wrong++;
          report_error($sformatf(
                       "%s: rank of %s on lookup %0d is %b, expected %b (asleep %b)",
                       what,
                       node_name(
                           lookup_dst[k]
                       ),
                       k,
                       rank[k],
                       expected,
                       asleep
                       ));
        end
      end
    end
    $display("[%0d] %s: %0d lookups checked, %0d with ties, %0d wrong", cycle, what,
             rounds * LOOKUPS, ties, wrong);
  endtask

  // With every link down after reset, V and S both hold hop counts, so nothing may leave
  task automatic check_quiet_after_reset(input string what, input int unsigned sends_before);
    repeat (DOWN_CYCLES) @(posedge clk);
    $display("[%0d] %s: %0d entries sent with the links down, idle %b", cycle, what,
             sends - sends_before, idle);
    if (sends != sends_before) begin
      report_error($sformatf("%s: %0d entries sent before any link came up", what,
                             sends - sends_before));
    end
    if (!idle) report_error($sformatf("%s: idle_o low with the links down", what));
  endtask

  // Reset the unit, bring every link up and wait for the tables to settle
  task automatic start_up();
    rst_n   <= 1'b0;
    link_up <= '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    model.reset();
    reset_neighbors();
    check_quiet_after_reset("after reset", sends);
    clear_resend();
    link_up <= link_present;
    settle("bring-up");
    if (resend_count != mesh_nodes()) begin
      report_error($sformatf("bring-up sent %0d of %0d entries", resend_count, mesh_nodes()));
    end
    check_table("after bring-up");
  endtask

  // Random neighbor updates in bursts
  task automatic run_recompute(input int unsigned rounds, input int unsigned spread);
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned count;
      count = rng.range(1, 300);
      for (int i = 0; i < int'(count); i++) begin
        random_update(spread);
        if (rng.percent(30)) @(posedge clk);
      end
      settle($sformatf("round %0d", r));
      check_table($sformatf("round %0d, %0d updates", r, count));
    end
  endtask

  // Hold the routed count steady and check that every entry carries c
  task automatic hold_routed(input int unsigned flits, input int unsigned shift_value,
                             input int unsigned clamp_value);
    int unsigned steady;
    decay_shift <= 4'(shift_value);
    clamp       <= 8'(clamp_value);
    model.shift = shift_value;
    model.clamp = clamp_value;
    steady      = steady_count(flits, shift_value, clamp_value);
    routed <= ROUTED_W'(flits);
    repeat (2000) @(posedge clk);
    settle($sformatf("routed %0d shift %0d clamp %0d", flits, shift_value, clamp_value));
    if (model.count != steady) begin
      report_error($sformatf("model count %0d, steady count %0d", model.count, steady));
    end
    check_table(
        $sformatf(
        "routed %0d shift %0d clamp %0d, expected c %0d", flits, shift_value, clamp_value, steady));
    routed <= '0;
    repeat (600) @(posedge clk);
    settle("decay to zero");
    if (model.count != 0) report_error($sformatf("model count %0d after decay", model.count));
    check_table("after decay");
  endtask

  task automatic run_decay();
    run_recompute(2, 6);
    hold_routed(1, 4, 16);
    hold_routed(2, 4, 16);
    hold_routed(3, 2, 255);
    hold_routed(7, 0, 255);
    hold_routed(5, 3, 30);
    hold_routed(7, 4, 200);
    hold_routed(4, 1, 0);

    // Random pulses, then back to zero
    decay_shift <= 4'd4;
    clamp       <= 8'd16;
    model.shift = 4;
    model.clamp = 16;
    for (int i = 0; i < 1500; i++) begin
      routed <= rng.percent(40) ? ROUTED_W'(rng.range(1, 7)) : '0;
      if (rng.percent(5)) random_update(6);
      @(posedge clk);
    end
    routed <= '0;
    repeat (600) @(posedge clk);
    settle("after random pulses");
    check_table("after random pulses");
  endtask

  // Entries near the top saturate at 254 and never reach 255
  task automatic run_saturate();
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (!link_present[p]) continue;
      for (int d = 0; d < NUM_NODES; d++) begin
        if (is_node(d) && d != node) neighbor_update(port_e'(p), d, rng.range(240, 254));
      end
    end
    settle("high neighbor values");
    check_table("high neighbor values");
    hold_routed(7, 4, 255);
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (!link_present[p]) continue;
      for (int d = 0; d < NUM_NODES; d++)
      if (is_node(d) && d != node) neighbor_update(port_e'(p), d, 254);
    end
    settle("neighbors at 254");
    check_table("neighbors at 254");
    run_recompute(3, 250);
  endtask

  // Small moves are held back while the unit is busy and flushed once it is not
  task automatic run_hyst(input int unsigned threshold);
    int unsigned held         [$];
    int unsigned busy         [$];
    int          exact        [int unsigned];
    int unsigned flushed;
    int unsigned sends_before;
    hyst <= 8'(threshold);
    model.hyst = threshold;
    @(posedge clk);

    for (int round = 0; round < 4; round++) begin
      held.delete();
      busy.delete();

      // Split the destinations: a busy half and a held half
      for (int d = 0; d < NUM_NODES; d++) begin
        if (!is_node(d) || d == node) continue;
        if (rng.percent(50)) busy.push_back(d);
        else held.push_back(d);
      end

      // Keep the busy half dirty on every link
      hyst_watch = 1'b0;
      for (int i = 0; i < 20; i++) begin
        for (int p = 1; p < NUM_PORTS; p++) begin
          if (link_present[p]) begin
            int unsigned dst;
            dst = busy[rng.range(0, busy.size()-1)];
            neighbor_update(port_e'(p), dst, hop_count(node_step(node, port_e'(p)), node_t'(dst)
                            ) + rng.range(0, 60));
          end
        end
        @(posedge clk);
      end
      hyst_watch = 1'b1;

      // Move the held half by less than the threshold, and every fourth entry by exactly it
      exact.delete();
      for (int i = 0; i < held.size(); i++) begin
        int unsigned dst;
        int unsigned step;
        bit          raise;
        dst   = held[i];
        step  = threshold > 1 ? rng.range(1, threshold - 1) : 1;
        raise = 1'b0;
        if (threshold > 1 && i % 4 == 0) begin
          step = threshold;
          raise = 1'b1;
          exact[dst] = received[dst] + threshold;
        end
        for (int p = 1; p < NUM_PORTS; p++) begin
          if (link_present[p]) begin
            int unsigned now;
            now = neighbor[p][dst];
            neighbor_update(port_e'(p), dst, raise || rng.percent(50
                            ) || now < step ? now + step : now - step);
          end
        end
      end

      // Keep the busy half moving long enough to recompute the held half
      sends_before = sends;
      for (int i = 0; i < 400; i++) begin
        for (int p = 1; p < NUM_PORTS; p++) begin
          if (link_present[p] && send_queue[p].size() < 4) begin
            int unsigned dst;
            dst = busy[rng.range(0, busy.size()-1)];
            neighbor_update(port_e'(p), dst, hop_count(node_step(node, port_e'(p)), node_t'(dst)
                            ) + rng.range(0, 60));
          end
        end
        @(posedge clk);
      end
      repeat (10) @(posedge clk);
      hyst_watch = 1'b0;

      // An entry that moved by exactly the threshold goes out without waiting for the flush
      foreach (exact[dst]) begin
        if (received[dst] != exact[dst]) begin
          report_error($sformatf(
                       "entry %s moved by the threshold to %0d but was not sent while busy",
                       node_name(
                           node_t'(dst)
                       ),
                       exact[dst]
                       ));
        end
      end
      $display("[%0d] round %0d: %0d sends while busy, %0d of them checked against the threshold",
               cycle, round, sends - sends_before, hyst_checked);

      // The held entries must now be flushed to their exact values
      sends_before = sends;
      settle($sformatf("flush round %0d", round));
      flushed = sends - sends_before;
      $display("[%0d] round %0d: %0d entries sent after the updates stopped", cycle, round,
               flushed);
      check_table($sformatf("threshold %0d round %0d", threshold, round));
    end
    if (hyst_checked == 0) report_error("no send was checked against the threshold");
  endtask

  // Every link bring-up resends the whole table
  task automatic run_resend();
    for (int p = 1; p < NUM_PORTS; p++) begin
      int unsigned waited;
      if (!link_present[p]) continue;
      link_up[p] <= 1'b0;
      repeat (5) @(posedge clk);

      // Change the neighbor while its link is down; the copy keeps its old values
      for (int i = 0; i < 40; i++) begin
        int unsigned dst;
        dst = random_node();
        neighbor[p][dst] = hop_count(node_step(node, port_e'(p)), node_t'(dst)) + rng.range(0, 9);
      end
      for (int i = 0; i < 30; i++) random_update(9);
      repeat (20) @(posedge clk);
      clear_resend();
      link_up[p] <= 1'b1;
      waited = 0;
      while (resend_count < mesh_nodes() && waited < RESEND_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (resend_count < mesh_nodes()) begin
        report_error($sformatf(
                     "bring-up of %s resent %0d of %0d entries",
                     port_name(
                         port_e'(p)
                     ),
                     resend_count,
                     mesh_nodes()
                     ));
      end else begin
        $display("[%0d] bring-up of %s resent the whole table within %0d cycles", cycle, port_name(
                 port_e'(p)), waited);
      end
      settle($sformatf("bring-up of %s", port_name(port_e'(p))));
      check_table($sformatf("after bring-up of %s", port_name(port_e'(p))));
    end
  endtask

  // Rank for random lookups, with ties and sleeping neighbors
  task automatic run_rank();
    for (int round = 0; round < 12; round++) begin
      for (int i = 0; i < 200; i++) random_update(round < 6 ? 2 : 20);
      asleep <= '0;
      model.asleep = '0;
      settle($sformatf("rank round %0d", round));
      check_table($sformatf("rank round %0d", round));
      check_ranks(100, $sformatf("rank round %0d, all awake", round));
      for (int s = 0; s < 4; s++) begin
        port_mask_t mask;
        mask = port_mask_t'(rng.next()) & link_present;
        @(negedge clk);
        asleep = mask;
        model.asleep = mask;
        @(posedge clk);
        #1;
        if (asleep_seen !== (mask & ~port_mask_t'(1 << PORT_LOCAL))) begin
          report_error($sformatf("sleep flags %b one cycle after %b", asleep_seen, mask));
        end
        repeat (3) @(posedge clk);
        check_ranks(50, $sformatf("rank round %0d, asleep %b", round, mask));
      end
    end
    @(negedge clk);
    asleep = '0;
    model.asleep = '0;
  endtask

  // Reset in the middle of updates, then check the first cycle and the bring-up
  task automatic run_reset_mid();
    int unsigned sends_at_reset;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < int'(rng.range(50, 400)); i++) begin
        random_update(30);
        routed <= ROUTED_W'(rng.range(0, 7));
        if (rng.percent(50)) @(posedge clk);
      end
      $display("[%0d] reset with %0d neighbor entries queued", cycle, send_queue[1].size());
      @(negedge clk);
      rst_n   = 1'b0;
      link_up = '0;
      routed  = '0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      sends_at_reset = sends;
      model.reset();
      for (int p = 0; p < NUM_PORTS; p++) send_queue[p].delete();

      // First cycle after reset: the copies hold hop counts
      for (int k = 0; k < int'(LOOKUPS); k++) lookup_dst[k] = node_t'(random_node());
      #1;
      for (int k = 0; k < int'(LOOKUPS); k++) begin
        if (rank[k] !== model.rank(lookup_dst[k])) begin
          report_error($sformatf(
                       "first cycle after reset: rank of %s is %b, expected %b",
                       node_name(
                           lookup_dst[k]
                       ),
                       rank[k],
                       model.rank(
                           lookup_dst[k]
                       )
                       ));
        end
      end
      check_ranks(20, "before bring-up after reset");
      foreach (received[d]) received[d] = -1;
      check_quiet_after_reset($sformatf("reset %0d", round), sends_at_reset);
      clear_resend();
      link_up <= link_present;
      settle($sformatf("bring-up after reset %0d", round));
      if (resend_count != mesh_nodes()) begin
        report_error($sformatf(
                     "bring-up after reset sent %0d of %0d entries", resend_count, mesh_nodes()));
      end
      check_table($sformatf("after reset %0d", round));
    end
  endtask

  // An idle unit sends nothing and says so
  task automatic run_idle();
    int unsigned sends_before;
    int unsigned busy_cycles;
    if (idle_low_seen == 0) report_error("idle_o never fell during bring-up");
    sends_before = sends;
    busy_cycles  = 0;
    for (int i = 0; i < 3000; i++) begin
      @(posedge clk);
      if (!idle) busy_cycles++;
    end
    $display("[%0d] idle window: %0d sends, %0d cycles not idle", cycle, sends - sends_before,
             busy_cycles);
    if (sends != sends_before) report_error("idle unit sent cost entries");
    if (busy_cycles != 0) report_error("idle_o low in an idle unit");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cost";
    seed          = plusarg_uint("seed", 1);
    mode          = route_mode_e'(plusarg_uint("mode", MODE_BALANCED));
    node          = node_t'(plusarg_uint("node", 6'b01_10_01));
    max_cycles    = plusarg_uint("max_cycles", 400000);
    rng           = new(seed);
    model         = new(node, mode, MESH_X, MESH_Y, MESH_Z);
    cycle         = 0;
    errors        = 0;
    sends         = 0;
    hyst_watch    = 1'b0;
    hyst_checked  = 0;
    idle_low_seen = 0;
    reset_cycles  = 0;
    foreach (received[d]) received[d] = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      link_present[p] = p != PORT_LOCAL && has_neighbor(node, port_e'(p), MESH_X, MESH_Y, MESH_Z);
    end
    decay_shift = 4'd4;
    clamp       = 8'd16;
    hyst        = 8'd1;
    routed      = '0;
    asleep      = '0;
    link_up     = '0;
    lookup_dst  = '0;
    rst_n       = 1'b0;
    $display("[0] %s: node %s mode %s seed %0d, links %b", test_name, node_name(node), mode_name(
             mode), seed, link_present);
    start_up();

    case (test_name)
      "cost_saturate": run_saturate();
      "cost_decay": run_decay();
      "cost_hyst_1", "cost_hyst_4", "cost_hyst_16": run_hyst(plusarg_uint("hyst", 1));
      "cost_resend": run_resend();
      "cost_rank", "cost_rank_edge": run_rank();
      "cost_reset_mid": run_reset_mid();
      "cost_idle": run_idle();
      default: run_recompute(plusarg_uint("rounds", 12), plusarg_uint("spread", 12));
    endcase
    finish(1'b1, "");
  end

endmodule
