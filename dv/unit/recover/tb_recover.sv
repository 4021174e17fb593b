// Recovery controller testbench, four tiers in a stack

module tb_recover;
  import bn_pkg::*;

  localparam int unsigned TIERS = 4;
  localparam int unsigned QUIET_CYCLES = 16;
  localparam int unsigned ENTER_BOUND = 40;
  localparam int unsigned LEAVE_BOUND = 80;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic            [TIERS-1:0] clk;
  logic            [TIERS-1:0] rst_n;
  logic            [TIERS-1:0] quiet;
  logic            [TIERS-1:0] recover;
  bond_tier_t                  up_o      [TIERS];
  bond_tier_t                  down_o    [TIERS];
  bond_tier_t                  up_i      [TIERS];
  bond_tier_t                  down_i    [TIERS];

  string                       test_name;
  int                          errors;
  longint unsigned             cycle;
  longint unsigned             last_busy;

  // Tiers at one frequency and four phases
  for (genvar z = 0; z < TIERS; z++) begin : g_tier
    initial begin
      clk[z] = 1'b0;
      #(0.7 * z + 0.2);
      forever #5 clk[z] = !clk[z];
    end

    if (z < TIERS - 1) begin : g_up
      assign up_i[z] = down_o[z+1];
    end else begin : g_top
      assign up_i[z] = '0;
    end

    if (z > 0) begin : g_down
      assign down_i[z] = up_o[z-1];
    end else begin : g_bottom
      assign down_i[z] = '0;
    end

    bn_recover #(
        .QUIET_CYCLES(QUIET_CYCLES)
    ) u_recover (
        .clk        (clk[z]),
        .rst_n      (rst_n[z]),
        .mode_i     (MODE_XYZ),
        .quiet_i    (quiet[z]),
        .up_tier_i  (up_i[z]),
        .down_tier_i(down_i[z]),
        .up_tier_o  (up_o[z]),
        .down_tier_o(down_o[z]),
        .recover_o  (recover[z])
    );
  end

  // Track the last cycle in which any tier was busy or in reset
  always @(posedge clk[0]) begin
    cycle <= cycle + 1;
    if (!(&quiet) || !(&rst_n)) last_busy <= cycle;
  end

  // A tier may leave only after the whole stack has been quiet for a while
  for (genvar z = 0; z < TIERS; z++) begin : g_check
    logic recover_q;
    always @(posedge clk[z]) begin
      recover_q <= recover[z];
      if (recover_q && !recover[z] && rst_n[z]) begin
        if (cycle - last_busy < QUIET_CYCLES / 2) begin
          $display("ERROR cycle %0d: tier %0d left recovery %0d cycles after the stack was busy",
                   cycle, z, cycle - last_busy);
          errors++;
        end else begin
          $display("cycle %0d: tier %0d left recovery", cycle, z);
        end
      end
    end
  end

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk[0]);
  endtask

  // Every tier must be in recovery within the bound
  task automatic expect_all_recover(input string what);
    int unsigned waited;
    waited = 0;
    while (!(&recover) && waited < ENTER_BOUND) begin
      wait_cycles(1);
      waited++;
    end
    if (!(&recover)) begin
      $display("ERROR %s: tiers %b not in recovery after %0d cycles", what, recover, waited);
      errors++;
    end else begin
      $display("%s: every tier in recovery after %0d cycles", what, waited);
    end
  endtask

  // Every tier must leave within the bound once quiet
  task automatic expect_all_leave(input string what);
    int unsigned waited;
    waited = 0;
    while (|recover && waited < LEAVE_BOUND) begin
      wait_cycles(1);
      waited++;
    end
    if (|recover) begin
      $display("ERROR %s: tiers %b still in recovery after %0d cycles", what, recover, waited);
      errors++;
    end else begin
      $display("%s: every tier running after %0d cycles", what, waited);
    end
  endtask

  // Reset one tier for a number of its cycles
  task automatic pulse_reset(input int unsigned z, input int unsigned cycles);
    rst_n[z] = 1'b0;
    repeat (cycles) @(posedge clk[0]);
    rst_n[z] = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "recover";
    errors = 0;
    cycle = 0;
    last_busy = 0;
    rst_n = '0;
    quiet = '1;

    // Power-up with staggered releases
    $display("%s: staggered power-up", test_name);
    wait_cycles(30);
    for (int z = 0; z < TIERS; z++) begin
      rst_n[z] = 1'b1;
      wait_cycles(7);
    end
    expect_all_leave("power-up");

    // One tier resets while another drains slowly
    for (int z = 0; z < TIERS; z++) begin
      automatic int unsigned slow = (z + 2) % TIERS;
      $display("%s: reset of tier %0d while tier %0d drains", test_name, z, slow);
      quiet[slow] = 1'b0;
      fork
        pulse_reset(z, 20);
      join_none
      expect_all_recover($sformatf("reset of tier %0d", z));
      wait fork;
      wait_cycles(100);
      if (!(&recover)) begin
        $display("ERROR: a tier left recovery while tier %0d was draining", slow);
        errors++;
      end
      quiet[slow] = 1'b1;
      expect_all_leave($sformatf("after tier %0d", z));
    end

    // A second reset arrives while the stack is still recovering from the first
    $display("%s: back-to-back resets", test_name);
    quiet[0] = 1'b0;
    pulse_reset(3, 20);
    expect_all_recover("first reset");
    wait_cycles(10);
    pulse_reset(1, 20);
    wait_cycles(50);
    quiet[0] = 1'b1;
    expect_all_leave("back-to-back");

    // Every tier at once
    $display("%s: full-network reset", test_name);
    rst_n = '0;
    wait_cycles(20);
    rst_n = '1;
    expect_all_leave("full reset");

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

  // Watchdog
  always @(posedge clk[0]) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s: watchdog at cycle %0d", test_name, cycle);
      $fatal(1);
    end
  end

endmodule
