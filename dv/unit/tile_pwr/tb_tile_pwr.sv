// Tile power tests

module tb_tile_pwr;
  import bn_pkg::*;
  import bn_top_pkg::*;
  import bn_dv_pkg::*;

  logic clk = 1'b0;
  logic por_n;
  logic rst_link_n;
  logic rst_next_n = 1'b0;
  logic rst_n = 1'b0;
  logic port_open_i;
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

  // Node 0 with no tier above or below
  bn_tile_bench u_bench (
      .clk(clk),
      .por_n(por_n),
      .rst_link_n(rst_link_n),
      .rst_n(rst_n),
      .rst_next_n(rst_next_n),
      .node_i('0),
      .cfg_i(cfg_i),
      .recover_i(1'b0),
      .port_open_i(port_open_i),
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
  assign port_open_i = rst_n && rst_link_n;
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

  // Follow the next value of the core reset, which the testbench drives as the sequencer does
  always @(posedge clk) rst_n <= rst_next_n;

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
    rst_link_n = 0;
    rst_next_n = 0;
    wait_cycles(9);
    @(negedge clk);
    rst_next_n = 1;
    @(negedge clk);
    por_n = 1;
    rst_link_n = 1;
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
    for (int i = 0; i < 20; i++) begin
      do_read(32'h8000_0000 + 32'(i * 64), lat);
      wait_cycles(i);
    end
    // Reset the tile while idle and read again
    @(negedge clk);
    rst_link_n = 0;
    wait_cycles(7);
    @(negedge clk);
    rst_next_n = 0;
    wait_cycles(4);
    @(negedge clk);
    rst_next_n = 1;
    @(negedge clk);
    rst_link_n = 1;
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
      @(negedge clk);
      rst_link_n = 0;
      wait_cycles(7);
      @(negedge clk);
      rst_next_n = 0;
      wait_cycles(3);
      @(negedge clk);
      rst_next_n = 1;
      @(negedge clk);
      rst_link_n = 1;
      if (pctl_off_req_o !== 1'b0) begin
        errors++;
        $display("off request not low after the reset");
      end
      do_read(32'h8000_0640 + 32'(point * 64), lat);
      $display("read after the reset in %0d cycles, state %0d", lat, pwr_state_o);
      do_write(32'h8000_0680 + 32'(point * 64));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tile_gate";
    case (test_name)
      "tile_off": run_off();
      "tile_off_fast": run_off();
      "tile_off_sweep": run_off_sweep();
      "tile_stale_hold": run_stale_hold();
      "tile_reset_off": run_reset_off();
      default: run_gate();
    endcase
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
