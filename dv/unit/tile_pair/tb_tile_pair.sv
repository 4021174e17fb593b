// Two-tile power tests

module tb_tile_pair #(
    parameter bit VERTICAL = 1'b0
);
  import bn_pkg::*;
  import bn_top_pkg::*;
  import bn_dv_pkg::*;

  // Tile 1 sits East of tile 0, or above it across the bond
  localparam int unsigned PAIR_X = VERTICAL ? 1 : 2;
  localparam int unsigned PAIR_Z = VERTICAL ? 2 : 1;
  localparam logic [31:0] SLICE_STRIDE = VERTICAL ? 32'h0100_0000 : 32'h0010_0000;

  logic clk = 1'b0;
  logic por_n;
  logic rst_link_n;
  logic rst_next_n;
  logic rst_n;
  logic recover_i;
  logic port_open;
  logic port_open_next;

  // Reset drives: straight from the testbench, or through the tier's sequencer
  logic direct_por_n;
  logic direct_link_next_n = 1'b0;
  logic direct_link_n = 1'b0;
  logic direct_core_next_n = 1'b0;
  logic direct_core_n = 1'b0;
  logic pin_por_n = 1'b0;
  logic pin_rst_n = 1'b0;
  logic seq_por_n;
  logic seq_link_next_n;
  logic seq_link_n;
  logic seq_core_next_n;
  logic seq_core_n;
  bit use_seq = 1'b0;
  bit use_recover = 1'b0;
  logic recover;
  bond_tier_t below_tier = '0;

  // A reset of one tile alone, as the sequencer of its own tier drives it (tile_stack only)
  logic [1:0] solo_link_next_n = '1;
  logic [1:0] solo_link_n = '1;
  logic [1:0] solo_core_next_n = '1;
  logic [1:0] solo_core_n = '1;

  always @(posedge clk) begin
    solo_link_n <= solo_link_next_n;
    solo_core_n <= solo_core_next_n;
  end

  node_t node_i[2];
  cfg_t cfg_i[2];
  link_fwd_t east_fwd_i[2];
  link_bwd_t east_bwd_o[2];
  link_fwd_t east_fwd_o[2];
  link_bwd_t east_bwd_i[2];
  link_fwd_t west_fwd_i[2];
  link_bwd_t west_bwd_o[2];
  link_fwd_t west_fwd_o[2];
  link_bwd_t west_bwd_i[2];
  link_fwd_t north_fwd_i[2];
  link_bwd_t north_bwd_o[2];
  link_fwd_t north_fwd_o[2];
  link_bwd_t north_bwd_i[2];
  link_fwd_t south_fwd_i[2];
  link_bwd_t south_bwd_o[2];
  link_fwd_t south_fwd_o[2];
  link_bwd_t south_bwd_i[2];
  bond_fwd_t up_fwd_o[2];
  bond_bwd_t up_bwd_i[2];
  bond_fwd_t up_fwd_i[2];
  bond_bwd_t up_bwd_o[2];
  bond_fwd_t down_fwd_o[2];
  bond_bwd_t down_bwd_i[2];
  bond_fwd_t down_fwd_i[2];
  bond_bwd_t down_bwd_o[2];
  pwr_state_e pwr_state_o[2];

  always #1250 clk = !clk;
  assign port_open = rst_n && rst_link_n;

  bn_rst_seq u_rst_seq (
      .clk            (clk),
      .por_in_n       (pin_por_n),
      .rst_in_n       (pin_rst_n),
      .por_n          (seq_por_n),
      .rst_link_n     (seq_link_n),
      .rst_link_next_n(seq_link_next_n),
      .rst_next_n     (seq_core_next_n),
      .rst_n          (seq_core_n)
  );

  // The direct link and core resets follow their next values, as the sequencer's do
  always @(posedge clk) begin
    direct_link_n <= direct_link_next_n;
    direct_core_n <= direct_core_next_n;
  end

  assign por_n = use_seq ? seq_por_n : direct_por_n;
  assign rst_link_n = use_seq ? seq_link_n : direct_link_n;
  assign rst_next_n = use_seq ? seq_core_next_n : direct_core_next_n;
  assign rst_n = use_seq ? seq_core_n : direct_core_n;

  // The tiles close their ports one edge after the next value of both resets
  assign port_open_next = use_seq ? seq_link_next_n && seq_core_next_n
      : direct_link_next_n && direct_core_next_n;

  // Recovery controller of the tier, used by the reset tests only
  logic [1:0] tile_quiet;

  bn_recover u_recover (
      .clk               (clk),
      .rst_n             (rst_link_n),
      .up_absent_i       (1'b1),
      .down_absent_i     (1'b1),
      .quiet_i           (&tile_quiet),
      .up_tier_i         ('0),
      .down_tier_i       (below_tier),
      .up_tier_o         (),
      .down_tier_o       (),
      .recover_o         (recover),
      .all_held_idle_o   (),
      .mode_i            (MODE_BALANCED),
      .mode_known_i      (1'b1),
      .mode_next_i       (MODE_BALANCED),
      .mode_known_next_i (1'b1),
      .mode_adopt_o      (),
      .mode_adopt_value_o(),
      .mode_default_o    (),
      .mode_match_o      ()
  );

  assign recover_i = use_recover && recover;

  for (genvar i = 0; i < 2; i++) begin : g_tile
    logic up_absent_i;
    logic down_absent_i;
    int unsigned offs;
    int unsigned ons;
    int unsigned pctl_errors;

    assign up_absent_i   = !VERTICAL || (i == 1);
    assign down_absent_i = !VERTICAL || (i == 0);
    assign tile_quiet[i] = u_bench.u_tile.idle_o && u_bench.u_tile.held_o;

    bn_tile_bench #(
        .MESH_X(PAIR_X),
        .MESH_Y(1),
        .MESH_Z(PAIR_Z)
    ) u_bench (
        .clk(clk),
        .por_n(por_n),
        .rst_link_n(rst_link_n && solo_link_n[i]),
        .rst_n(rst_n && solo_core_n[i]),
        .rst_next_n(rst_next_n && solo_core_next_n[i]),
        .node_i(node_i[i]),
        .cfg_i(cfg_i[i]),
        .recover_i(recover_i),
        .port_open_next_i(port_open_next && solo_link_next_n[i] && solo_core_next_n[i]),
        .up_absent_i(up_absent_i),
        .down_absent_i(down_absent_i),
        .index_i(i),
        .east_fwd_i(east_fwd_i[i]),
        .east_bwd_o(east_bwd_o[i]),
        .east_fwd_o(east_fwd_o[i]),
        .east_bwd_i(east_bwd_i[i]),
        .west_fwd_i(west_fwd_i[i]),
        .west_bwd_o(west_bwd_o[i]),
        .west_fwd_o(west_fwd_o[i]),
        .west_bwd_i(west_bwd_i[i]),
        .north_fwd_i(north_fwd_i[i]),
        .north_bwd_o(north_bwd_o[i]),
        .north_fwd_o(north_fwd_o[i]),
        .north_bwd_i(north_bwd_i[i]),
        .south_fwd_i(south_fwd_i[i]),
        .south_bwd_o(south_bwd_o[i]),
        .south_fwd_o(south_fwd_o[i]),
        .south_bwd_i(south_bwd_i[i]),
        .up_fwd_o(up_fwd_o[i]),
        .up_bwd_i(up_bwd_i[i]),
        .up_fwd_i(up_fwd_i[i]),
        .up_bwd_o(up_bwd_o[i]),
        .down_fwd_o(down_fwd_o[i]),
        .down_bwd_i(down_bwd_i[i]),
        .down_fwd_i(down_fwd_i[i]),
        .down_bwd_o(down_bwd_o[i]),
        .pctl_off_req_o(),
        .pctl_off_ack_o(),
        .pctl_off_count_o(offs),
        .pctl_on_count_o(ons),
        .pctl_errors_o(pctl_errors),
        .pwr_state_o(pwr_state_o[i]),
        .idle_o()
    );

    // Tie off the edges that face nothing
    assign north_fwd_i[i] = '0;
    assign north_bwd_i[i] = '0;
    assign south_fwd_i[i] = '0;
    assign south_bwd_i[i] = '0;
    assign node_i[i] = VERTICAL ?
        '{z: COORD_W'(i), y: '0, x: '0} :
        '{z: '0, y: '0, x: COORD_W'(i)};
  end

  // Wire tile 0's East port to tile 1's West port, or its Up bond to tile 1's Down bond. Both
  // tiers run on one clock, so the bond is crossed at phase 0.
  if (VERTICAL) begin : g_bond
    assign down_fwd_i[1] = up_fwd_o[0];
    assign up_bwd_i[0]   = down_bwd_o[1];
    assign up_fwd_i[0]   = down_fwd_o[1];
    assign down_bwd_i[1] = up_bwd_o[0];
    assign down_fwd_i[0] = '0;
    assign down_bwd_i[0] = '0;
    assign up_fwd_i[1]   = '0;
    assign up_bwd_i[1]   = '0;
    assign west_fwd_i[1] = '0;
    assign east_bwd_i[0] = '0;
    assign east_fwd_i[0] = '0;
    assign west_bwd_i[1] = '0;
  end else begin : g_plane
    assign west_fwd_i[1] = east_fwd_o[0];
    assign east_bwd_i[0] = west_bwd_o[1];
    assign east_fwd_i[0] = west_fwd_o[1];
    assign west_bwd_i[1] = east_bwd_o[0];
    assign up_fwd_i[0]   = '0;
    assign up_bwd_i[0]   = '0;
    assign up_fwd_i[1]   = '0;
    assign up_bwd_i[1]   = '0;
    assign down_fwd_i[0] = '0;
    assign down_bwd_i[0] = '0;
    assign down_fwd_i[1] = '0;
    assign down_bwd_i[1] = '0;
  end
  assign west_fwd_i[0] = '0;
  assign west_bwd_i[0] = '0;
  assign east_fwd_i[1] = '0;
  assign east_bwd_i[1] = '0;

  int cycles = 0;
  int errors = 0;
  string test_name;
  bn_rand rng;

  always @(posedge clk) cycles++;

  function automatic logic [31:0] slice_addr(int tile, int offset);
    return MAP_BASE_DEFAULT + SLICE_STRIDE * 32'(tile) + 32'(offset);
  endfunction

  function automatic bit is_off(int tile);
    return pwr_state_o[tile] == PWR_OFF;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // One read from a tile's initiator port; the data must be what the slice holds
  task automatic do_read(int tile, logic [31:0] addr, logic [AXI_DATA_W-1:0] expect_data,
                         output int lat);
    data_t data;
    logic [1:0] resp;
    int unsigned latency;
    bit answered;
    if (tile == 0) g_tile[0].u_bench.read(addr, data, resp, latency, answered);
    else g_tile[1].u_bench.read(addr, data, resp, latency, answered);
    lat = int'(latency);
    if (!answered || data !== expect_data || resp !== 2'b00) begin
      errors++;
      $display("[%0d] ERROR tile %0d read %h: valid %b resp %0d", cycles, tile, addr, answered,
               resp);
    end
  endtask

  // One single-beat write from a tile's initiator port
  task automatic do_write(int tile, logic [31:0] addr, logic [AXI_DATA_W-1:0] data);
    logic [1:0] resp;
    bit answered;
    if (tile == 0) g_tile[0].u_bench.write(addr, data, resp, answered);
    else g_tile[1].u_bench.write(addr, data, resp, answered);
    if (!answered || resp !== 2'b00) begin
      errors++;
      $display("[%0d] ERROR tile %0d write %h: valid %b resp %0d", cycles, tile, addr, answered,
               resp);
    end
  endtask

  task automatic reset_pair();
    direct_por_n = 1'b0;
    direct_link_next_n = 1'b0;
    direct_core_next_n = 1'b0;
    pin_por_n = 1'b0;
    pin_rst_n = 1'b0;
    wait_cycles(9);
    @(negedge clk);
    direct_core_next_n = 1'b1;
    direct_link_next_n = 1'b1;
    @(negedge clk);
    direct_por_n = 1'b1;
    pin_por_n = 1'b1;
    pin_rst_n = 1'b1;
  endtask

  task automatic set_thresholds(int tile, int gate, int off);
    cfg_i[tile] = '{
        route_mode: MODE_BALANCED,
        sel_mode: SEL_COST,
        inject_hold: 1'b0,
        cost_decay_shift: 4'd4,
        cost_clamp: 8'd16,
        cost_hyst: 8'd1,
        gate_threshold: 16'(gate),
        off_threshold: 24'(off)
    };
  endtask

  task automatic wait_state(int tile, pwr_state_e target, int limit, string what);
    int waited = 0;
    while (pwr_state_o[tile] != target && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (pwr_state_o[tile] != target) begin
      errors++;
      $display("[%0d] ERROR %s: tile %0d in state %0d", cycles, what, tile, pwr_state_o[tile]);
    end
  endtask

  function automatic logic tile_sleep(int tile);
    return (tile == 0) ? g_tile[0].u_bench.u_tile.sleep : g_tile[1].u_bench.u_tile.sleep;
  endfunction

  // Wait for the cycle in which a tile raises sleep
  task automatic wait_sleep_rise(int tile, int limit);
    int   waited = 0;
    logic was;
    do begin
      was = tile_sleep(tile);
      wait_cycles(1);
      waited++;
    end while (!(!was && tile_sleep(
        tile
    )) && waited < limit);
    if (waited >= limit) begin
      errors++;
      $display("[%0d] ERROR tile %0d never raised sleep", cycles, tile);
    end
  endtask

  // Both tiles drain together, then each reads the other's slice in the same cycle
  task automatic run_abort_both();
    int lat0;
    int lat1;
    set_thresholds(0, 8, 40);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int delay = 0; delay < 10; delay++) begin
      wait_sleep_rise(0, 3000);
      wait_cycles(delay);
      $display("[%0d] both read at %0d cycles after the drain, states %0d %0d", cycles, delay,
               pwr_state_o[0], pwr_state_o[1]);
      fork
        do_read(0, slice_addr(1, delay * 64), {8{slice_addr(1, delay * 64)}}, lat0);
        do_read(1, slice_addr(0, delay * 64), {8{slice_addr(0, delay * 64)}}, lat1);
      join
      $display("[%0d] reads done in %0d and %0d cycles", cycles, lat0, lat1);
    end
  endtask

  // A flit sent toward a router in the cycles around its drain
  task automatic run_in_flight();
    int lat;
    set_thresholds(0, 8, 0);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int delay = 0; delay < 12; delay++) begin
      wait_state(1, PWR_GATED, 3000, "tile 1 to gated");
      // The drain comes OFF_THRESHOLD - GATE_THRESHOLD cycles after gating
      wait_cycles(20 + delay);
      do_write(0, slice_addr(1, 4096 + delay * 64), {8{32'(delay) ^ 32'h5a5a_0000}});
      do_read(0, slice_addr(1, 4096 + delay * 64), {8{32'(delay) ^ 32'h5a5a_0000}}, lat);
      $display("[%0d] write and read at %0d cycles after gating, state of tile 1 %0d", cycles,
               20 + delay, pwr_state_o[1]);
    end
  endtask

  // One tile wakes beside a neighbor that is draining
  task automatic run_wake_beside_drain();
    int lat;
    set_thresholds(0, 8, 120);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int delay = 0; delay < 16; delay++) begin
      wait_state(1, PWR_OFF, 3000, "tile 1 to off");
      wait_state(0, PWR_GATED, 3000, "tile 0 to gated");
      wait_cycles(90 + delay);
      do_read(1, slice_addr(0, 8192 + delay * 64), {8{slice_addr(0, 8192 + delay * 64)}}, lat);
      $display("[%0d] tile 1 woken at %0d cycles after tile 0 gated: read in %0d cycles", cycles,
               90 + delay, lat);
    end
  endtask

  // A clock-gated neighbor sees a router go off and come back
  task automatic run_gated_neighbor();
    int lat;
    set_thresholds(0, 8, 0);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int round = 0; round < 4; round++) begin
      wait_state(1, PWR_OFF, 3000, "tile 1 to off");
      if (pwr_state_o[0] != PWR_GATED) begin
        errors++;
        $display("[%0d] ERROR tile 0 not gated while tile 1 is off", cycles);
      end
      wait_cycles(5 * round);
      fork
        do_read(0, slice_addr(1, round * 64), {8{slice_addr(1, round * 64)}}, lat);
        do_read(1, slice_addr(0, round * 64), {8{slice_addr(0, round * 64)}}, lat);
      join
      $display("[%0d] round %0d: traffic both ways done", cycles, round);
    end
  endtask

  // Both off; a write from one to the other wakes only the two of them in turn
  task automatic run_both_off();
    int lat;
    bit woke_first = 1'b0;
    set_thresholds(0, 8, 40);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int round = 0; round < 3; round++) begin
      wait_state(0, PWR_OFF, 3000, "tile 0 to off");
      wait_state(1, PWR_OFF, 3000, "tile 1 to off");
      wait_cycles(10);
      fork
        do_write(0, slice_addr(1, 12288 + round * 64), {8{32'hc0de_0000 + 32'(round)}});
        begin
          while (pwr_state_o[0] != PWR_ACTIVE) wait_cycles(1);
          if (pwr_state_o[1] == PWR_OFF || pwr_state_o[1] == PWR_WAKING) woke_first = 1'b1;
          $display("[%0d] tile 0 Active with tile 1 in state %0d", cycles, pwr_state_o[1]);
        end
      join
      do_read(0, slice_addr(1, 12288 + round * 64), {8{32'hc0de_0000 + 32'(round)}}, lat);
    end
    if (!woke_first) begin
      errors++;
      $display("ERROR tile 0 never reached Active before tile 1 was up");
    end
  endtask

  function automatic logic [EPOCH_W-1:0] epoch_of(int tile);
    return (tile == 0) ? g_tile[0].u_bench.u_tile.u_ni_init.epoch_q :
        g_tile[1].u_bench.u_tile.u_ni_init.epoch_q;
  endfunction

  function automatic logic router_reset_done(int tile);
    return (tile == 0) ? g_tile[0].u_bench.u_tile.router_rst_n :
        g_tile[1].u_bench.u_tile.router_rst_n;
  endfunction

  // Check that AW and AR of the first tiles handshake at the end of this cycle. W follows its AW.
  task automatic check_first_accept(string what, int tiles);
    logic [1:0] taken[2];
    #1200;
    taken[0] = {
      g_tile[0].u_bench.init_axi.awvalid && g_tile[0].u_bench.init_axi.awready,
      g_tile[0].u_bench.init_axi.arvalid && g_tile[0].u_bench.init_axi.arready
    };
    taken[1] = {
      g_tile[1].u_bench.init_axi.awvalid && g_tile[1].u_bench.init_axi.awready,
      g_tile[1].u_bench.init_axi.arvalid && g_tile[1].u_bench.init_axi.arready
    };
    for (int t = 0; t < tiles; t++) begin
      if (taken[t] != 2'b11) begin
        errors++;
        $display("[%0d] ERROR %s: tile %0d took AW, AR %b in the first cycle", cycles, what, t,
                 taken[t]);
      end
    end
  endtask

  // Present a write and a read on both tiles, or on tile 0 alone, from the next falling edge,
  // which must start the first cycle after the reset. Each must complete OKAY, and the epochs
  // must be the ones given.
  task automatic first_access(string what, int round, logic [EPOCH_W-1:0] epoch0,
                              logic [EPOCH_W-1:0] epoch1, bit tile0_only = 1'b0);
    int lat0;
    int lat1;
    logic [31:0] write0;
    logic [31:0] write1;
    logic [31:0] read0;
    logic [31:0] read1;
    write0 = slice_addr(1, 16384 + round * 128);
    write1 = slice_addr(0, 16384 + round * 128);
    read0  = slice_addr(1, 16384 + round * 128 + 64);
    read1  = slice_addr(0, 16384 + round * 128 + 64);
    fork
      do_write(0, write0, {8{32'h7e57_0000 + 32'(round)}});
      do_read(0, read0, {8{read0}}, lat0);
      if (!tile0_only) do_write(1, write1, {8{32'h7e57_1000 + 32'(round)}});
      if (!tile0_only) do_read(1, read1, {8{read1}}, lat1);
      begin
        @(negedge clk);
        check_first_accept(what, tile0_only ? 1 : 2);
      end
    join
    do_read(0, write0, {8{32'h7e57_0000 + 32'(round)}}, lat0);
    if (!tile0_only) do_read(1, write1, {8{32'h7e57_1000 + 32'(round)}}, lat1);
    if (epoch_of(0) != epoch0 || epoch_of(1) != epoch1) begin
      errors++;
      $display("[%0d] ERROR %s: epochs %0d %0d, expected %0d %0d", cycles, what, epoch_of(0),
               epoch_of(1), epoch0, epoch1);
    end else begin
      $display("[%0d] %s: first-cycle writes and reads done, epochs %0d %0d", cycles, what, epoch0,
               epoch1);
    end
  endtask

  task automatic wait_run(string what);
    int waited = 0;
    while (recover && waited < 3000) begin
      wait_cycles(1);
      waited++;
    end
    if (recover) begin
      errors++;
      $display("[%0d] ERROR %s: recovery never ended", cycles, what);
    end
  endtask

  // Assert the direct resets together and release the link reset skew cycles after the core
  // reset (before it when negative)
  task automatic direct_reset(bit power_on, int skew, int round);
    int link_at;
    int core_at;
    int open_at;
    logic [EPOCH_W-1:0] epoch0;
    logic [EPOCH_W-1:0] epoch1;
    string what;
    what = $sformatf("%s, link released %0d cycles after core", power_on ? "por_n" : "rst_n", skew);
    link_at = skew > 0 ? skew : 0;
    core_at = skew < 0 ? -skew : 0;
    open_at = link_at > core_at ? link_at : core_at;
    epoch0 = power_on ? '0 : epoch_of(0);
    epoch1 = power_on ? '0 : epoch_of(1);
    @(negedge clk);
    direct_core_next_n = 1'b0;
    direct_link_next_n = 1'b0;
    @(negedge clk);
    if (power_on) direct_por_n = 1'b0;
    wait_cycles(11);
    @(negedge clk);
    if (core_at == 0) direct_core_next_n = 1'b1;
    if (link_at == 0) direct_link_next_n = 1'b1;
    wait_cycles(1);
    fork
      for (int c = 0; c <= open_at; c++) begin
        @(negedge clk);
        if (c + 1 == link_at) direct_link_next_n = 1'b1;
        if (c + 1 == core_at) direct_core_next_n = 1'b1;
        if (c == core_at) direct_por_n = 1'b1;
      end
      begin
        repeat (open_at) @(negedge clk);
        first_access(what, round, epoch0, epoch1);
      end
    join
    wait_run(what);
  endtask

  // Pulse a reset pin of the sequencer and meet the release on its first cycle
  task automatic seq_reset(bit power_on, int round);
    logic [EPOCH_W-1:0] epoch0;
    logic [EPOCH_W-1:0] epoch1;
    string what;
    what   = power_on ? "por_n through the sequencer" : "rst_n through the sequencer";

    // A running tier enters recovery in the link reset's lead, which advances the epoch once
    epoch0 = power_on ? '0 : epoch_of(0) + 1'b1;
    epoch1 = power_on ? '0 : epoch_of(1) + 1'b1;
    @(negedge clk);
    if (power_on) pin_por_n = 1'b0;
    else pin_rst_n = 1'b0;
    wait_cycles(2);
    @(negedge clk);
    pin_por_n = 1'b1;
    pin_rst_n = 1'b1;
    do begin
      @(posedge clk);
      #1;
    end while (port_open);
    do begin
      @(posedge clk);
      #1;
    end while (!port_open);
    first_access(what, round, epoch0, epoch1);
    wait_run(what);
  endtask

  // Wake tile 0 from Off through a read from tile 1, and meet the end of its router reset
  task automatic router_reset(int round);
    int lat;
    logic [EPOCH_W-1:0] epoch0;
    logic [EPOCH_W-1:0] epoch1;
    epoch0 = epoch_of(0);
    epoch1 = epoch_of(1);
    wait_state(0, PWR_OFF, 5000, "tile 0 to off");
    fork
      do_read(1, slice_addr(0, 24576), {8{slice_addr(0, 24576)}}, lat);
      begin
        do begin
          @(posedge clk);
          #1;
        end while (router_reset_done(
            0
        ));
        do begin
          @(posedge clk);
          #1;
        end while (!router_reset_done(
            0
        ));
        first_access("router domain reset of tile 0", round, epoch0, epoch1, 1'b1);
      end
    join
  endtask

  // A reset of another tier reported over the bond aborts once, with a read in flight
  task automatic bond_reset(int round);
    data_t data;
    logic [1:0] resp;
    int unsigned latency;
    bit answered;
    logic [EPOCH_W-1:0] epoch0;
    logic [EPOCH_W-1:0] epoch1;
    epoch0 = epoch_of(0) + 1'b1;
    epoch1 = epoch_of(1) + 1'b1;
    fork
      g_tile[0].u_bench.read(slice_addr(1, 28672), data, resp, latency, answered);
      begin
        wait_cycles(3);
        pulse_below_tier(20);
      end
    join
    if (!answered || !(resp == 2'b00 && data == {8{slice_addr(1, 28672)}} || resp == 2'b10)) begin
      errors++;
      $display("[%0d] ERROR bond reset: read in flight answered %b resp %0d", cycles, answered,
               resp);
    end else begin
      $display("[%0d] bond reset: read in flight answered with resp %0d", cycles, resp);
    end
    if (epoch_of(0) != epoch0 || epoch_of(1) != epoch1) begin
      errors++;
      $display("[%0d] ERROR bond reset: epochs %0d %0d, expected %0d %0d", cycles, epoch_of(0),
               epoch_of(1), epoch0, epoch1);
    end
    wait_run("bond reset");
    first_access("after the bond reset", round, epoch0, epoch1);
  endtask

  // Reset one tile alone: the link reset first, the core reset RST_LEAD cycles later, both
  // released after a few cycles more
  task automatic solo_reset(int tile);
    @(negedge clk);
    solo_link_next_n[tile] = 1'b0;
    repeat (8) @(negedge clk);
    solo_core_next_n[tile] = 1'b0;
    repeat (6) @(negedge clk);
    solo_link_next_n[tile] = 1'b1;
    solo_core_next_n[tile] = 1'b1;
  endtask

  // Report a reset of a tier further down over the bond for a number of cycles
  task automatic pulse_below_tier(int unsigned length);
    @(negedge clk);
    below_tier.in_reset = 1'b1;
    below_tier.busy = 1'b1;
    wait_cycles(length);
    @(negedge clk);
    below_tier.in_reset = 1'b0;
    below_tier.busy = 1'b0;
  endtask

  // Start a recovery as a reset of a tier further down does, and wait for it to end
  task automatic pulse_recovery(string what);
    pulse_below_tier(6);
    wait_cycles(4);
    if (!recover) begin
      errors++;
      $display("[%0d] ERROR %s: no recovery started", cycles, what);
    end
    wait_run(what);
  endtask

  function automatic logic tile_idle(int tile);
    return (tile == 0) ? g_tile[0].u_bench.u_tile.idle_o : g_tile[1].u_bench.u_tile.idle_o;
  endfunction

  // Credits of one VC that a tile's vertical link toward the other tile keeps for its Off
  // router, and the router's count as the link sees it
  function automatic int unsigned parked_credits(int tile, int v);
    return (tile == 0) ? int'(g_tile[0].u_bench.u_tile.u_vlink_up.u_tx.refund[v]) :
        int'(g_tile[1].u_bench.u_tile.u_vlink_down.u_tx.refund[v]);
  endfunction

  function automatic int unsigned held_credits(int tile, int v);
    return (tile == 0) ? int'(g_tile[0].u_bench.u_tile.u_vlink_up.u_tx.held[v]) :
        int'(g_tile[1].u_bench.u_tile.u_vlink_down.u_tx.held[v]);
  endfunction

  // A tile is reset alone while the other is Off, so its router comes up with no credit toward
  // the other and goes Off again holding none. The other then wakes and stays awake. The Off
  // router's link must count as idle, a recovery must end, and traffic must cross both ways.
  task automatic reset_beside_off(int tile, int round);
    int other;
    int lat;
    int waited;
    int unsigned parked;
    string what;
    other = 1 - tile;
    what  = $sformatf("tile %0d reset beside Off tile %0d", tile, other);
    set_thresholds(0, 8, 40);
    set_thresholds(1, 8, 40);
    wait_state(0, PWR_OFF, 5000, "tile 0 to off");
    wait_state(1, PWR_OFF, 5000, "tile 1 to off");
    solo_reset(tile);
    wait_state(tile, PWR_ACTIVE, 2000, "reset tile to active");
    pulse_recovery(what);
    wait_state(tile, PWR_OFF, 2000, "reset tile to off again");
    wait_cycles(4);
    parked = 0;
    for (int v = 0; v < NUM_VCS; v++) parked += parked_credits(tile, v);
    $display("[%0d] %s: Off again with %0d vertical credits parked", cycles, what, parked);
    if (pwr_state_o[other] != PWR_OFF || parked >= NUM_VCS * DEPTH_VERT) begin
      errors++;
      $display("[%0d] ERROR %s: other tile in state %0d, %0d credits parked", cycles, what,
               pwr_state_o[other], parked);
    end

    // Wake the other tile with a read of its own slice and keep it awake
    set_thresholds(other, 8, 0);
    do_read(other, slice_addr(other, 32768 + round * 64), {8{slice_addr(other, 32768 + round * 64)}
            }, lat);
    waited = 0;
    while (!tile_idle(tile) && waited < 200) begin
      wait_cycles(1);
      waited++;
    end
    if (!tile_idle(tile) || pwr_state_o[tile] != PWR_OFF || pwr_state_o[other] == PWR_OFF) begin
      errors++;
      $display("[%0d] ERROR %s: Off tile idle %b after %0d cycles, states %0d %0d", cycles, what,
               tile_idle(tile), waited, pwr_state_o[0], pwr_state_o[1]);
    end else begin
      $display("[%0d] %s: Off tile idle %0d cycles after the other woke", cycles, what, waited);
    end
    pulse_recovery({what, ", other awake"});

    // Traffic wakes the Off router and crosses the link that had no session
    do_read(other, slice_addr(tile, 36864 + round * 64), {8{slice_addr(tile, 36864 + round * 64)}},
            lat);
    do_write(tile, slice_addr(other, 40960 + round * 64), {8{32'h0ff0_0000 + 32'(round)}});
    do_read(tile, slice_addr(other, 40960 + round * 64), {8{32'h0ff0_0000 + 32'(round)}}, lat);
    $display("[%0d] %s: traffic done both ways", cycles, what);

    // Once both tiles are idle again, each router's vertical credits toward the other are at the
    // receiver's depth, held by the router or kept for it while it is Off
    waited = 0;
    while (!(tile_idle(0) && tile_idle(1)) && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    for (int t = 0; t < 2; t++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!tile_idle(t) || held_credits(t, v) + parked_credits(t, v) != DEPTH_VERT) begin
          errors++;
          $display("[%0d] ERROR %s: tile %0d idle %b, VC %0d credits %0d held %0d kept", cycles,
                   what, t, tile_idle(t), v, held_credits(t, v), parked_credits(t, v));
        end
      end
    end
  endtask

  task automatic run_reset_beside_off();
    use_recover = 1'b1;
    set_thresholds(0, 8, 40);
    set_thresholds(1, 8, 40);
    reset_pair();
    wait_run("power-on");
    if (!VERTICAL) begin
      errors++;
      $display("ERROR pair_reset_beside_off needs the tiles stacked");
    end
    reset_beside_off(0, 0);
    reset_beside_off(1, 1);
    reset_beside_off(0, 2);
  endtask

  // Requests in the first cycle after every kind of reset, with the tier's recovery controller
  task automatic run_reset_first();
    int round = 0;
    use_recover = 1'b1;
    set_thresholds(0, 8, 60);
    set_thresholds(1, 8, 5000);
    reset_pair();
    wait_run("power-on");
    for (int skew = -2; skew <= 2; skew++) begin
      direct_reset(1'b0, skew, round++);
      direct_reset(1'b1, skew, round++);
    end
    use_seq = 1'b1;
    seq_reset(1'b0, round++);
    seq_reset(1'b1, round++);
    seq_reset(1'b0, round++);
    bond_reset(round++);
    router_reset(round++);
  endtask

  initial begin
    int pctl_total;
    string scenario;
    if (!$value$plusargs("test=%s", test_name)) test_name = "pair_abort_both";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    rng = new(64'(plusarg_uint("seed", 1)));
    $display("test %s, tile 1 %s tile 0", test_name, VERTICAL ? "above" : "East of");
    case (scenario)
      "pair_in_flight": run_in_flight();
      "pair_wake_beside_drain": run_wake_beside_drain();
      "pair_gated_neighbor": run_gated_neighbor();
      "pair_both_off": run_both_off();
      "pair_reset_first": run_reset_first();
      "pair_reset_beside_off": run_reset_beside_off();
      default: run_abort_both();
    endcase
    pctl_total = g_tile[0].pctl_errors + g_tile[1].pctl_errors;
    $display("controllers: tile 0 %0d offs, tile 1 %0d offs, %0d errors", g_tile[0].offs,
             g_tile[1].offs, pctl_total);
    errors += pctl_total;
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #(2500 * 60000);
    $display("TEST FAILED %s watchdog", test_name);
    $finish;
  end

endmodule
