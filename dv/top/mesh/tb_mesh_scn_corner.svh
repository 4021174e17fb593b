// Mesh scenarios: corner cases across nodes

  // First AWVALID cycle of each new write request at the initiator ports
  time corner_aw_valid_at[N];

  for (genvar n = 0; n < N; n++) begin : g_corner_watch
    logic aw_pending;

    always @(posedge clk[n/T]) begin
      aw_pending <= s_awvalid[n] && !s_awready[n];
      if (s_awvalid[n] && !aw_pending) corner_aw_valid_at[n] = $time;
    end
  end

  // Wake toward each node from its west neighbor on the tier's nets and from the tiers below and
  // above on the bond, with the first cycle it reads high once armed
  localparam int unsigned WAKE_FROM_WEST = 0;
  localparam int unsigned WAKE_FROM_BELOW = 1;
  localparam int unsigned WAKE_FROM_ABOVE = 2;
  localparam int unsigned BOND_SYNC_CYCLES = 2;
  logic [N-1:0][2:0] corner_wake_in;
  bit corner_wake_armed[N];
  int unsigned corner_wake_from[N];
  time corner_wake_at[N];

  for (genvar n = 0; n < N; n++) begin : g_wake_in
    localparam int unsigned Z = n / T;
    localparam int unsigned TILE = n % T;

    if (TILE % MESH_X > 0) begin : g_west
      assign corner_wake_in[n][WAKE_FROM_WEST] = g_tier[Z].u_tier.east_fwd_out[TILE-1].wake;
    end else begin : g_west_edge
      assign corner_wake_in[n][WAKE_FROM_WEST] = 1'b0;
    end

    if (Z > 0) begin : g_below
      bond_fwd_t from_below;
      assign from_below = bond_fwd_t'(up_fwd_o[Z-1][TILE]);
      assign corner_wake_in[n][WAKE_FROM_BELOW] = from_below.wake;
    end else begin : g_below_edge
      assign corner_wake_in[n][WAKE_FROM_BELOW] = 1'b0;
    end

    if (Z + 1 < MESH_Z) begin : g_above
      bond_fwd_t from_above;
      assign from_above = bond_fwd_t'(down_fwd_o[Z+1][TILE]);
      assign corner_wake_in[n][WAKE_FROM_ABOVE] = from_above.wake;
    end else begin : g_above_edge
      assign corner_wake_in[n][WAKE_FROM_ABOVE] = 1'b0;
    end

    always @(posedge clk[Z]) begin
      if (corner_wake_armed[n] && corner_wake_at[n] == 0
          && corner_wake_in[n][corner_wake_from[n]] === 1'b1)
        corner_wake_at[n] = $time;
    end
  end

  // Wait delay cycles after the caller's warm write. When threshold is not 0, the source reads its
  // own slice while more than two gaps remain, so that its router does not start to drain beside
  // the committing router.
  task automatic commit_keep_awake(int unsigned source, int unsigned threshold, int delay);
    longint unsigned start;
    longint unsigned last_read;
    int unsigned gap;
    start = cycle;
    last_read = cycle;
    gap = threshold / 4;
    while (cycle < start + longint'(delay)) begin
      if (threshold != 0 && cycle + 2 * gap < start + longint'(delay) && cycle - last_read >= gap)
      begin
        bn_axi_txn local_read;
        local_read = make_read(node_addr(node_id(source), 32'h0000_5800), 4, 0);
        run_txn(node_id(source), local_read);
        last_read = cycle;
      end else begin
        @(posedge clk[0]);
      end
    end
  endtask

  // Sweep a write from a neighbor across the cycle in which a router commits to sleep. The
  // request reaches the committing router only through the link from its neighbor, so any wake
  // it causes is the neighbor's lookahead wake, not the router's own NI. The commit cycle moves
  // from trial to trial with the router's cost work, so each trial is judged on its own outcome.
  task automatic run_commit_neighbor();
    int unsigned node;
    int unsigned source;
    int unsigned span;
    int unsigned stayed;
    int unsigned committed_count;
    int unsigned raced;
    int mark_offset;
    int lag;
    int first;
    int awake;
    int worst_penalty;
    int closest;
    int sync;
    int nearest_abort;
    int unsigned late_wakes;
    bit to_off;
    bn_axi_txn warm;
    bn_axi_txn probe;
    time done_at;
    time pushed;
    string mark_name;
    addr_t addr;
    node = plusarg_uint("commit_node", T + 1) % N;
    source = plusarg_uint("commit_src", T) % N;
    span = plusarg_uint("span", 16);
    to_off = plusarg_uint("commit_off", 1) != 0;
    mark_name = to_off ? "pctl_off_req" : "Clock-gated";
    handshake_check = to_off;
    addr = node_addr(node_id(node), 32'h0000_5000);
    if (source + T == node) begin
      corner_wake_from[node] = WAKE_FROM_BELOW;
      sync = BOND_SYNC_CYCLES;
    end else if (source == node + T) begin
      corner_wake_from[node] = WAKE_FROM_ABOVE;
      sync = BOND_SYNC_CYCLES;
    end else if (source + 1 == node && node % MESH_X != 0) begin
      corner_wake_from[node] = WAKE_FROM_WEST;
      sync = 0;
    end else begin
      fail($sformatf("node %0d is not west of, below or above node %0d", node_id(source),
                     node_id(node)));
    end
    wait_cycles(plusarg_uint("start_delay", 200));
    pwr_set_thresholds();

    // Clamp the routed-flit count at 0, so that the source's own reads send no cost entry
    if (to_off) begin
      logic [31:0] cfg;
      cfg = bn_csr_map_pkg::COST_CFG_RESET & ~bn_csr_map_pkg::COST_CFG_CLAMP_MASK;
      for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_COST_CFG, cfg);
      $display("%0t cycle %0d: COST_CFG %08h in every tier", $time, cycle, cfg);
    end
    pwr_request_latency(source, node, 1'b1, 32'h0000_5100, plusarg_uint("trail", 12), awake);

    // Calibrate the commit cycle after one write from the neighbor
    pwr_commit_settle(to_off, "before the calibration");
    warm = make_write(addr, 1, 0);
    run_txn(node_id(source), warm);
    done_at = $time;
    if (to_off) commit_keep_awake(source, pwr_off_threshold(), int'(pwr_off_threshold()) - 50);
    for (int c = 0; c < int'(pwr_off_wait()) && pwr_commit_mark(node, to_off) <= done_at; c++)
      wait_cycles(1);
    if (pwr_commit_mark(node, to_off) <= done_at)
      fail($sformatf("node %0d never reached %s after the calibration write", node, mark_name));
    mark_offset = pwr_cycles(done_at, pwr_commit_mark(node, to_off));

    // Measure how long a queued write takes to reach AWVALID
    probe = make_write(addr, 1, 0);
    pushed = $time;
    run_txn(node_id(source), probe);
    lag = pwr_cycles(pushed, corner_aw_valid_at[source]);
    first = mark_offset - lag - int'(span) + 4;
    if (first < 0) first = 0;
    $display("commit method: node %0d writes the slice of node %0d, idles, and writes again.",
             node_id(source), node_id(node));
    $display("commit method: %s of node %0d after %0d cycles, AWVALID follows the queue by %0d,",
             mark_name, node_id(node), mark_offset, lag);
    $display("commit method: delays %0d to %0d are swept, one write and one read-back each,",
             first, first + int'(span) - 1);
    $display("commit method: and the write takes %0d cycles to the slice through awake routers",
             awake);

    // Each trial writes fresh data across the commit and reads it back
    stayed = 0;
    committed_count = 0;
    raced = 0;
    worst_penalty = 0;
    closest = 1 << 30;
    nearest_abort = -(1 << 30);
    late_wakes = 0;
    for (int delay = first; delay < first + int'(span); delay++) begin
      bn_axi_txn write;
      bn_axi_txn read;
      int request_at;
      int wake_seen;
      int mark_at;
      int latency;
      bit committed;
      time mark;
      pwr_commit_settle(to_off, $sformatf("before delay %0d", delay));
      warm = make_write(addr, 1, 0);
      run_txn(node_id(source), warm);
      done_at = $time;
      commit_keep_awake(source, to_off ? pwr_off_threshold() : 0, delay);
      write = make_write(addr, 2, 0);
      corner_wake_at[node] = 0;
      corner_wake_armed[node] = 1'b1;
      directed_q[node_id(source)].push_back(write);
      for (int c = 0; c < int'(pwr_off_wait()) && write.t_end == 0; c++) @(posedge clk[0]);
      if (write.t_end == 0) fail($sformatf("delay %0d: write from node %0d never answered", delay,
                                           node_id(source)));
      check(write.resp[0] == RESP_OKAY, $sformatf("delay %0d: write across the commit answered OKAY",
                                                  delay));
      request_at = pwr_cycles(done_at, corner_aw_valid_at[source]);
      latency = pwr_cycles(s_wlast_hs[source], m_aw_first[node]);
      mark = pwr_commit_mark(node, to_off);
      committed = mark > done_at && mark <= write.t_end;
      mark_at = committed ? pwr_cycles(done_at, mark) : 0;
      corner_wake_armed[node] = 1'b0;
      wake_seen = corner_wake_at[node] == 0 ? -1 : pwr_cycles(done_at, corner_wake_at[node]) + sync;
      read = make_read(addr, 3, 0);
      run_txn(node_id(source), read);
      check(read.resp[0] == RESP_OKAY && same_data(read, write), $sformatf(
            "delay %0d: read-back returns the write", delay));
      $display("commit delay %0d: AWVALID in cycle %0d, wake seen by node %0d in cycle %0d, %s, %0d cycles to the slice",
               delay, request_at, node_id(node), wake_seen, committed ? $sformatf(
               "%s in cycle %0d", mark_name, mark_at) : "stayed awake", latency);

      // A wake seen up to the cycle before pctl_off_req rises must have aborted the sequence
      if (to_off && committed && wake_seen >= 0 && wake_seen <= mark_at - 1) begin
        late_wakes++;
        check(1'b0, $sformatf(
              "delay %0d: wake seen in cycle %0d, yet pctl_off_req rose in cycle %0d (commit in %0d)",
              delay, wake_seen, mark_at, mark_at - 2));
      end
      if (to_off && !committed && wake_seen >= 0 && wake_seen - mark_offset > nearest_abort)
        nearest_abort = wake_seen - mark_offset;

      // A trial races when the write was already on its way as the router committed
      if (committed) begin
        committed_count++;
        if (request_at <= mark_at) begin
          raced++;
          if (mark_at - request_at < closest) closest = mark_at - request_at;
        end
      end else begin
        stayed++;
      end
      if (latency - awake > worst_penalty) worst_penalty = latency - awake;
      if (!to_off)
        check(latency - awake <= int'(WAKE_PENALTY_MAX), $sformatf(
              "delay %0d wake penalty %0d <= %0d", delay, latency - awake, WAKE_PENALTY_MAX));
    end
    $display("cover neighbor commit (%s): %0d trials stayed awake, %0d committed, %0d of them with the write already issued (closest %0d cycles ahead of %s), worst added latency %0d",
             to_off ? "off" : "gated", stayed, committed_count, raced, closest, mark_name,
             worst_penalty);
    if (to_off) begin
      $display("cover neighbor commit: latest aborting wake seen %0d cycles from the calibrated pctl_off_req, commit at -2",
               nearest_abort);
      check(nearest_abort >= -2, $sformatf(
            "some wake seen in the calibrated commit cycle or later aborted (latest %0d)",
            nearest_abort));
    end
    check(stayed != 0, "some trial's write kept the router awake");
    check(raced != 0, "some trial's write was in flight as the router committed");
    for (int n = 0; n < N; n++)
      check(pctl_errors[n] == 0, $sformatf("node %0d power controller saw no protocol error",
                                           node_id(n)));
    pwr_handshake_summary();
  endtask

  // Two same-ID 9-flit writes on their fixed path across x, y and z while every other initiator
  // loads the destination with reads and the source has all its read slots full with data held
  task automatic run_write_behind_mesh();
    int unsigned src;
    int unsigned dst;
    longint unsigned limit;
    int unsigned answered;
    int unsigned during;
    int unsigned reads_before;
    logic [N-1:0] readers;
    bn_axi_txn reads[$];
    bn_axi_txn first_write;
    bn_axi_txn second_write;
    bn_axi_txn check_read;
    bit arready_seen;
    bit rvalid_held;
    src   = node_id(0);
    dst   = node_id(N - 1);
    limit = plusarg_uint("write_limit", 6000);
    wait_cycles(plusarg_uint("start_delay", 200));

    // Load the destination from every other node, and the source from the destination
    readers = '0;
    for (int n = 1; n < int'(N); n++) begin
      readers[n] = 1'b1;
      gen_target[n] = '0;
      if (n == int'(N) - 1) gen_target[n][src] = 1'b1;
      else gen_target[n][dst] = 1'b1;
    end
    start_traffic(plusarg_uint("quota", 60), readers);
    wait_cycles(100);

    // Fill every read slot of the source with 8-beat reads whose data stays in the NI
    init_hold_r[src] = 1'b1;
    for (int k = 0; k < int'(READ_SLOTS); k++) begin
      bn_axi_txn t;
      t = make_read(node_addr(dst, addr_t'(32'h0000_4000 + k * 256)), k % 4, 7);
      reads.push_back(t);
      directed_q[src].push_back(t);
    end
    while (gen_reads_open[0] < READ_SLOTS) @(posedge clk[0]);

    // Wait for held read data at the port, so the reads have begun to come back
    rvalid_held = 1'b0;
    for (int c = 0; c < int'(plusarg_uint("fill_limit", 6000)) && !rvalid_held; c++) begin
      @(posedge clk[0]);
      rvalid_held = s_rvalid[0] && !s_rready[0];
    end
    $display("%0t cycle %0d: source has %0d reads open and read data held at its port", $time,
             cycle, gen_reads_open[0]);

    // Top up the load, so the writes meet it at full strength
    start_traffic(plusarg_uint("quota", 60), readers);
    wait_cycles(100);
    arready_seen = 1'b0;
    repeat (20) begin
      @(posedge clk[0]);
      if (s_arready[0]) arready_seen = 1'b1;
    end
    check(gen_reads_open[0] == READ_SLOTS && !arready_seen, $sformatf(
          "source holds %0d reads with s_arready low", gen_reads_open[0]));
    check(rvalid_held, "read data waits at the source port with RREADY low");

    // Two same-ID writes to one line while the loads run and the read data stays held
    reads_before = sb.reads_done;
    first_write  = make_write(node_addr(dst, 32'h0000_6000), 5, 7);
    second_write = make_write(node_addr(dst, 32'h0000_6000), 5, 7);
    directed_q[src].push_back(first_write);
    directed_q[src].push_back(second_write);
    for (longint unsigned c = 0; c < limit && second_write.t_end == 0; c++) @(posedge clk[0]);
    during = sb.reads_done - reads_before;
    $display("%0t cycle %0d: writes answered at cycles %0d and %0d, %0d reads of the load done meanwhile",
             $time, cycle, sb.cycle_of(first_write.t_end), sb.cycle_of(second_write.t_end), during);
    check(first_write.t_end != 0 && second_write.t_end != 0, $sformatf(
          "both 9-flit writes answered within %0d cycles", limit));
    if (second_write.t_end == 0) fail("9-flit writes behind the reads never answered");
    check(first_write.resp[0] == RESP_OKAY && second_write.resp[0] == RESP_OKAY, $sformatf(
          "9-flit writes answered %0d and %0d", first_write.resp[0], second_write.resp[0]));
    check(first_write.t_end <= second_write.t_end, "same-ID write responses in issue order");
    check(gen_reads_open[0] == READ_SLOTS, $sformatf(
          "read slots still full when the writes completed (%0d open)", gen_reads_open[0]));
    check(during != 0, "the load kept running while the writes were in flight");

    // Let the reads drain, then read the line back
    init_hold_r[src] = 1'b0;
    wait_done();
    answered = 0;
    foreach (reads[k]) if (reads[k].t_end != 0 && reads[k].resp[0] == RESP_OKAY) answered++;
    check(answered == READ_SLOTS, $sformatf("%0d of the held reads answered OKAY", answered));
    check_read = make_read(node_addr(dst, 32'h0000_6000), 1, 7);
    run_txn(src, check_read);
    check(same_data(check_read, second_write), "read-back returns the second write");
  endtask

  // Offset of each tier's clock against the tier below, seen at its rising edges while
  // transactions are open
  localparam int unsigned PHASE_BINS = 20;
  time phase_last_edge[MESH_Z];
  bit phase_bin_hit[MESH_Z][PHASE_BINS];
  int unsigned phase_half_hits[MESH_Z];
  bit phase_watch;

  always @(posedge clk[0]) phase_last_edge[0] = $time;

  for (genvar z = 1; z < MESH_Z; z++) begin : g_phase_watch
    always @(posedge clk[z]) begin
      phase_last_edge[z] = $time;
      if (phase_watch && sb.open_count() != 0 && phase_last_edge[z-1] != 0) begin
        int unsigned offset;
        offset = int'(($time - phase_last_edge[z-1]) % time'(PERIOD));
        phase_bin_hit[z][offset*PHASE_BINS/PERIOD] = 1'b1;
        if (offset == PERIOD / 2) phase_half_hits[z]++;
      end
    end
  end

  function automatic int unsigned phase_bins_hit(int unsigned z);
    int unsigned hits;
    hits = 0;
    for (int b = 0; b < int'(PHASE_BINS); b++) if (phase_bin_hit[z][b]) hits++;
    return hits;
  endfunction

  // Run random traffic in rounds until every bond has drifted through a whole period under load
  task automatic run_phase_drift_cover();
    longint unsigned limit;
    int unsigned rounds;
    bit covered;
    limit = plusarg_uint("drift_limit", 8000);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      phase_half_hits[z] = 0;
      for (int b = 0; b < int'(PHASE_BINS); b++) phase_bin_hit[z][b] = 1'b0;
    end
    wait_cycles(plusarg_uint("start_delay", 200));
    phase_watch = 1'b1;
    rounds = 0;
    do begin
      start_traffic(plusarg_uint("quota", 20), '1);
      wait_done();
      rounds++;
      covered = 1'b1;
      for (int z = 1; z < int'(MESH_Z); z++) if (phase_bins_hit(z) != PHASE_BINS) covered = 1'b0;
      $display("%0t cycle %0d: drift round %0d done, %0d transactions, bins hit %0d %0d %0d",
               $time, cycle, rounds, total_issued(), phase_bins_hit(1), phase_bins_hit(2),
               phase_bins_hit(3));
    end while (!covered && cycle < limit);
    phase_watch = 1'b0;
    for (int z = 1; z < int'(MESH_Z); z++) begin
      $display("drift cover: tier %0d against tier %0d, %0d of %0d offset bins under traffic, %0d edges at exactly half a cycle",
               z, z - 1, phase_bins_hit(z), PHASE_BINS, phase_half_hits[z]);
      check(phase_bins_hit(z) == PHASE_BINS, $sformatf(
            "tier %0d drifted through every offset against tier %0d with traffic open", z, z - 1));
    end
    check(phase_half_hits[1] != 0, "tier 1 crossed exactly half a cycle against tier 0 under traffic");
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_corner_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "commit_neighbor": run_commit_neighbor();
      "write_behind_mesh": run_write_behind_mesh();
      "phase_drift_cover": run_phase_drift_cover();
      default: found = 1'b0;
    endcase
  endtask
