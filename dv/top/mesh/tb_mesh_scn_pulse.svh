// Mesh scenarios: repeated resets of one tier

  // The reset pin model judges the ports at every fall and release
  bit pulse_streaming;
  int unsigned pulse_falls[MESH_Z];
  time pulse_last_release[MESH_Z];

  initial pulse_streaming = 1'b0;

  // Keep every selected initiator's directed queue one read ahead, so that it holds max_reads
  // reads of len + 1 beats open to slices of the target tier
  task automatic pulse_stream(logic [N-1:0] from, int unsigned to_tier, int unsigned len);
    while (pulse_streaming) begin
      @(posedge clk[0]);
      for (int n = 0; n < N; n++) begin
        int unsigned dst;
        if (!from[n] || directed_q[node_id(n)].size() != 0) continue;
        dst = node_id(to_tier * T + test_rng.range(0, T - 1));
        directed_q[node_id(n)].push_back(make_read(
            node_addr(dst, addr_t'(test_rng.range(0, 63)) * 256), test_rng.range(0, 3), len));
      end
    end
  endtask

  // Queue one request at every initiator of the tier, so that each presents one in its first
  // open cycle whatever the random traffic has left
  task automatic pulse_first_access(int unsigned tier);
    for (int n = tier * T; n < (tier + 1) * T; n++) begin
      int unsigned dst;
      addr_t offset;
      dst = node_id(test_rng.range(0, N - 1));
      offset = addr_t'(test_rng.range(0, 63)) * 64;
      if (test_rng.range(0, 1) == 0)
        directed_q[node_id(n)].push_back(make_write(node_addr(dst, offset), test_rng.range(0, 3),
                                                    test_rng.range(0, 1)));
      else
        directed_q[node_id(n)].push_back(make_read(node_addr(dst, offset), test_rng.range(0, 3),
                                                   test_rng.range(0, 1)));
    end
  endtask

  // Register port transfers across each pulse with +apb_sweep=1. The fall is placed mid-cycle
  // after edge zero of the reset tier, so that both pin models take it at edge zero + 1. A stream
  // of transfers runs from edge zero or zero + 1, by the parity of the pulse, through the reset,
  // skipping one cycle so that one transfer lands in the first open cycle. That transfer reads a
  // register with a reset value or writes COST_CFG, in turn over the pulses. A transfer started
  // one step after edge k has its access phase in the cycle that ends at edge k + 2.
  localparam int unsigned PULSE_APB_OFFSETS = 26;
  localparam int unsigned PULSE_APB_AFTER = 3;
  localparam int unsigned PULSE_APB_LIMIT = 400;

  bit pulse_apb;
  bit pulse_apb_go[MESH_Z];
  bit pulse_apb_zero_set[MESH_Z];
  longint pulse_apb_zero[MESH_Z];
  int unsigned pulse_apb_from[MESH_Z];
  int unsigned pulse_apb_streams[MESH_Z];
  int unsigned pulse_apb_first[MESH_Z];
  int unsigned pulse_apb_closed_at[PULSE_APB_OFFSETS];
  int unsigned pulse_apb_open_at[PULSE_APB_OFFSETS];

  initial pulse_apb = 1'b0;

  for (genvar z = 0; z < MESH_Z; z++) begin : g_pulse_apb
    initial begin
      pulse_apb_go[z] = 1'b0;
      pulse_apb_streams[z] = 0;
      pulse_apb_first[z] = 0;
      forever begin
        int unsigned op;
        int unsigned after;
        int unsigned waited;
        bit first_done;
        wait (pulse_apb_go[z]);
        @(posedge clk[z]);
        #1;
        pulse_apb_zero[z] = pin_edge_now[z] + 2;
        pulse_apb_zero_set[z] = 1'b1;
        op = 0;
        after = 0;
        waited = 0;
        first_done = 1'b0;
        while (pin_edge_now[z] + 2 < pulse_apb_zero[z] + longint'(pulse_apb_from[z])) begin
          @(posedge clk[z]);
          #1;
        end

        // Transfers until a few after the first open cycle and past the swept offsets
        while (waited < PULSE_APB_LIMIT &&
               !(first_done && after >= PULSE_APB_AFTER &&
                 pin_edge_now[z] + 2 >= pulse_apb_zero[z] + longint'(PULSE_APB_OFFSETS))) begin
          longint access;
          longint due;
          bit reset_taken;
          bit write;
          logic [11:0] addr;
          logic [31:0] wdata;
          logic [31:0] rdata;
          bit err;
          access = pin_edge_now[z] + 2;
          reset_taken = pin_fall_edge[z] > pulse_apb_zero[z];
          due = reset_taken ? pin_open_due[z] : PIN_NEVER;
          waited++;

          // Skip a cycle so that the next transfer lands in the first open cycle
          if (due != PIN_NEVER && access == due) begin
            @(posedge clk[z]);
            #1;
            continue;
          end

          // Pick the transfer. The first open cycle reads HOLD or COST_CFG, and the transfers
          // after it read both and release the injection hold.
          write = 1'b0;
          wdata = '0;
          if (due != PIN_NEVER && access == due + 1) begin
            case (pulse_apb_streams[z] % 7)
              0: addr = bn_csr_map_pkg::REG_HOLD;
              1: addr = bn_csr_map_pkg::REG_COST_CFG;
              2: addr = bn_csr_map_pkg::REG_STALE_COUNT;
              3: addr = bn_csr_map_pkg::REG_ROUTED_FLITS;
              4: addr = bn_csr_map_pkg::REG_SLEEP_CYCLES + 12'(4 * (T - 1));
              5: addr = bn_csr_map_pkg::REG_PWR_STATE;
              default: begin
                write = 1'b1;
                addr  = bn_csr_map_pkg::REG_COST_CFG;
                wdata = pin_apb_cost[z] == bn_csr_map_pkg::COST_CFG_RESET ? 32'h0002_1004 :
                    bn_csr_map_pkg::COST_CFG_RESET;
              end
            endcase
          end else if (due != PIN_NEVER && access > due + 1) begin
            case (after)
              0: addr = bn_csr_map_pkg::REG_COST_CFG;
              1: addr = bn_csr_map_pkg::REG_HOLD;
              2: begin
                write = 1'b1;
                addr  = bn_csr_map_pkg::REG_HOLD;
              end
              default: addr = after % 2 == 0 ? bn_csr_map_pkg::REG_ID : bn_csr_map_pkg::REG_HOLD;
            endcase
            after++;
          end else begin
            case (op % 5)
              0: addr = bn_csr_map_pkg::REG_HOLD;
              1: begin
                write = 1'b1;
                addr  = bn_csr_map_pkg::REG_COST_CFG;
                wdata = pin_apb_cost[z] == bn_csr_map_pkg::COST_CFG_RESET ? 32'h0002_1004 :
                    bn_csr_map_pkg::COST_CFG_RESET;
              end
              2: addr = bn_csr_map_pkg::REG_COST_CFG;
              3: begin
                write = 1'b1;
                addr  = bn_csr_map_pkg::REG_HOLD;
                wdata = 32'h1;
              end
              default: addr = bn_csr_map_pkg::REG_ID;
            endcase
            op++;
          end
          g_apb[z].u_drv.transfer(write, addr, wdata, write ? 4'hF : 4'h0, rdata, err);

          // Count the judged transfers by their edge after the fall
          if (pin_apb_last_edge[z] == access && pin_apb_last_verdict[z] != PIN_APB_UNJUDGED) begin
            int offset;
            offset = int'(access - pulse_apb_zero[z]);
            if (offset < int'(PULSE_APB_OFFSETS)) begin
              if (pin_apb_last_verdict[z] == PIN_APB_CLOSED) pulse_apb_closed_at[offset]++;
              else pulse_apb_open_at[offset]++;
            end
            if (pin_apb_last_verdict[z] == PIN_APB_FIRST) begin
              pulse_apb_first[z]++;
              first_done = 1'b1;
            end
          end
          if (due != PIN_NEVER && access >= due + 1) first_done = 1'b1;
        end
        pulse_apb_streams[z]++;
        pulse_apb_go[z] = 1'b0;
      end
    end
  end

  // Start the register stream of the next pulse and wait for the edge to fall after
  task automatic pulse_apb_start(int unsigned tier);
    while (pulse_apb_go[tier]) @(posedge clk[0]);
    pulse_apb_from[tier] = pulse_falls[tier] % 2;
    pulse_apb_zero_set[tier] = 1'b0;
    pulse_apb_go[tier] = 1'b1;
    wait (pulse_apb_zero_set[tier]);
    do begin
      @(posedge clk[tier]);
      #1;
    end while (pin_edge_now[tier] < pulse_apb_zero[tier]);
    #(test_rng.range(PERIOD / 8, PERIOD - PERIOD / 8) - 1);
  endtask

  // Judge the coverage of the register streams
  task automatic pulse_apb_judge(int unsigned tier);
    string closed_text;
    string open_text;
    int unsigned missing;
    if (!pulse_apb) return;
    while (pulse_apb_go[tier]) @(posedge clk[0]);
    closed_text = "";
    open_text = "";
    missing = 0;
    for (int d = 0; d < PULSE_APB_OFFSETS; d++) begin
      closed_text = {closed_text, $sformatf(" %0d", pulse_apb_closed_at[d])};
      open_text = {open_text, $sformatf(" %0d", pulse_apb_open_at[d])};
      if (pulse_apb_closed_at[d] + pulse_apb_open_at[d] == 0) missing++;
    end
    $display("reset pulses: APB transfers judged closed at edges 0 to %0d after the fall:%s",
             PULSE_APB_OFFSETS - 1, closed_text);
    $display("reset pulses: APB transfers judged open at edges 0 to %0d after the fall:%s",
             PULSE_APB_OFFSETS - 1, open_text);
    $display("reset pulses: %0d register streams, %0d with a transfer in the first open cycle",
             pulse_apb_streams[tier], pulse_apb_first[tier]);
    check(missing == 0, $sformatf(
          "an APB transfer judged at every edge 0 to %0d after the fall (%0d edges without)",
          PULSE_APB_OFFSETS - 1, missing));
    check(pulse_apb_streams[tier] != 0 && pulse_apb_first[tier] == pulse_apb_streams[tier],
          $sformatf("an APB transfer judged in the first open cycle of every reset (%0d of %0d)",
                    pulse_apb_first[tier], pulse_apb_streams[tier]));
  endtask

  // Pulse a tier pin once and wait until the next fall is due. A reset
  // whose ports never opened ends for the scoreboard at the next fall.
  bit pulse_pending;
  int unsigned pulse_opens;

  task automatic pulse_once(int unsigned tier, bit use_por, int unsigned length,
                            int unsigned every);
    int unsigned resets;
    bit access_due;
    if (pulse_apb) pulse_apb_start(tier);
    else #(test_rng.range(1, PERIOD - 1));
    sb.reset_begin(tier * TIER_IDS, TIER_IDS);
    if (pulse_pending) sb.reset_end();
    pulse_pending = 1'b0;
    pulse_falls[tier]++;
    resets = pin_dev_resets[tier];
    if (use_por) por_n[tier] = 1'b0;
    else rst_n[tier] = 1'b0;
    $display("%0t cycle %0d: %s of tier %0d asserted for %0d cycles, next in %0d, %0d open",
             $time, cycle, use_por ? "por_n" : "rst_n", tier, length, every, sb.open_count());
    wait_cycles(length);

    // Release, and end the event once the ports open
    #(test_rng.range(1, PERIOD - 1));
    por_n[tier] = 1'b1;
    rst_n[tier] = 1'b1;
    pulse_last_release[tier] = $time;
    sb.tier_released(tier * TIER_IDS);
    access_due = plusarg_uint("first_access", 1) != 0;
    pulse_pending = 1'b1;
    pulse_opens = pin_opens[tier];
    for (int c = int'(length); c < int'(every); c++) begin
      // Queue the first-cycle requests once the initiators are out of their own reset. A
      // request queued before their synchronizer takes the reset would be lost in it.
      if (access_due && pin_dev_resets[tier] != resets && pin_dev_running[tier]) begin
        pulse_first_access(tier);
        access_due = 1'b0;
      end
      @(posedge clk[0]);
      if (pulse_pending && pin_opens[tier] != pulse_opens) begin
        sb.reset_end();
        pulse_pending = 1'b0;
      end
    end
  endtask

  // Judge the requests taken in each first open cycle. No request of these runs draws an
  // error, so every one answered must be OKAY, and one not answered must have been dropped
  // by a later reset of its own tier.
  task automatic pulse_judge(int unsigned tier);
    int unsigned taken;
    int unsigned okay;
    int unsigned dropped;
    int unsigned bad;
    int unsigned last_okay;
    taken = 0;
    okay = 0;
    dropped = 0;
    bad = 0;
    last_okay = 0;
    foreach (sb.accepted[i]) begin
      bn_ref_rec r;
      int unsigned n;
      bit good;
      r = sb.accepted[i];
      n = port_of(r.txn.node);
      if (n >= N || !pin_first_cycle[n].exists(r.txn.t_start)) continue;
      taken++;
      if (r.completed) begin
        good = 1'b1;
        foreach (r.txn.resp[b]) if (r.txn.resp[b] != RESP_OKAY) good = 1'b0;
        if (good) begin
          okay++;
          if (r.txn.t_start >= pulse_last_release[tier]) last_okay++;
          continue;
        end
        bad++;
        $display("first cycle after a reset: %s taken at cycle %0d, answered %p, expected OKAY",
                 r.txn.describe(), sb.cycle_of(r.txn.t_start), r.txn.resp);
      end else if (r.dropped) begin
        dropped++;
      end else begin
        bad++;
        $display("first cycle after a reset: %s taken at cycle %0d, never answered", r.txn.describe(),
                 sb.cycle_of(r.txn.t_start));
      end
    end

    $display(
        "reset pulses: tier %0d fell %0d times, its reset ended %0d times, %0d of them with a request taken in the first cycle",
        tier, pulse_falls[tier], pin_opens[tier], pin_opens_taken[tier]);
    $display(
        "reset pulses: %0d requests taken in a first cycle after a reset, %0d OKAY (%0d after the last reset), %0d dropped by a later reset, %0d wrong",
        taken, okay, last_okay, dropped, bad);
    if (plusarg_uint("first_access", 1) != 0)
      check(pin_opens_taken[tier] == pin_opens[tier], $sformatf(
            "a request taken in the first cycle after every reset of tier %0d (%0d of %0d)", tier,
            pin_opens_taken[tier], pin_opens[tier]));
    check(taken != 0 && last_okay != 0, $sformatf(
          "requests taken in first open cycles, one after the last reset answered OKAY (%0d, %0d)",
          taken, last_okay));
    check(bad == 0, $sformatf(
          "every request taken in a first open cycle answered OKAY or dropped by its tier's next reset (%0d not)",
          bad));
  endtask

  // Pulse one tier's rst_n or por_n again and again in traffic. A pair places a second pulse
  // inside the first one's reset sequence, at a fall-to-fall distance swept over the rounds.
  task automatic run_reset_pulses();
    int unsigned tier;
    int unsigned pulses;
    int unsigned quota;
    int unsigned pair_from;
    int unsigned pair_to;
    bit use_por;
    bit pairs;
    logic [N-1:0] nodes;
    tier = plusarg_uint("reset_tier", 0);
    use_por = plusarg_uint("use_por", 0) != 0;
    pulses = plusarg_uint("pulses", 10);
    quota = plusarg_uint("quota", 4);
    pairs = plusarg_uint("pair_from", 0) != 0;
    pair_from = plusarg_uint("pair_from", 0);
    pair_to = plusarg_uint("pair_to", pair_from);
    if (pairs) pulses = pair_to - pair_from + 1;
    nodes = '0;
    if (plusarg_uint("random_traffic", 1) != 0) begin
      int unsigned tiers;
      logic [NUM_NODES-1:0] targets;

      // Keep the random traffic among the tiers in traffic_tiers
      tiers = plusarg_uint("traffic_tiers", (1 << MESH_Z) - 1);
      targets = '0;
      for (int z = 0; z < int'(MESH_Z); z++) begin
        if (!tiers[z]) continue;
        nodes |= tier_nodes(z);
        targets |= tier_ids(z);
      end
      for (int n = 0; n < N; n++) gen_target[n] = targets;
    end
    pulse_pending = 1'b0;
    sb.keep_accepted = 1'b1;
    pin_enable();
    wait_cycles(plusarg_uint("start_delay", 200));

    // Give the register model its starting values with judged writes
    pulse_apb = plusarg_uint("apb_sweep", 0) != 0 && !pairs;
    if (pulse_apb) begin
      apb_write_ok(tier, bn_csr_map_pkg::REG_HOLD, 32'h0);
      apb_write_ok(tier, bn_csr_map_pkg::REG_COST_CFG, bn_csr_map_pkg::COST_CFG_RESET);
    end

    // Start the traffic
    start_traffic(quota, nodes);
    if (plusarg_uint("stream", 0) != 0) begin
      int unsigned from_tier;
      int unsigned to_tier;
      int unsigned len;
      from_tier = plusarg_uint("stream_from", 0);
      to_tier = plusarg_uint("stream_to", 1);
      len = plusarg_uint("stream_len", 7);
      pulse_streaming = 1'b1;
      fork
        pulse_stream(tier_nodes(from_tier), to_tier, len);
      join_none
      $display("%0t cycle %0d: tier %0d initiators keep %0d reads of %0d beats open to tier %0d",
               $time, cycle, from_tier, plusarg_uint("max_reads", 8), len + 1, to_tier);
    end
    wait_cycles(plusarg_uint("reset_at", 300));

    // Pulse, topping up the traffic before each
    for (int k = 0; k < int'(pulses); k++) begin
      int unsigned length;
      int unsigned every;
      length = test_rng.range(plusarg_uint("len_min", 2), plusarg_uint("len_max", 6));
      every = test_rng.range(plusarg_uint("every_min", 20), plusarg_uint("every_max", 50));
      start_traffic(quota, nodes);
      if (pairs) begin
        int unsigned lead;
        lead = pair_from + k;
        if (length >= lead) length = lead - 1;
        pulse_once(tier, use_por, length, lead);
        length = test_rng.range(plusarg_uint("len_min", 2), plusarg_uint("len_max", 6));
      end
      if (every <= length) every = length + 1;
      pulse_once(tier, use_por, length, every);
    end

    // Stop and drain
    pulse_streaming = 1'b0;
    if (pulse_pending) begin
      while (pin_opens[tier] == pulse_opens) @(posedge clk[0]);
      sb.reset_end();
      pulse_pending = 1'b0;
    end
    $display("%0t cycle %0d: last reset of tier %0d done, draining %0d transactions", $time, cycle,
             tier, sb.open_count());
    wait_done();
    wait_cycles(50);
    pulse_judge(tier);
    pulse_apb_judge(tier);
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_pulse_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_pulses": run_reset_pulses();
      default: found = 1'b0;
    endcase
  endtask
