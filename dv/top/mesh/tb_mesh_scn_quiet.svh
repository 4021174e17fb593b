// Mesh scenarios: recovery beside Off routers and ports at the reset pins

  // STATUS of a tier out of recovery, not held and with nothing in flight: IDLE alone
  localparam logic [31:0] STATUS_QUIET = bn_csr_map_pkg::STATUS_IDLE_MASK;

  // Every router of the stack is Off, as the power controller ports show it
  function automatic bit quiet_all_off();
    return &pctl_off_req && &pctl_off_ack;
  endfunction

  // PWR_STATE with every router of a tier Off
  function automatic logic [31:0] quiet_pwr_all_off();
    logic [31:0] value;
    value = '0;
    for (int t = 0; t < int'(T); t++) value[2*t+:2] = 2'(PWR_OFF);
    return value;
  endfunction

  // Wait until every router is Off, then confirm it in every tier's PWR_STATE
  task automatic quiet_wait_all_off(string when);
    int unsigned waited;
    waited = 0;
    while (!quiet_all_off() && waited < pwr_off_wait()) begin
      wait_cycles(1);
      waited++;
    end
    $display("%0t cycle %0d: %0d cycles waited for every router to be Off %s", $time, cycle, waited,
             when);
    if (!quiet_all_off())
      fail($sformatf("not every router Off %0d cycles %s (off_req %h, off_ack %h)", waited, when,
                     pctl_off_req, pctl_off_ack));
    wait_cycles(2);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      logic [31:0] state;
      apb_read_ok(z, bn_csr_map_pkg::REG_PWR_STATE, state);
      check(state == quiet_pwr_all_off(), $sformatf(
            "tier %0d PWR_STATE %08h, every router Off (%08h) %s", z, state, quiet_pwr_all_off(),
            when));
    end
  endtask

  // Read STATUS of every tier once. A tier in reset answers PSLVERR and counts as recovering.
  task automatic quiet_status_all(output logic [31:0] status[MESH_Z], output bit recovering,
                                  output string text);
    recovering = 1'b0;
    text = "";
    for (int z = 0; z < int'(MESH_Z); z++) begin
      bit err;
      apb_read(z, bn_csr_map_pkg::REG_STATUS, status[z], err);
      if (err) status[z] = 32'hffff_ffff;
      if (err || (status[z] & bn_csr_map_pkg::STATUS_RECOVER_MASK) != 0) recovering = 1'b1;
      text = {text, err ? " PSLVERR" : $sformatf(" %02h", status[z])};
    end
  endtask

  // Poll until no tier is in recovery, and fail the check when that takes more than limit cycles
  task automatic quiet_wait_recovered(int unsigned limit, string when);
    logic [31:0] status[MESH_Z];
    bit recovering;
    string text;
    longint unsigned from;
    from = cycle;
    do begin
      quiet_status_all(status, recovering, text);
    end while (recovering && cycle - from < 64'(limit));
    $display("%0t cycle %0d: STATUS per tier%s, %0d cycles %s", $time, cycle, text, cycle - from,
             when);
    check(!recovering, $sformatf("every tier left recovery within %0d cycles %s (STATUS%s)", limit,
                                 when, text));
  endtask

  // Poll until every tier reads STATUS with IDLE alone
  task automatic quiet_wait_idle(int unsigned limit, string when);
    logic [31:0] status[MESH_Z];
    bit recovering;
    bit quiet;
    string text;
    longint unsigned from;
    from = cycle;
    do begin
      quiet_status_all(status, recovering, text);
      quiet = 1'b1;
      for (int z = 0; z < int'(MESH_Z); z++) if (status[z] != STATUS_QUIET) quiet = 1'b0;
    end while (!quiet && cycle - from < 64'(limit));
    check(quiet, $sformatf("STATUS %02h (IDLE) in every tier within %0d cycles %s (STATUS%s)",
                           STATUS_QUIET, limit, when, text));
  endtask

  // Issue one request and wait a bounded time for its answer
  task automatic quiet_txn(int unsigned node, bn_axi_txn t, int unsigned limit, string what);
    int unsigned waited;
    directed_q[node].push_back(t);
    waited = 0;
    while (t.t_end == 0 && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    check(t.t_end != 0, $sformatf("%s answered within %0d cycles", what, limit));
    if (t.t_end != 0)
      check(t.resp[0] == RESP_OKAY, $sformatf("%s answered %0d, OKAY expected", what, t.resp[0]));
  endtask

  // Write a line across the stack and read it back
  task automatic quiet_write_read(int unsigned src, int unsigned dst, addr_t offset, string when);
    bn_axi_txn write;
    bn_axi_txn read;
    int unsigned limit;
    limit = plusarg_uint("txn_limit", 3000);
    write = make_write(node_addr(node_id(dst), offset), 6, 3);
    quiet_txn(node_id(src), write, limit, $sformatf("write from node %0d to node %0d %s", src, dst,
                                                    when));
    read = make_read(node_addr(node_id(dst), offset), 7, 3);
    quiet_txn(node_id(src), read, limit, $sformatf("read from node %0d to node %0d %s", src, dst,
                                                   when));
    if (read.t_end != 0)
      check(same_data(read, write), $sformatf("read from node %0d returns the written line %s", src,
                                              when));
  endtask

  // A tier reset beside Off routers, then a power-on reset of the next tier, whose routers then
  // stay awake at the reset OFF_THRESHOLD beside the Off routers of the tiers above and below
  task automatic run_off_link_recovery();
    int unsigned limit;
    limit = plusarg_uint("recover_limit", 1000);
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();

    // Reset tier 0 with every router Off
    quiet_wait_all_off("after power-on");
    pulse_reset(MESH_Z'(1), 1'b0, 6);
    quiet_wait_recovered(limit, "after rst_n of tier 0");

    // Power-on reset of tier 1 with every router Off again
    quiet_wait_all_off("after the reset of tier 0");
    pulse_reset(MESH_Z'(2), 1'b1, 6);
    quiet_wait_recovered(limit, "after por_n of tier 1");
    quiet_wait_idle(limit, "after por_n of tier 1");

    // New traffic from the bottom tier to the top and from every initiator
    quiet_write_read(0, N - 1, 32'h0000_5000, "after por_n of tier 1");
    start_traffic(plusarg_uint("quota", 6), '1);
    wait_done();
    check(1'b1, "traffic completed after both resets");
  endtask

  // Tier resets placed at random points of one router's power-off sequence, a read after each
  // recovery, then power-off disabled everywhere and a mode change and a reset that must complete
  task automatic run_off_reset_mode();
    int unsigned limit;
    int unsigned rounds;
    int unsigned threshold;
    limit = plusarg_uint("recover_limit", 1000);
    rounds = plusarg_uint("rounds", 8);
    threshold = pwr_off_threshold();
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    quiet_wait_all_off("after power-on");

    for (int round = 0; round < int'(rounds); round++) begin
      int unsigned node;
      int unsigned tier;
      int unsigned delay;
      bn_axi_txn wake;
      bn_axi_txn read;

      // Wake one router with a read of its own slice and let it idle toward Off
      node = test_rng.range(0, N - 1);
      wake = make_read(node_addr(node_id(node), 32'h0000_7000), 2, 0);
      quiet_txn(node_id(node), wake, plusarg_uint("txn_limit", 3000), $sformatf(
                "round %0d: read of node %0d's own slice", round, node));

      // Reset this tier or a vertical neighbor between the drain and the power-off acknowledge
      tier = node / T;
      case (test_rng.range(0, 2))
        0: if (tier > 0) tier--;
        1: if (tier + 1 < MESH_Z) tier++;
        default: ;
      endcase
      delay = test_rng.range(threshold - threshold / 4, threshold + 40);
      wait_cycles(delay);
      $display("%0t cycle %0d: round %0d, rst_n of tier %0d %0d cycles after node %0d's read",
               $time, cycle, round, tier, delay, node);
      pulse_reset(MESH_Z'(1) << tier, 1'b0, test_rng.range(2, 8));
      quiet_wait_recovered(limit, $sformatf("after round %0d", round));

      // Read a random slice from a random initiator
      read = make_read(node_addr(node_id(test_rng.range(0, N - 1)), 32'h0000_7400), 3, 1);
      quiet_txn(node_id(test_rng.range(0, N - 1)), read, plusarg_uint("txn_limit", 3000),
                $sformatf("round %0d: read after recovery", round));
      wait_cycles(test_rng.range(0, threshold));
    end

    // Disable power-off, change the mode at quiescence, then reset a tier once more
    for (int z = 0; z < int'(MESH_Z); z++)
      apb_write_ok(z, bn_csr_map_pkg::REG_OFF_THRESHOLD, 32'h0);
    $display("%0t cycle %0d: OFF_THRESHOLD 0 in every tier", $time, cycle);
    wait_cycles(plusarg_uint("settle", 300));
    quiet_wait_idle(limit, "with power-off disabled");
    set_mode_all(bn_csr_map_pkg::ROUTE_XYZ, bn_csr_map_pkg::SEL_COST);
    pulse_reset(MESH_Z'(1) << test_rng.range(0, MESH_Z - 1), 1'b0, 6);
    quiet_wait_recovered(limit, "after the reset in XYZ mode");
    start_traffic(plusarg_uint("quota", 6), '1);
    wait_done();
    check(1'b1, "traffic completed in XYZ mode after the resets");
  endtask

  // Random traffic from random initiators into a mesh that powers routers off quickly, with idle
  // gaps that end with routers gated, draining or Off, then a mode change at quiescence
  task automatic run_off_home_traffic();
    int unsigned rounds;
    int unsigned quota;
    int unsigned gap_max;
    rounds = plusarg_uint("rounds", 10);
    quota = plusarg_uint("quota", 6);
    gap_max = plusarg_uint("gap_max", 2 * pwr_off_threshold());
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();
    quiet_wait_all_off("after power-on");

    for (int round = 0; round < int'(rounds); round++) begin
      logic [N-1:0] nodes;
      int unsigned gap;
      nodes = '0;
      while (nodes == '0) for (int n = 0; n < N; n++) nodes[n] = test_rng.percent(40);
      for (int n = 0; n < N; n++) begin
        gen_target[n] = '0;
        while (gen_target[n] == '0)
          for (int d = 0; d < N; d++) gen_target[n][node_id(d)] = test_rng.percent(30);
      end
      start_traffic(quota, nodes);
      wait_done();
      gap = test_rng.range(1, gap_max);
      $display("%0t cycle %0d: round %0d from%s done, idle %0d cycles", $time, cycle, round,
               pwr_node_list(nodes), gap);
      wait_cycles(gap);
    end

    // Change the mode, which needs ALL_HELD_IDLE, and run traffic in it
    set_mode_all(bn_csr_map_pkg::ROUTE_XYZ, bn_csr_map_pkg::SEL_COST);
    for (int n = 0; n < N; n++)
      gen_target[n] = tier_ids(0) | tier_ids(1) | tier_ids(2) | tier_ids(3);
    start_traffic(quota, '1);
    wait_done();
    check(1'b1, "traffic completed in XYZ mode after the power-off rounds");
  endtask

  // One reset pin of one tier falls at an offset after an edge of that tier's clock, and rises
  // after a pulse of whole cycles and a second offset. The ports are judged by the reset pin model.
  task automatic pin_pulse(int unsigned tier, bit use_por, int unsigned offset,
                           int unsigned length);
    int unsigned opens;
    int unsigned waited;
    @(posedge clk[tier]);
    #(offset);
    $display("%0t cycle %0d: %s of tier %0d falls %0d ps after its clock edge, %0d cycles", $time,
             cycle, use_por ? "por_n" : "rst_n", tier, offset, length);
    opens = pin_opens[tier];
    sb.reset_begin(tier * TIER_IDS, TIER_IDS);
    if (use_por) por_n[tier] = 1'b0;
    else rst_n[tier] = 1'b0;
    repeat (length) @(posedge clk[tier]);
    #(test_rng.range(1, PERIOD - 1));
    por_n[tier] = 1'b1;
    rst_n[tier] = 1'b1;
    sb.tier_released(tier * TIER_IDS);

    // End the event for the scoreboard once the reset has ended
    waited = 0;
    while (pin_opens[tier] == opens && waited < 200) begin
      @(posedge clk[tier]);
      waited++;
    end
    sb.reset_end();
  endtask

  // Both pins of each tier fall at offsets across a clock period while every initiator issues.
  // +trial_drain=0 keeps the traffic running from one trial into the next, +pin_por=0 or 1 pulses
  // rst_n or por_n alone, and +pin_offset fixes the offset of every fall.
  task automatic run_reset_pin_ports();
    int unsigned trials;
    int unsigned offsets[5];
    int unsigned pin_por;
    bit trial_drain;
    offsets = '{1, PERIOD / 4, PERIOD / 2, 3 * PERIOD / 4, PERIOD - 1};
    if ($test$plusargs("pin_offset")) offsets = '{5{plusarg_uint("pin_offset", 1)}};
    trials = plusarg_uint("trials", 20);
    trial_drain = plusarg_uint("trial_drain", 1) != 0;
    pin_por = plusarg_uint("pin_por", 2);
    pin_enable();
    wait_cycles(plusarg_uint("start_delay", 200));

    // Reset each trial in mid-traffic, and drain before the next unless told otherwise
    for (int k = 0; k < int'(trials); k++) begin
      int unsigned tier;
      bit use_por;
      tier = k % MESH_Z;
      use_por = pin_por < 2 ? pin_por != 0 : ((k / MESH_Z) + k) % 2 == 1;
      start_traffic(plusarg_uint("quota", 6), '1);
      wait_cycles(test_rng.range(20, 60));
      pin_pulse(tier, use_por, offsets[(k/MESH_Z)%5], test_rng.range(1, 6));
      quiet_wait_recovered(plusarg_uint("recover_limit", 2000), $sformatf("after trial %0d", k));
      if (trial_drain) wait_done();
    end
    wait_done();

    $display("reset pins: %0d trials", trials);
    check(pin_offered_close != 0, "some request was valid at a closing edge");
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_quiet_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "off_link_recovery": run_off_link_recovery();
      "off_reset_mode": run_off_reset_mode();
      "off_home_traffic": run_off_home_traffic();
      "reset_pin_ports": run_reset_pin_ports();
      default: found = 1'b0;
    endcase
  endtask
