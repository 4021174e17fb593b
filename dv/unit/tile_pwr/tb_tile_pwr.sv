// Tile power tests

module tb_tile_pwr;
  import bn_pkg::*;
  import bn_top_pkg::*;
  import bn_dv_pkg::*;

  logic clk = 1'b0;
  logic por_n;
  logic rst_link_next_n = 1'b0;
  logic rst_link_n = 1'b0;
  logic rst_next_n = 1'b0;
  logic rst_n = 1'b0;
  logic port_open_next_i;
  cfg_t cfg_i;
  link_fwd_t east_fwd_i = '0;
  link_fwd_t east_fwd_o;
  link_fwd_t west_fwd_i = '0;
  link_fwd_t west_fwd_o;
  link_fwd_t north_fwd_i = '0;
  link_fwd_t north_fwd_o;
  link_fwd_t south_fwd_i = '0;
  link_fwd_t south_fwd_o;
  link_bwd_t east_bwd_i = '0;
  link_bwd_t east_bwd_o;
  link_bwd_t west_bwd_i = '0;
  link_bwd_t west_bwd_o;
  link_bwd_t north_bwd_i = '0;
  link_bwd_t north_bwd_o;
  link_bwd_t south_bwd_i = '0;
  link_bwd_t south_bwd_o;
  bond_fwd_t up_fwd_o;
  bond_bwd_t up_bwd_o;
  bond_fwd_t down_fwd_o;
  bond_bwd_t down_bwd_o;
  logic pctl_off_req_o;
  logic pctl_off_ack_i;
  int unsigned pctl_offs;
  int unsigned pctl_ons;
  int unsigned pctl_errors;
  pwr_state_e pwr_state_o;
  logic idle_o;

  // The monitor's self-test hands the tile its link reset one cycle late, as a tile whose ports
  // close one cycle after the reset would behave
  bit late_reset = 1'b0;
  logic rst_link_late = 1'b0;
  logic rst_link_tile;
  logic rst_link_tile_next;

  always @(posedge clk) rst_link_late <= rst_link_n;
  assign rst_link_tile = late_reset ? rst_link_late : rst_link_n;
  assign rst_link_tile_next = late_reset ? rst_link_n : rst_link_next_n;

  // Node 0 with no tier above or below
  bn_tile_bench u_bench (
      .clk(clk),
      .por_n(por_n),
      .rst_link_n(rst_link_tile),
      .rst_n(rst_n),
      .rst_next_n(rst_next_n),
      .node_i('0),
      .cfg_i(cfg_i),
      .recover_i(1'b0),
      .port_open_next_i(port_open_next_i),
      .up_absent_i(1'b1),
      .down_absent_i(1'b1),
      .index_i(0),
      .east_fwd_i(east_fwd_i),
      .east_bwd_o(east_bwd_o),
      .east_fwd_o(east_fwd_o),
      .east_bwd_i(east_bwd_i),
      .west_fwd_i(west_fwd_i),
      .west_bwd_o(west_bwd_o),
      .west_fwd_o(west_fwd_o),
      .west_bwd_i(west_bwd_i),
      .north_fwd_i(north_fwd_i),
      .north_bwd_o(north_bwd_o),
      .north_fwd_o(north_fwd_o),
      .north_bwd_i(north_bwd_i),
      .south_fwd_i(south_fwd_i),
      .south_bwd_o(south_bwd_o),
      .south_fwd_o(south_fwd_o),
      .south_bwd_i(south_bwd_i),
      .up_fwd_o(up_fwd_o),
      .up_bwd_i('0),
      .up_fwd_i('0),
      .up_bwd_o(up_bwd_o),
      .down_fwd_o(down_fwd_o),
      .down_bwd_i('0),
      .down_fwd_i('0),
      .down_bwd_o(down_bwd_o),
      .pctl_off_req_o(pctl_off_req_o),
      .pctl_off_ack_o(pctl_off_ack_i),
      .pctl_off_count_o(pctl_offs),
      .pctl_on_count_o(pctl_ons),
      .pctl_errors_o(pctl_errors),
      .pwr_state_o(pwr_state_o),
      .idle_o(idle_o)
  );

  // Neighbors in the plane are powered off. Each asks to sleep and answers this tile's sleep
  // hold_lag cycles later, so an answer can still be high when the tile drains again.
  int unsigned hold_lag = 1;
  logic [255:0] sleep_seen = '0;

  always @(posedge clk) begin
    sleep_seen <= {sleep_seen[254:0], east_fwd_o.sleep};
    east_fwd_i.sleep <= 1'b1;
    west_fwd_i.sleep <= 1'b1;
    north_fwd_i.sleep <= 1'b1;
    south_fwd_i.sleep <= 1'b1;
    east_bwd_i.hold <= sleep_seen[hold_lag-1];
    west_bwd_i.hold <= sleep_seen[hold_lag-1];
    north_bwd_i.hold <= sleep_seen[hold_lag-1];
    south_bwd_i.hold <= sleep_seen[hold_lag-1];
  end

  // Four-phase order and the off request as seen at the tile's pins
  logic any_hold;
  logic sleep_q = 1'b0;
  logic req_q = 1'b0;
  logic any_hold_q = 1'b0;
  int unsigned handshake_errors = 0;

  assign any_hold = east_bwd_i.hold || north_bwd_i.hold;

  always @(posedge clk) begin
    if (rst_n) begin
      if (east_fwd_o.sleep && !sleep_q && any_hold_q) begin
        handshake_errors++;
        $display("[%0d] sleep rose while a hold read 1", cycles);
      end
      if (!east_fwd_o.sleep && sleep_q && !(east_bwd_i.hold && north_bwd_i.hold)) begin
        handshake_errors++;
        $display("[%0d] sleep fell before every hold read 1", cycles);
      end
      if (pctl_off_req_o && !req_q && (east_fwd_o.alive || east_bwd_o.ready || !sleep_q)) begin
        handshake_errors++;
        $display("[%0d] off request with the links up or without sleep", cycles);
      end
    end
    sleep_q <= east_fwd_o.sleep;
    req_q <= pctl_off_req_o;
    any_hold_q <= any_hold;
  end

  always #1250 clk = !clk;
  assign port_open_next_i = rst_next_n && rst_link_tile_next;
  initial
    cfg_i = '{
        route_mode: MODE_XYZ,
        sel_mode: SEL_BUFFER,
        inject_hold: 0,
        cost_decay_shift: 4,
        cost_clamp: 16,
        cost_hyst: 1,
        gate_threshold: 16,
        off_threshold: 65536
    };

  int rclk_edges = 0;
  int cycles = 0;
  int errors = 0;
  string test_name = "tile_gate";
  always @(posedge u_bench.u_tile.router_clk) rclk_edges++;
  always @(posedge clk) cycles++;

  // Follow the next values of the link and core resets, which the testbench drives as the
  // sequencer does
  always @(posedge clk) begin
    rst_link_n <= rst_link_next_n;
    rst_n <= rst_next_n;
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Read one beat, which the slice answers with the address
  task automatic do_read(logic [31:0] addr, output int lat);
    data_t data;
    logic [1:0] resp;
    int unsigned latency;
    bit answered;
    u_bench.read(addr, data, resp, latency, answered);
    lat = int'(latency);
    if (!answered || data[31:0] !== addr || resp !== 0) begin
      errors++;
      $display("read %h got %h resp %0d", addr, data[31:0], resp);
    end
  endtask

  // Write one beat of the address pattern
  task automatic do_write(logic [31:0] addr);
    logic [1:0] resp;
    bit answered;
    u_bench.write(addr, {8{addr}}, resp, answered);
    if (!answered || resp !== 0) begin
      errors++;
      $display("write resp %0d", resp);
    end
  endtask

  // Bring the tile out of reset
  task automatic reset_tile();
    por_n = 0;
    rst_link_next_n = 0;
    rst_next_n = 0;
    wait_cycles(9);
    @(negedge clk);
    rst_next_n = 1;
    rst_link_next_n = 1;
    @(negedge clk);
    por_n = 1;
    $display("reset released, state %0d", pwr_state_o);
  endtask

  // Idle until the off request, with a bound
  task automatic wait_off_req(int limit);
    int waited = 0;
    while (!pctl_off_req_o && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (!pctl_off_req_o) begin
      errors++;
      $display("no off request within %0d cycles, state %0d", limit, pwr_state_o);
    end
  endtask

  // Clock gating, the wake penalty and a reset while gated
  task automatic run_gate();
    int lat;
    int gated_lat;
    int edges;
    reset_tile();
    // Wait out the cost tables' bring-up resend, one entry a cycle on every link, then the gate
    // threshold; 600 cycles covers six full resends of 64 entries
    begin
      int waited;
      waited = 0;
      while (pwr_state_o != PWR_GATED && waited < 600) begin
        wait_cycles(1);
        waited++;
      end
      $display("gated %0d cycles after reset: state %0d idle %0d", waited, pwr_state_o, idle_o);
    end
    if (pwr_state_o != PWR_GATED) begin
      errors++;
      $display("not gated");
    end
    edges = rclk_edges;
    wait_cycles(100);
    $display("router clock edges in 100 gated cycles: %0d", rclk_edges - edges);
    if (rclk_edges != edges) errors++;
    do_read(32'h8000_0040, gated_lat);
    $display("read from gated router: %0d cycles, state %0d", gated_lat, pwr_state_o);
    do_write(32'h8000_0080);
    $display("write done");
    wait_cycles(40);
    do_read(32'h8000_00c0, lat);
    $display("read from gated router again: %0d cycles", lat);
    wait_cycles(5);
    do_read(32'h8000_0100, lat);
    $display("read from active router: %0d cycles", lat);
    $display("wake penalty %0d cycles (limit 10)", gated_lat - lat);
    if (gated_lat - lat > 10) errors++;
    // Leave the last gap a cycle short, so the link reset's next value falls a cycle ahead
    for (int i = 0; i < 20; i++) begin
      do_read(32'h8000_0000 + 32'(i * 64), lat);
      wait_cycles(i < 19 ? i : i - 1);
    end

    // Reset the tile while idle and read again
    @(negedge clk);
    rst_link_next_n = 0;
    wait_cycles(8);
    @(negedge clk);
    rst_next_n = 0;
    wait_cycles(4);
    @(negedge clk);
    rst_next_n = 1;
    rst_link_next_n = 1;
    @(negedge clk);
    wait_cycles(40);
    do_read(32'h8000_0200, lat);
    $display("read after reset: %0d cycles", lat);
    wait_cycles(350);
    if (pwr_state_o != PWR_GATED) begin
      errors++;
      $display("not gated at end");
    end
    $display("vlink clock enables at end: up %0d down %0d", u_bench.u_tile.u_vlink_up.link_en,
             u_bench.u_tile.u_vlink_down.link_en);
    if (u_bench.u_tile.u_vlink_up.link_en || u_bench.u_tile.u_vlink_down.link_en) errors++;
  endtask

  // Power off, check the pins, then wake with a read and a write
  task automatic run_off();
    int lat;
    int rounds = 3;
    cfg_i.off_threshold = 64;
    reset_tile();
    for (int round = 0; round < rounds; round++) begin
      wait_off_req(3000);
      $display("round %0d: off request at cycle %0d, state %0d", round, cycles, pwr_state_o);
      if (pwr_state_o != PWR_OFF) errors++;
      if (east_fwd_o.alive || east_bwd_o.ready || north_fwd_o.alive || !east_fwd_o.sleep) begin
        errors++;
        $display("links not down at the off request");
      end
      wait_cycles(5 + 20 * round);
      do_read(32'h8000_0300 + 32'(round * 64), lat);
      $display("round %0d: read woken from off in %0d cycles (reported, not targeted), state %0d",
               round, lat, pwr_state_o);
      do_write(32'h8000_0340 + 32'(round * 64));
      if (pwr_state_o != PWR_ACTIVE) begin
        errors++;
        $display("not Active after the wake");
      end
    end
    $display("controller: %0d offs, %0d ons, %0d errors", pctl_offs, pctl_ons, pctl_errors);
    if (pctl_offs != rounds || pctl_ons != rounds || pctl_errors != 0) errors++;
  endtask

  // A request at every cycle from the drain to the first Off cycle
  task automatic run_off_sweep();
    int lat;
    int seen[10];
    int span = 12;
    cfg_i.off_threshold = 40;
    reset_tile();
    for (int delay = 0; delay < span; delay++) begin
      int offs_before = pctl_offs;
      int seq_at;
      do wait_cycles(1); while (!(east_fwd_o.sleep && !sleep_q) && cycles < 400000);
      wait_cycles(delay);
      fork
        do_read(32'h8000_0400 + 32'(delay * 64), lat);
        begin
          @(negedge clk);
          seq_at = int'(u_bench.u_tile.u_pwr.seq_q);
          seen[seq_at]++;
        end
      join
      $display("request %0d cycles after the drain: step %0d, read in %0d cycles, %0d offs", delay,
               seq_at, lat, pctl_offs - offs_before);
      if (seq_at <= 3 && pctl_offs != offs_before) begin
        errors++;
        $display("a request before the off request did not abort the sequence");
      end
      wait_cycles(3);
    end
    $display("steps seen: drain %0d, isolate %0d, off request %0d, off %0d", seen[2], seen[3],
             seen[4], seen[5]);
    if (seen[2] == 0 || seen[3] == 0 || seen[4] == 0 || seen[5] == 0) begin
      errors++;
      $display("a step of the off sequence was not met by a request");
    end
  endtask

  // Drain again while an answer to the last request is still high
  task automatic run_stale_hold();
    int lat;
    int gated_with_hold = 0;
    hold_lag = 250;
    cfg_i.gate_threshold = 4;
    cfg_i.off_threshold = 16;
    reset_tile();
    wait_off_req(3000);
    wait_cycles(4);
    do_read(32'h8000_0500, lat);
    $display("woken from off in %0d cycles", lat);
    // Sleep falls at once because every hold still reads 1; they fall hold_lag cycles later
    while (any_hold) begin
      if (pwr_state_o == PWR_GATED && u_bench.u_tile.u_pwr.idle_count_q >= 24'(cfg_i.off_threshold))
        gated_with_hold++;
      wait_cycles(1);
    end
    $display("cycles gated at the off threshold with a hold still high: %0d", gated_with_hold);
    if (gated_with_hold == 0) begin
      errors++;
      $display("the stale hold was not met at the off threshold");
    end
    wait_off_req(3000);
    $display("off again at cycle %0d", cycles);
  endtask

  // Reset the tile while the off request waits, while off, and while power returns
  task automatic run_reset_off();
    int lat;
    cfg_i.off_threshold = 48;
    reset_tile();
    for (int point = 0; point < 3; point++) begin
      wait_off_req(3000);
      case (point)
        0: wait_cycles(1);
        1: while (!pctl_off_ack_i) wait_cycles(1);
        default: begin
          // This read wakes the router and is dropped by the reset, as the integration rule
          // resets its initiator too
          while (!pctl_off_ack_i) wait_cycles(1);
          u_bench.send_read(32'h8000_0600);
          while (int'(u_bench.u_tile.u_pwr.seq_q) != 6) wait_cycles(1);
        end
      endcase
      $display("reset at point %0d: step %0d, request %b, acknowledge %b", point,
               int'(u_bench.u_tile.u_pwr.seq_q), pctl_off_req_o, pctl_off_ack_i);
      // The point is seen at an edge, so the link reset reaches the tile one edge later
      @(negedge clk);
      rst_link_next_n = 0;
      wait_cycles(8);
      @(negedge clk);
      rst_next_n = 0;
      wait_cycles(3);
      @(negedge clk);
      rst_next_n = 1;
      rst_link_next_n = 1;
      @(negedge clk);
      if (pctl_off_req_o !== 1'b0) begin
        errors++;
        $display("off request not low after the reset");
      end
      do_read(32'h8000_0640 + 32'(point * 64), lat);
      $display("read after the reset in %0d cycles, state %0d", lat, pwr_state_o);
      do_write(32'h8000_0680 + 32'(point * 64));
    end
  endtask


  // Ports and bond around a reset, enabled with +port_check=1. Each clock edge judges the cycle
  // it ends: every AXI valid and ready of the tile is 0 in a cycle in which por_n, rst_link_n or
  // rst_n is asserted, the first one included, and the bond alive bits and the horizontal alive
  // and ready are 0 once the reset has had one edge.
  localparam int unsigned RST_LEAD = 8;
  localparam int unsigned REPORT_LIMIT = 20;
  bit port_check = 1'b0;
  int unsigned port_errors = 0;
  int unsigned port_handshakes = 0;
  int unsigned bond_errors = 0;
  int unsigned isolate_errors = 0;
  int unsigned port_resets = 0;
  int unsigned port_busy_before = 0;
  int unsigned port_reset_cycles = 0;
  int unsigned port_lead_cycles = 0;
  int unsigned port_windows = 0;
  int unsigned port_window_cycles = 0;
  int unsigned port_reported = 0;
  logic [9:0] outputs_q = '0;
  logic in_rst_q = 1'b0;
  logic in_link_q = 1'b0;
  logic in_core_q = 1'b0;
  logic off_req_q = 1'b0;
  bit off_window = 1'b0;
  logic [23:0] up_counts_q = '0;
  logic [23:0] down_counts_q = '0;

  function automatic void port_note(string what);
    if (port_reported < REPORT_LIMIT) $display("[%0d] RESET PORT: %s", cycles, what);
    port_reported++;
  endfunction

  function automatic logic [9:0] axi_outputs();
    return {
      u_bench.init_axi.awready,
      u_bench.init_axi.wready,
      u_bench.init_axi.arready,
      u_bench.init_axi.bvalid,
      u_bench.init_axi.rvalid,
      u_bench.slice_axi.awvalid,
      u_bench.slice_axi.wvalid,
      u_bench.slice_axi.arvalid,
      u_bench.slice_axi.bready,
      u_bench.slice_axi.rready
    };
  endfunction

  function automatic int unsigned axi_transfers();
    return 32'(u_bench.init_axi.awvalid && u_bench.init_axi.awready) +
        32'(u_bench.init_axi.wvalid && u_bench.init_axi.wready) +
        32'(u_bench.init_axi.arvalid && u_bench.init_axi.arready) +
        32'(u_bench.init_axi.bvalid && u_bench.init_axi.bready) +
        32'(u_bench.init_axi.rvalid && u_bench.init_axi.rready) +
        32'(u_bench.slice_axi.awvalid && u_bench.slice_axi.awready) +
        32'(u_bench.slice_axi.wvalid && u_bench.slice_axi.wready) +
        32'(u_bench.slice_axi.arvalid && u_bench.slice_axi.arready) +
        32'(u_bench.slice_axi.bvalid && u_bench.slice_axi.bready) +
        32'(u_bench.slice_axi.rvalid && u_bench.slice_axi.rready);
  endfunction

  function automatic logic [23:0] bond_counts(bond_fwd_t fwd, bond_bwd_t bwd);
    return {fwd.wptr_gray, bwd.rptr_gray, bwd.credit_gray};
  endfunction

  always @(posedge clk) begin
    logic in_link;
    logic in_core;
    logic in_rst;
    logic [9:0] outputs;
    logic alive;
    logic quiet;
    logic [23:0] up_counts;
    logic [23:0] down_counts;
    in_link = !rst_link_n || !por_n;
    in_core = !rst_n || !por_n;
    in_rst = in_link || in_core;
    outputs = axi_outputs();
    up_counts = bond_counts(up_fwd_o, up_bwd_o);
    down_counts = bond_counts(down_fwd_o, down_bwd_o);
    alive = east_fwd_o.alive || north_fwd_o.alive;
    quiet = !(east_fwd_o.valid || east_fwd_o.cost.valid || east_fwd_o.wake || east_bwd_o.credit != 0
              || north_fwd_o.valid || north_fwd_o.cost.valid || north_fwd_o.wake
              || north_bwd_o.credit != 0 || west_fwd_o.valid || west_bwd_o.credit != 0
              || south_fwd_o.valid || south_bwd_o.credit != 0);
    if (port_check && cycles > 12) begin
      // AXI ports closed in every reset cycle
      if (in_rst) begin
        port_reset_cycles++;
        if (in_link && !in_core) port_lead_cycles++;
        if (!in_rst_q) begin
          port_resets++;
          if (outputs_q != '0) port_busy_before++;
        end
        if (outputs != '0) begin
          port_errors++;
          port_note($sformatf(
                    "AXI valid or ready %b in a reset cycle (link %0d core %0d%s)",
                    outputs,
                    in_link,
                    in_core,
                    in_rst_q ? "" : ", its first cycle"
                    ));
        end
        if (axi_transfers() != 0) begin
          port_handshakes += axi_transfers();
          port_note($sformatf("%0d AXI handshakes in a reset cycle", axi_transfers()));
        end
      end

      // Bond and link flags at their reset values after one edge in reset
      if (in_link && in_link_q) begin
        if (up_fwd_o.alive || up_bwd_o.alive || down_fwd_o.alive || down_bwd_o.alive) begin
          bond_errors++;
          port_note("bond alive high in link reset");
        end
        if ((up_counts != up_counts_q && up_counts != '0) ||
            (down_counts != down_counts_q && down_counts != '0)) begin
          bond_errors++;
          port_note($sformatf(
                    "bond pointers or credits moved in link reset (%h %h to %h %h)",
                    up_counts_q,
                    down_counts_q,
                    up_counts,
                    down_counts
                    ));
        end
      end
      if (!in_link && in_link_q && (up_counts_q != '0 || down_counts_q != '0)) begin
        bond_errors++;
        port_note("bond pointers or credits not zero at the end of the link reset");
      end
      if (in_core && in_core_q && (alive || east_bwd_o.ready || north_bwd_o.ready)) begin
        bond_errors++;
        port_note("horizontal alive or ready high in core reset");
      end

      // Router outputs isolated from the cycle after the commit to the end of the power-up reset
      if (pctl_off_req_o && !off_req_q && !off_window) begin
        off_window = 1'b1;
        port_windows++;
      end else if (off_window && alive) begin
        off_window = 1'b0;
      end
      if (off_window) begin
        port_window_cycles++;
        if (!quiet) begin
          isolate_errors++;
          port_note("valid, credit, cost entry or wake out of a router that is off");
        end
      end
    end
    outputs_q <= outputs;
    in_rst_q <= in_rst;
    in_link_q <= in_link;
    in_core_q <= in_core;
    off_req_q <= pctl_off_req_o;
    up_counts_q <= up_counts;
    down_counts_q <= down_counts;
  end

  function automatic void port_report();
    if (!port_check) return;
    $display(
        "reset ports: %0d resets, %0d with a valid or ready high in the cycle before, %0d reset cycles checked, %0d in the link-reset lead",
        port_resets, port_busy_before, port_reset_cycles, port_lead_cycles);
    $display(
        "reset ports: %0d port errors, %0d handshakes in reset, %0d bond errors, %0d power-off windows over %0d cycles, %0d isolation errors",
        port_errors, port_handshakes, bond_errors, port_windows, port_window_cycles,
        isolate_errors);
    errors += port_errors + port_handshakes + bond_errors + isolate_errors;
    if (port_resets < plusarg_uint(
            "port_resets", 0
        ) || port_busy_before < plusarg_uint(
            "port_busy", 0
        ) || port_windows < plusarg_uint(
            "port_windows", 0
        )) begin
      errors++;
      $display("ERROR fewer resets (%0d), busy resets (%0d) or power-off windows (%0d) than asked",
               port_resets, port_busy_before, port_windows);
    end
  endfunction

  // Traffic at the initiator port that keeps presenting requests through resets, one read and
  // one write outstanding at a time, checked against a shadow of the slice. A reset drops what
  // the tile had accepted, so a write it cuts leaves its address unknown.
  bit traffic_on = 1'b0;
  bit traffic_reads = 1'b1;
  bit traffic_writes = 1'b1;
  bn_rand traffic_rng;
  data_t shadow[logic [31:0]];
  bit unknown[logic [31:0]];
  logic [31:0] known_addrs[$];
  logic [31:0] next_write = 32'h8000_8000;
  logic [31:0] rd_addr;
  logic [31:0] wr_addr;
  data_t wr_data;
  bit rd_open = 1'b0;
  bit wr_open = 1'b0;
  bit aw_taken = 1'b0;
  bit w_taken = 1'b0;
  int unsigned reads_done = 0;
  int unsigned writes_done = 0;
  int unsigned traffic_errors = 0;
  int unsigned first_taken = 0;
  int unsigned first_answered = 0;
  bit rd_first = 1'b0;
  bit wr_first = 1'b0;

  function automatic data_t expect_of(logic [31:0] addr);
    return shadow.exists(addr) ? shadow[addr] : {8{addr}};
  endfunction

  // Present new requests between edges
  always @(negedge clk) begin
    if (traffic_on) begin
      if (traffic_reads && !u_bench.init_axi.arvalid && !rd_open && traffic_rng.percent(70)) begin
        if (known_addrs.size() != 0 && traffic_rng.percent(70))
          rd_addr = known_addrs[traffic_rng.range(0, known_addrs.size()-1)];
        else rd_addr = 32'h8000_4000 + 32'(traffic_rng.range(0, 255) * 32);
        if (!unknown.exists(rd_addr)) begin
          u_bench.init_axi.araddr  = rd_addr;
          u_bench.init_axi.arvalid = 1'b1;
        end
      end
      if (traffic_writes && !u_bench.init_axi.awvalid && !u_bench.init_axi.wvalid && !wr_open &&
          traffic_rng.percent(
              50
          )) begin
        wr_addr = next_write;
        next_write += 32;
        wr_data = traffic_rng.data();
        u_bench.init_axi.awaddr = wr_addr;
        u_bench.init_axi.wdata = wr_data;
        u_bench.init_axi.awvalid = 1'b1;
        u_bench.init_axi.wvalid = 1'b1;
        aw_taken = 1'b0;
        w_taken = 1'b0;
      end
    end
  end

  // Take handshakes and answers at the edge, then drop the valids that were taken
  bit rd_mark = 1'b0;
  bit wr_mark = 1'b0;
  bit first_edge = 1'b0;
  int unsigned first_cycle_taken = 0;
  int unsigned first_presented = 0;

  always @(posedge clk) begin
    logic reset_now;
    logic ar_hs;
    logic aw_hs;
    logic w_hs;
    logic r_hs;
    logic b_hs;
    logic [1:0] rresp;
    logic [1:0] bresp;
    data_t rdata;
    reset_now = !rst_link_n || !rst_n || !por_n;
    ar_hs = u_bench.init_axi.arvalid && u_bench.init_axi.arready;
    aw_hs = u_bench.init_axi.awvalid && u_bench.init_axi.awready;
    w_hs = u_bench.init_axi.wvalid && u_bench.init_axi.wready;
    r_hs = u_bench.init_axi.rvalid && u_bench.init_axi.rready;
    b_hs = u_bench.init_axi.bvalid && u_bench.init_axi.bready;
    rresp = u_bench.init_axi.rresp;
    bresp = u_bench.init_axi.bresp;
    rdata = u_bench.init_axi.rdata;
    if (traffic_on && !reset_now) begin
      if (r_hs) begin
        if (!rd_open) begin
          traffic_errors++;
          $display("[%0d] ERROR R beat with no read outstanding", cycles);
        end else if (rresp != 2'b00 || rdata !== expect_of(rd_addr)) begin
          traffic_errors++;
          $display("[%0d] ERROR read %h answered resp %0d with other data than the shadow", cycles,
                   rd_addr, rresp);
        end else begin
          reads_done++;
          if (rd_first) first_answered++;
        end
        rd_open  = 1'b0;
        rd_first = 1'b0;
      end
      if (b_hs) begin
        if (!wr_open || !w_taken) begin
          traffic_errors++;
          $display("[%0d] ERROR B with no write outstanding", cycles);
        end else if (bresp != 2'b00) begin
          traffic_errors++;
          $display("[%0d] ERROR write %h answered %0d", cycles, wr_addr, bresp);
        end else begin
          writes_done++;
          if (wr_first) first_answered++;
          shadow[wr_addr] = wr_data;
          known_addrs.push_back(wr_addr);
        end
        wr_open  = 1'b0;
        wr_first = 1'b0;
      end
      if (ar_hs) begin
        rd_open  = 1'b1;
        rd_first = rd_mark;
        if (rd_mark) begin
          first_taken++;
          if (first_edge) first_cycle_taken++;
        end
        rd_mark = 1'b0;
      end
      if (aw_hs) begin
        aw_taken = 1'b1;
        wr_open  = 1'b1;
        wr_first = wr_mark;
        if (wr_mark) begin
          first_taken++;
          if (first_edge) first_cycle_taken++;
        end
        wr_mark = 1'b0;
      end
      if (w_hs) w_taken = 1'b1;
      first_edge = 1'b0;
      #1;
      if (ar_hs) u_bench.init_axi.arvalid = 1'b0;
      if (aw_hs) u_bench.init_axi.awvalid = 1'b0;
      if (w_hs) u_bench.init_axi.wvalid = 1'b0;
    end
  end

  // Present a read and a write if none is pending, so the first open cycle carries both
  task automatic traffic_fill();
    if (!u_bench.init_axi.arvalid && !rd_open) begin
      rd_addr = known_addrs.size() != 0 ? known_addrs[traffic_rng.range(0, known_addrs.size()-1)] :
          32'h8000_4000;
      u_bench.init_axi.araddr = rd_addr;
      u_bench.init_axi.arvalid = 1'b1;
    end
    if (!u_bench.init_axi.awvalid && !u_bench.init_axi.wvalid && !wr_open) begin
      wr_addr = next_write;
      next_write += 32;
      wr_data = traffic_rng.data();
      u_bench.init_axi.awaddr = wr_addr;
      u_bench.init_axi.wdata = wr_data;
      u_bench.init_axi.awvalid = 1'b1;
      u_bench.init_axi.wvalid = 1'b1;
      aw_taken = 1'b0;
      w_taken = 1'b0;
    end
  endtask

  // Mark what is presented in the first open cycle
  task automatic mark_open();
    rd_mark = u_bench.init_axi.arvalid;
    wr_mark = u_bench.init_axi.awvalid;
    first_presented += 32'(rd_mark) + 32'(wr_mark);
    first_edge = 1'b1;
  endtask

  // Forget what a reset drops: the outstanding read and write and a W beat whose AW was taken
  task automatic traffic_drop();
    if (rd_open) rd_open = 1'b0;
    if (wr_open || aw_taken || w_taken) begin
      unknown[wr_addr] = 1'b1;
      wr_open = 1'b0;
      if (aw_taken) u_bench.init_axi.wvalid = 1'b0;
      if (w_taken) u_bench.init_axi.awvalid = 1'b0;
      aw_taken = 1'b0;
      w_taken  = 1'b0;
    end
    rd_first = 1'b0;
    wr_first = 1'b0;
  endtask

  // One reset as the tier's sequencer drives it: the link reset, the core reset RST_LEAD cycles
  // later, then a release of both, the link up to two cycles from the core. Requests stay
  // presented throughout, so the first open cycle carries whatever is pending.
  // Both resets are driven through their next values, which change a cycle ahead of the resets,
  // so the task starts a cycle before the link reset and the caller waits a cycle less.
  task automatic seq_reset(bit power_on, int unsigned hold, int skew);
    @(negedge clk);
    rst_link_next_n = 1'b0;
    wait_cycles(RST_LEAD);
    @(negedge clk);
    rst_next_n = 1'b0;
    @(negedge clk);
    if (power_on) por_n = 1'b0;
    traffic_drop();
    wait_cycles(hold);
    @(negedge clk);
    traffic_drop();
    traffic_fill();
    if (skew <= 0) rst_link_next_n = 1'b1;
    for (int c = 0; c < -skew; c++) @(negedge clk);
    rst_next_n = 1'b1;
    @(negedge clk);
    por_n = 1'b1;
    if (skew > 0) begin
      for (int c = 1; c < skew; c++) @(negedge clk);
      rst_link_next_n = 1'b1;
      @(negedge clk);
    end
    mark_open();
  endtask

  // Resets at swept, then seeded random, cycles in mid-traffic
  task automatic run_reset_ports();
    int unsigned rounds;
    int unsigned random_rounds;
    int unsigned taken_before;
    rounds = plusarg_uint("rounds", 12);
    random_rounds = plusarg_uint("random_rounds", 12);
    traffic_rng = new(64'(plusarg_uint("seed", 1)) + 64'd11);
    port_check = 1'b1;
    reset_tile();
    wait_cycles(60);
    traffic_on = 1'b1;
    for (int r = 0; r < int'(rounds + random_rounds); r++) begin
      int unsigned delay;
      int unsigned hold;
      int skew;
      bit power_on;
      if (r < int'(rounds)) begin
        delay = 20 + 3 * r;
        hold = RST_LEAD + (r % 3);
        skew = 0;
        power_on = (r % 4) == 3;
      end else begin
        delay = traffic_rng.range(5, 120);
        hold = RST_LEAD + traffic_rng.range(0, 6);
        skew = int'(traffic_rng.range(0, 4)) - 2;
        power_on = traffic_rng.percent(30);
      end
      wait_cycles(delay - 1);
      $display(
          "[%0d] round %0d: %s, core held %0d cycles, link released %0d cycles after core, %0d reads and %0d writes done",
          cycles, r, power_on ? "por_n" : "rst_n", hold, skew, reads_done, writes_done);
      taken_before = first_taken;
      seq_reset(power_on, hold, skew);
      wait_cycles(40);
      if (first_taken != taken_before + 2) begin
        errors++;
        $display(
            "[%0d] ERROR round %0d: %0d of the read and write presented in the first open cycle taken",
            cycles, r, first_taken - taken_before);
      end
    end
    wait_cycles(100);
    traffic_reads  = 1'b0;
    traffic_writes = 1'b0;
    wait_cycles(200);
    $display(
        "traffic: %0d reads and %0d writes checked, %0d presented in a first open cycle, %0d of them taken in that cycle, %0d of %0d answered, %0d errors",
        reads_done, writes_done, first_presented, first_cycle_taken, first_answered, first_taken,
        traffic_errors);
    errors += traffic_errors;
    if (first_answered != first_taken || first_taken != first_presented || rd_open || wr_open) begin
      errors++;
      $display("ERROR a request taken after a reset was not answered");
    end
  endtask

  // Power off, wake with a read, and present a write in the first cycle the router's links show
  // alive again, at several power controller answers; the AXI port stays open throughout
  task automatic run_router_reset_ports();
    int unsigned rounds;
    rounds = plusarg_uint("rounds", 6);
    traffic_rng = new(64'(plusarg_uint("seed", 1)) + 64'd13);
    cfg_i.off_threshold = 64;
    port_check = 1'b1;
    reset_tile();
    traffic_on = 1'b1;
    traffic_reads = 1'b0;
    traffic_writes = 1'b0;
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned done_before;
      wait_off_req(3000);
      wait_cycles(3 + 7 * r);
      $display("[%0d] round %0d: off request %0d, state %0d, waking with a read", cycles, r,
               pctl_off_req_o, pwr_state_o);
      @(negedge clk);
      rd_addr = known_addrs.size() != 0 ? known_addrs[known_addrs.size()-1] : 32'h8000_4100;
      u_bench.init_axi.araddr = rd_addr;
      u_bench.init_axi.arvalid = 1'b1;
      do begin
        @(posedge clk);
        #1;
      end while (!east_fwd_o.alive);
      @(negedge clk);
      done_before = writes_done;
      wr_addr = next_write;
      next_write += 32;
      wr_data = traffic_rng.data();
      u_bench.init_axi.awaddr = wr_addr;
      u_bench.init_axi.wdata = wr_data;
      u_bench.init_axi.awvalid = 1'b1;
      u_bench.init_axi.wvalid = 1'b1;
      aw_taken = 1'b0;
      w_taken = 1'b0;
      mark_open();
      $display("[%0d] round %0d: write presented in the first cycle with alive, state %0d", cycles,
               r, pwr_state_o);
      wait_cycles(200);
      if (writes_done != done_before + 1 || rd_open || wr_open) begin
        errors++;
        $display("[%0d] ERROR round %0d: read or write after the router reset not answered",
                 cycles, r);
      end
      @(negedge clk);
      rd_addr = wr_addr;
      u_bench.init_axi.araddr = rd_addr;
      u_bench.init_axi.arvalid = 1'b1;
      wait_cycles(100);
      if (rd_open || u_bench.init_axi.arvalid) begin
        errors++;
        $display("[%0d] ERROR round %0d: read-back not answered", cycles, r);
      end
    end
    $display(
        "traffic: %0d reads and %0d writes checked, %0d presented in the first cycle after a router reset, %0d taken in that cycle, %0d of %0d answered, %0d errors",
        reads_done, writes_done, first_presented, first_cycle_taken, first_answered, first_taken,
        traffic_errors);
    errors += traffic_errors;
    if (first_answered != first_taken || first_taken < rounds) begin
      errors++;
      $display("ERROR a request taken after a router reset was not answered");
    end
  endtask

  initial begin
    string scenario;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tile_gate";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    if (plusarg_uint("port_check", 0) != 0) port_check = 1'b1;
    late_reset = plusarg_uint("late_reset", 0) != 0;
    case (scenario)
      "tile_off": run_off();
      "tile_off_fast": run_off();
      "tile_off_sweep": run_off_sweep();
      "tile_stale_hold": run_stale_hold();
      "tile_reset_off": run_reset_off();
      "tile_reset_off_ports": run_reset_off();
      "tile_reset_ports": run_reset_ports();
      "tile_router_reset_ports": run_router_reset_ports();
      default: run_gate();
    endcase
    if (late_reset) begin
      // The monitor must have flagged the late closure, and nothing else counts
      $display("self-test: %0d port errors flagged with the link reset one cycle late",
               port_errors);
      errors = port_errors != 0 && port_busy_before != 0 ? 0 : 1;
      port_check = 1'b0;
    end
    port_report();
    errors += handshake_errors + pctl_errors;
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #(2500 * 20000);
    $display("TEST FAILED %s watchdog", test_name);
    $finish;
  end
endmodule
