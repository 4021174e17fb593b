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
  logic            [TIERS-1:0] por_n;
  logic            [TIERS-1:0] link_n;
  logic            [TIERS-1:0] sticky_n;
  logic                        use_seq;
  logic            [TIERS-1:0] quiet;
  logic            [TIERS-1:0] recover;
  logic            [TIERS-1:0] all_held_idle;
  logic            [TIERS-1:0] hold;
  logic            [TIERS-1:0] mode_known;
  route_mode_e                 mode            [TIERS];
  logic            [TIERS-1:0] mode_adopt;
  route_mode_e                 mode_adopt_value[TIERS];
  logic            [TIERS-1:0] mode_default;
  logic            [TIERS-1:0] mode_match;
  logic            [TIERS-1:0] write_mode;
  route_mode_e                 write_value;
  bond_tier_t                  up_o            [TIERS];
  bond_tier_t                  down_o          [TIERS];
  bond_tier_t                  up_i            [TIERS];
  bond_tier_t                  down_i          [TIERS];

  string                       test_name;
  int                          errors;
  longint unsigned             cycle;
  longint unsigned             last_busy;
  longint unsigned             last_release;
  longint unsigned             reset_start     [TIERS];
  logic            [TIERS-1:0] released_q;
  string                       scenario;
  int unsigned                 in_reset_skew;
  int unsigned                 held_skew;
  int unsigned                 in_reset_delay;
  int unsigned                 held_delay;
  int unsigned                 busy_skew;
  int unsigned                 busy_delay;

  // Take the extra bond delay of each status bit from the command line
  initial begin
    if (!$value$plusargs("in_reset_skew=%d", in_reset_skew)) in_reset_skew = 0;
    if (!$value$plusargs("held_skew=%d", held_skew)) held_skew = 0;
    in_reset_delay = BOND_DELAY + in_reset_skew;
    held_delay = BOND_DELAY + held_skew;
    if (!$value$plusargs("busy_skew=%d", busy_skew)) busy_skew = 0;
    busy_delay = BOND_DELAY + busy_skew;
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
      always @(down_o[z+1].busy) busy <= #(busy_delay) down_o[z+1].busy;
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
      always @(up_o[z-1].busy) busy <= #(busy_delay) up_o[z-1].busy;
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

    // Take the resets straight from the pins, or through the tier's reset sequencer
    logic seq_por_n, seq_link_n, seq_core_n;

    bn_rst_seq u_rst_seq (
        .clk            (clk[z]),
        .por_in_n       (por_n[z]),
        .rst_in_n       (rst_n[z]),
        .por_n          (seq_por_n),
        .rst_link_n     (seq_link_n),
        .rst_link_next_n(),
        .rst_next_n     (),
        .rst_n          (seq_core_n)
    );

    assign link_n[z]   = use_seq ? seq_link_n : rst_n[z] && por_n[z];
    assign sticky_n[z] = use_seq ? seq_por_n : por_n[z];

    // A tier counts as quiet only while it holds injection, as the tiles report it
    logic tier_quiet;
    logic known_next;
    route_mode_e mode_next;

    assign tier_quiet = quiet[z] && (recover[z] || hold[z] || !mode_match[z]);

    bn_recover #(
        .QUIET_CYCLES(QUIET_CYCLES)
    ) u_recover (
        .clk               (clk[z]),
        .rst_n             (link_n[z]),
        .up_absent_i       (z == TIERS - 1),
        .down_absent_i     (z == 0),
        .quiet_i           (tier_quiet),
        .up_tier_i         (up_i[z]),
        .down_tier_i       (down_i[z]),
        .up_tier_o         (up_o[z]),
        .down_tier_o       (down_o[z]),
        .recover_o         (recover[z]),
        .all_held_idle_o   (all_held_idle[z]),
        .mode_i            (mode[z]),
        .mode_known_i      (mode_known[z]),
        .mode_next_i       (mode_next),
        .mode_known_next_i (known_next),
        .mode_adopt_o      (mode_adopt[z]),
        .mode_adopt_value_o(mode_adopt_value[z]),
        .mode_default_o    (mode_default[z]),
        .mode_match_o      (mode_match[z])
    );

    // Mode register as the register block keeps it: sticky, reset by power-on only
    always_comb begin
      known_next = mode_known[z];
      mode_next  = mode[z];
      if (!sticky_n[z]) begin
        known_next = 1'b0;
        mode_next  = MODE_BALANCED;
      end else if (write_mode[z]) begin
        known_next = 1'b1;
        mode_next  = write_value;
      end else if (link_n[z] && !mode_known[z] && mode_adopt[z]) begin
        known_next = 1'b1;
        mode_next  = mode_adopt_value[z];
      end else if (link_n[z] && !mode_known[z] && mode_default[z]) begin
        known_next = 1'b1;
      end
    end

    always @(posedge clk[z]) begin
      mode_known[z] <= known_next;
      mode[z] <= mode_next;
    end
  end

  // A tier that injects (out of recovery, not held, modes agreed) must find every running tier
  // known and in its own mode
  always @(posedge clk[0]) begin
    for (int z = 0; z < TIERS; z++) begin
      if (link_n[z] && !recover[z] && !hold[z] && mode_match[z]) begin
        for (int other = 0; other < TIERS; other++) begin
          if (link_n[other] && (!mode_known[other] || mode[other] != mode[z])) begin
            $display("ERROR cycle %0d: tier %0d injects in mode %0d while tier %0d has mode %0d%s",
                     cycle, z, mode[z], other, mode[other], mode_known[other] ? "" : " (unknown)");
            errors++;
          end
        end
      end
    end
  end

  // Track the last busy cycle, the last release and when each reset began
  always @(posedge clk[0]) begin
    cycle <= cycle + 1;
    if (!(&quiet)) last_busy <= cycle;
    if (!(&link_n)) last_release <= cycle;
    for (int z = 0; z < TIERS; z++) begin
      if (link_n[z]) reset_start[z] <= cycle + 1;
    end

    // A tier coming out of reset finds every other tier in recovery
    released_q <= link_n;
    for (int z = 0; z < TIERS; z++) begin
      for (int other = 0; other < TIERS; other++) begin
        if (link_n[z] && !released_q[z] && other != z && link_n[other] && !recover[other]) begin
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
      if (recover_q && !recover[z] && link_n[z]) begin
        for (int other = 0; other < TIERS; other++) begin
          automatic int unsigned hops = other > z ? other - z : z - other;
          if (!link_n[other] && cycle - reset_start[other] > 64'(hops * HOP_CYCLES + SKEW_CYCLES)) begin
            $display(
                "ERROR cycle %0d: tier %0d left recovery %0d cycles into the reset of tier %0d",
                cycle, z, cycle - reset_start[other], other);
            errors++;
          end
        end
        if (&link_n && cycle - last_release < QUIET_CYCLES / 2) begin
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

  // Count every entry into recovery from the running state, which aborts what was injected
  int unsigned reentries[TIERS];

  for (genvar z = 0; z < TIERS; z++) begin : g_reentry
    logic recover_q;
    logic link_q;
    always @(posedge clk[z]) begin
      recover_q <= recover[z];
      link_q <= link_n[z];
      if (link_q && link_n[z] && !recover_q && recover[z]) reentries[z]++;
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

  // Every running tier must agree on one known mode within the bound
  task automatic expect_mode(input string what, input route_mode_e want);
    int unsigned waited;
    waited = 0;
    while (!(&mode_match) && waited < LEAVE_BOUND) begin
      wait_cycles(1);
      waited++;
    end
    for (int z = 0; z < TIERS; z++) begin
      if (!mode_known[z] || mode[z] != want || !mode_match[z]) begin
        $display("ERROR %s: tier %0d mode %0d known %0b match %0b, expected mode %0d", what, z,
                 mode[z], mode_known[z], mode_match[z], want);
        errors++;
      end
    end
    if (&mode_match) begin
      $display("%s: every tier in mode %0d after %0d cycles", what, want, waited);
    end
  endtask

  // Change the mode the way software does: hold, wait for the stack, write each tier, release
  task automatic change_mode(input route_mode_e value, input int unsigned gap);
    int unsigned waited;
    hold   = '1;
    waited = 0;
    while (!(&all_held_idle) && waited < LEAVE_BOUND) begin
      wait_cycles(1);
      waited++;
    end
    if (!(&all_held_idle)) begin
      $display("ERROR mode change: all held and idle %b after %0d cycles", all_held_idle, waited);
      errors++;
    end
    write_value = value;
    for (int z = 0; z < TIERS; z++) begin
      @(posedge clk[z]);
      #1 write_mode[z] = 1'b1;
      @(posedge clk[z]);
      #1 write_mode[z] = 1'b0;
      wait_cycles(gap);
    end
    hold = '0;
  endtask

  // Power-on reset of some tiers while the others run
  task automatic por_tiers(input logic [TIERS-1:0] tiers, input int unsigned cycles);
    // Move the pins off every tier's edge when the sequencer takes them
    // Its synchronizer has no asynchronous clear, so a pulse that changes at an edge may be
    // taken one edge short or missed, as in silicon.
    if (use_seq) #3;
    por_n = ~tiers;
    repeat (cycles) @(posedge clk[0]);
    if (use_seq) #3;
    por_n = '1;
  endtask

  // Merge the mode along the stack after power-on resets of one or more tiers
  task automatic mode_merge();
    logic [TIERS-1:0] groups[$];
    expect_mode("power-up", MODE_BALANCED);
    groups = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b0110, 4'b1100, 4'b0111, 4'b1110};
    foreach (groups[g]) begin
      automatic route_mode_e value = route_mode_e'(1 + g % 2);
      change_mode(value, g % 3);
      expect_mode($sformatf("written %0d", value), value);
      $display("%s: power-on reset of tiers %b in mode %0d", test_name, groups[g], value);
      fork
        por_tiers(groups[g], MIN_RESET + g);
      join_none
      expect_all_recover($sformatf("por %b", groups[g]));
      wait fork;
      expect_all_leave($sformatf("after por %b", groups[g]));
      expect_mode($sformatf("after por %b", groups[g]), value);
    end

    // A functional reset in the middle of a change leaves two modes until software finishes
    $display("%s: reset in the middle of a mode change", test_name);
    hold = '1;
    wait_cycles(40);
    write_value   = MODE_XYZ;
    write_mode[0] = 1'b1;
    @(posedge clk[0]);
    #1 write_mode[0] = 1'b0;
    pulse_reset(2, MIN_RESET);
    hold = '0;
    hold[0] = 1'b1;
    hold[1] = 1'b1;
    hold[3] = 1'b1;
    expect_all_leave("mid-change reset");
    wait_cycles(40);
    if (mode_match[0] || mode_match[1]) begin
      $display("ERROR mid-change: tiers 0 and 1 agree on modes %0d and %0d", mode[0], mode[1]);
      errors++;
    end
    change_mode(MODE_XYZ, 1);
    expect_mode("mid-change finished", MODE_XYZ);

    // Every tier at once falls back to the reset value
    $display("%s: power-on reset of the whole stack", test_name);
    por_tiers('1, MIN_RESET);
    expect_all_leave("whole-stack por");
    expect_mode("whole-stack por", MODE_BALANCED);
  endtask

  // Short power-on reset pulses of an end tier through the reset sequencer. The far end of the
  // stack must be in recovery before the pulsed tier leaves its link reset.
  task automatic por_pulses();
    for (int unsigned z = 0; z < TIERS; z += TIERS - 1) begin
      for (int unsigned length = 1; length <= 4; length++) begin
        $display("%s: por_n pulse of %0d cycles at tier %0d", test_name, length, z);
        fork
          por_tiers(TIERS'(1) << z, length);
        join_none
        expect_all_recover($sformatf("por pulse %0d/%0d", z, length));
        wait fork;
        expect_all_leave($sformatf("after por pulse %0d/%0d", z, length));
        expect_mode($sformatf("after por pulse %0d/%0d", z, length), MODE_BALANCED);
        wait_cycles(20);
      end
    end
  endtask

  // Power-on of the whole stack with the tiers released in each order and spacing, and the
  // tiles kept busy for a while after each release as link bring-up does. Every tier must leave
  // recovery once and never enter it again, because a second entry aborts what it has injected.
  task automatic poweron_orders();
    int unsigned orders[3][TIERS];
    orders = '{'{0, 1, 2, 3}, '{3, 2, 1, 0}, '{1, 2, 0, 3}};
    for (int o = 0; o < 3; o++) begin
      for (int unsigned gap = 0; gap <= 12; gap += 2) begin
        for (int unsigned bringup = 0; bringup <= 24; bringup += 12) begin
          $display("%s: power-on, order %0d%0d%0d%0d, %0d cycles apart, busy for %0d", test_name,
                   orders[o][0], orders[o][1], orders[o][2], orders[o][3], gap, bringup);
          rst_n = '0;
          por_n = '0;
          quiet = '0;
          wait_cycles(20);
          for (int z = 0; z < TIERS; z++) reentries[z] = 0;
          for (int k = 0; k < TIERS; k++) begin
            automatic int unsigned z = orders[o][k];
            rst_n[z] = 1'b1;
            por_n[z] = 1'b1;
            fork
              begin
                wait_cycles(bringup);
                quiet[z] = 1'b1;
              end
            join_none
            wait_cycles(gap);
          end
          wait fork;
          expect_all_leave($sformatf("power-on %0d/%0d/%0d", o, gap, bringup));
          expect_mode($sformatf("power-on %0d/%0d/%0d", o, gap, bringup), MODE_BALANCED);
          wait_cycles(40);
          for (int z = 0; z < TIERS; z++) begin
            if (reentries[z] != 0) begin
              $display(
                  "ERROR power-on %0d/%0d/%0d: tier %0d entered recovery %0d times after leaving",
                  o, gap, bringup, z, reentries[z]);
              errors++;
            end
          end
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "recover";
    use_seq = $test$plusargs("seq");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "stack";
    errors = 0;
    cycle = 0;
    last_busy = 0;
    last_release = 0;
    rst_n = '0;
    por_n = '0;
    quiet = '1;
    hold = '0;
    write_mode = '0;
    write_value = MODE_BALANCED;

    // Power-up with staggered releases
    $display("%s: staggered power-up", test_name);
    wait_cycles(30);
    for (int z = 0; z < TIERS; z++) begin
      rst_n[z] = 1'b1;
      por_n[z] = 1'b1;
      wait_cycles(7);
    end
    expect_all_leave("power-up");

    // Run the chosen scenario
    case (scenario)
      "stack": stack_resets();
      "exit_race": exit_race();
      "lone_reset": lone_reset();
      "mode_merge": mode_merge();
      "por_pulse": por_pulses();
      "poweron": poweron_orders();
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
