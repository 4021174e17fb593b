// Recovery controller testbench, four tiers in a stack

module tb_recover;
  import bn_pkg::*;

  localparam int unsigned TIERS = 4;
  localparam int unsigned QUIET_CYCLES = 16;
  localparam int unsigned ENTER_BOUND = 40;
  localparam int unsigned LEAVE_BOUND = 80;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned BOND_DELAY = 1;
  localparam int unsigned MIN_RESET = 16;
  localparam int unsigned HOP_CYCLES = 4;
  localparam int unsigned SKEW_CYCLES = 2;

  logic            [TIERS-1:0] clk;
  logic            [TIERS-1:0] rst_n;
  logic            [TIERS-1:0] quiet;
  logic            [TIERS-1:0] recover;
  bond_tier_t                  up_o           [TIERS];
  bond_tier_t                  down_o         [TIERS];
  bond_tier_t                  up_i           [TIERS];
  bond_tier_t                  down_i         [TIERS];

  string                       test_name;
  int                          errors;
  longint unsigned             cycle;
  longint unsigned             last_busy;
  longint unsigned             last_release;
  longint unsigned             reset_start    [TIERS];
  logic            [TIERS-1:0] released_q;
  string                       scenario;
  int unsigned                 in_reset_skew;
  int unsigned                 held_skew;
  int unsigned                 in_reset_delay;
  int unsigned                 held_delay;

  // Take the extra bond delay of each status bit from the command line
  initial begin
    if (!$value$plusargs("in_reset_skew=%d", in_reset_skew)) in_reset_skew = 0;
    if (!$value$plusargs("held_skew=%d", held_skew)) held_skew = 0;
    in_reset_delay = BOND_DELAY + in_reset_skew;
    held_delay = BOND_DELAY + held_skew;
  end

  // Tiers at one frequency and four phases
  for (genvar z = 0; z < TIERS; z++) begin : g_tier
    initial begin
      clk[z] = 1'b0;
      #(0.7 * z + 0.2);
      forever #5 clk[z] = !clk[z];
    end

    // Cross the bond with a separate delay for each status bit
    if (z < TIERS - 1) begin : g_up
      logic in_reset, busy, held_busy;
      always @(down_o[z+1].in_reset) in_reset <= #(in_reset_delay) down_o[z+1].in_reset;
      always @(down_o[z+1].busy) busy <= #(BOND_DELAY) down_o[z+1].busy;
      always @(down_o[z+1].held_busy) held_busy <= #(held_delay) down_o[z+1].held_busy;
      assign up_i[z] = '{
              in_reset: in_reset,
              busy: busy,
              held_busy: held_busy,
              mode: down_o[z+1].mode
          };
    end else begin : g_top
      assign up_i[z] = '0;
    end

    if (z > 0) begin : g_down
      logic in_reset, busy, held_busy;
      always @(up_o[z-1].in_reset) in_reset <= #(in_reset_delay) up_o[z-1].in_reset;
      always @(up_o[z-1].busy) busy <= #(BOND_DELAY) up_o[z-1].busy;
      always @(up_o[z-1].held_busy) held_busy <= #(held_delay) up_o[z-1].held_busy;
      assign down_i[z] = '{
              in_reset: in_reset,
              busy: busy,
              held_busy: held_busy,
              mode: up_o[z-1].mode
          };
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

  // Track the last busy cycle, the last release and when each reset began
  always @(posedge clk[0]) begin
    cycle <= cycle + 1;
    if (!(&quiet)) last_busy <= cycle;
    if (!(&rst_n)) last_release <= cycle;
    for (int z = 0; z < TIERS; z++) begin
      if (rst_n[z]) reset_start[z] <= cycle + 1;
    end

    // A tier coming out of reset finds every other tier in recovery
    released_q <= rst_n;
    for (int z = 0; z < TIERS; z++) begin
      for (int other = 0; other < TIERS; other++) begin
        if (rst_n[z] && !released_q[z] && other != z && rst_n[other] && !recover[other]) begin
          $display("ERROR cycle %0d: tier %0d released while tier %0d runs", cycle, z, other);
          errors++;
        end
      end
    end
  end

  // A tier may leave only after the whole stack has been quiet for a while. A reset counts
  // against it only once its status can have crossed the bonds to the leaving tier.
  for (genvar z = 0; z < TIERS; z++) begin : g_check
    logic recover_q;
    always @(posedge clk[z]) begin
      recover_q <= recover[z];
      if (recover_q && !recover[z] && rst_n[z]) begin
        for (int other = 0; other < TIERS; other++) begin
          automatic int unsigned hops = other > z ? other - z : z - other;
          if (!rst_n[other] && cycle - reset_start[other] > 64'(hops * HOP_CYCLES + SKEW_CYCLES)) begin
            $display(
                "ERROR cycle %0d: tier %0d left recovery %0d cycles into the reset of tier %0d",
                cycle, z, cycle - reset_start[other], other);
            errors++;
          end
        end
        if (&rst_n && cycle - last_release < QUIET_CYCLES / 2) begin
          $display("ERROR cycle %0d: tier %0d left recovery %0d cycles after a reset ended", cycle,
                   z, cycle - last_release);
          errors++;
        end else if (cycle - last_busy < QUIET_CYCLES / 2) begin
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

  // Tier 3 drains last, so it leaves first, and tier 0 resets shortly after
  task automatic exit_race();
    for (int unsigned gap = 0; gap <= 10; gap++) begin
      int unsigned waited;
      $display("%s: reset of tier 0 %0d cycles after tier 3 leaves", test_name, gap);
      quiet[3] = 1'b0;
      pulse_reset(1, MIN_RESET);
      expect_all_recover($sformatf("race %0d setup", gap));
      wait_cycles(30);
      quiet[3] = 1'b1;

      waited   = 0;
      while (recover[3] && waited < LEAVE_BOUND) begin
        @(posedge clk[3]);
        waited++;
      end
      if (recover[3]) begin
        $display("ERROR race %0d: tier 3 never left recovery", gap);
        errors++;
      end

      wait_cycles(gap);
      pulse_reset(0, MIN_RESET);
      expect_all_leave($sformatf("race %0d", gap));
      wait_cycles(20);
    end
  endtask

  // A lone reset of an end tier while the stack runs
  task automatic lone_reset();
    for (int unsigned z = 0; z < TIERS; z += TIERS - 1) begin
      for (int unsigned length = MIN_RESET; length <= MIN_RESET + 6; length++) begin
        $display("%s: lone reset of tier %0d for %0d cycles", test_name, z, length);
        fork
          pulse_reset(z, length);
        join_none
        expect_all_recover($sformatf("lone reset %0d/%0d", z, length));
        wait fork;
        expect_all_leave($sformatf("after lone reset %0d/%0d", z, length));
        wait_cycles(20);
      end
    end
  endtask

  // Resets on busy tiers, back to back, and of the whole stack
  task automatic stack_resets();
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
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "recover";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "stack";
    errors = 0;
    cycle = 0;
    last_busy = 0;
    last_release = 0;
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

    // Run the chosen scenario
    case (scenario)
      "stack": stack_resets();
      "exit_race": exit_race();
      "lone_reset": lone_reset();
      default: begin
        $display("ERROR unknown scenario %s", scenario);
        errors++;
      end
    endcase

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
