// Register header test

module tb_regs;
  import bn_csr_map_pkg::*;

  longint unsigned expected[string];
  longint unsigned seen[string];
  string test_name;
  int unsigned errors;

  function automatic void expect_value(string name, longint unsigned value);
    expected[name] = value;
  endfunction

  // Fill the expected table from the map the mesh tests use
  function automatic void fill_expected();
    expect_value("BN_NOC_REGS_SIZE", 'h1000);
    expect_value("BN_NOC_ROUTERS_PER_TIER", ROUTERS_PER_TIER);
    expect_value("BN_NOC_ID", REG_ID);
    expect_value("BN_NOC_ID_VALUE", ID_VALUE);
    expect_value("BN_NOC_VERSION", REG_VERSION);
    expect_value("BN_NOC_VERSION_RESET", VERSION_RESET);
    expect_value("BN_NOC_VERSION_MAJOR_SHIFT", 16);
    expect_value("BN_NOC_VERSION_MAJOR_MASK", 'hFFFF_0000);
    expect_value("BN_NOC_VERSION_MINOR_SHIFT", 0);
    expect_value("BN_NOC_VERSION_MINOR_MASK", 'h0000_FFFF);
    expect_value("BN_NOC_GEOMETRY", REG_GEOMETRY);
    expect_value("BN_NOC_GEOMETRY_MESH_X_SHIFT", GEOMETRY_MESH_X_SHIFT);
    expect_value("BN_NOC_GEOMETRY_MESH_X_MASK", GEOMETRY_MESH_X_MASK);
    expect_value("BN_NOC_GEOMETRY_MESH_Y_SHIFT", GEOMETRY_MESH_Y_SHIFT);
    expect_value("BN_NOC_GEOMETRY_MESH_Y_MASK", GEOMETRY_MESH_Y_MASK);
    expect_value("BN_NOC_GEOMETRY_MESH_Z_SHIFT", GEOMETRY_MESH_Z_SHIFT);
    expect_value("BN_NOC_GEOMETRY_MESH_Z_MASK", GEOMETRY_MESH_Z_MASK);
    expect_value("BN_NOC_GEOMETRY_TIER_SHIFT", GEOMETRY_TIER_SHIFT);
    expect_value("BN_NOC_GEOMETRY_TIER_MASK", GEOMETRY_TIER_MASK);
    expect_value("BN_NOC_MODE", REG_MODE);
    expect_value("BN_NOC_MODE_RESET", MODE_RESET);
    expect_value("BN_NOC_MODE_ROUTE_SHIFT", MODE_ROUTE_SHIFT);
    expect_value("BN_NOC_MODE_ROUTE_MASK", MODE_ROUTE_MASK);
    expect_value("BN_NOC_MODE_ROUTE_BALANCED", ROUTE_BALANCED);
    expect_value("BN_NOC_MODE_ROUTE_CONVENTIONAL", ROUTE_CONVENTIONAL);
    expect_value("BN_NOC_MODE_ROUTE_XYZ", ROUTE_XYZ);
    expect_value("BN_NOC_MODE_SEL_SHIFT", MODE_SEL_SHIFT);
    expect_value("BN_NOC_MODE_SEL_MASK", MODE_SEL_MASK);
    expect_value("BN_NOC_MODE_SEL_COST", SEL_COST);
    expect_value("BN_NOC_MODE_SEL_BUFFER", SEL_BUFFER);
    expect_value("BN_NOC_HOLD", REG_HOLD);
    expect_value("BN_NOC_HOLD_RESET", 0);
    expect_value("BN_NOC_HOLD_INJECT_MASK", HOLD_INJECT_MASK);
    expect_value("BN_NOC_COST_CFG", REG_COST_CFG);
    expect_value("BN_NOC_COST_CFG_RESET", COST_CFG_RESET);
    expect_value("BN_NOC_COST_CFG_DECAY_SHIFT_SHIFT", COST_CFG_DECAY_SHIFT_SHIFT);
    expect_value("BN_NOC_COST_CFG_DECAY_SHIFT_MASK", COST_CFG_DECAY_SHIFT_MASK);
    expect_value("BN_NOC_COST_CFG_CLAMP_SHIFT", COST_CFG_CLAMP_SHIFT);
    expect_value("BN_NOC_COST_CFG_CLAMP_MASK", COST_CFG_CLAMP_MASK);
    expect_value("BN_NOC_COST_CFG_HYST_SHIFT", COST_CFG_HYST_SHIFT);
    expect_value("BN_NOC_COST_CFG_HYST_MASK", COST_CFG_HYST_MASK);
    expect_value("BN_NOC_GATE_THRESHOLD", REG_GATE_THRESHOLD);
    expect_value("BN_NOC_GATE_THRESHOLD_RESET", GATE_THRESHOLD_RESET);
    expect_value("BN_NOC_GATE_THRESHOLD_MASK", GATE_THRESHOLD_MASK);
    expect_value("BN_NOC_OFF_THRESHOLD", REG_OFF_THRESHOLD);
    expect_value("BN_NOC_OFF_THRESHOLD_RESET", OFF_THRESHOLD_RESET);
    expect_value("BN_NOC_OFF_THRESHOLD_MASK", OFF_THRESHOLD_MASK);
    expect_value("BN_NOC_STATUS", REG_STATUS);
    expect_value("BN_NOC_STATUS_HELD_MASK", STATUS_HELD_MASK);
    expect_value("BN_NOC_STATUS_IDLE_MASK", STATUS_IDLE_MASK);
    expect_value("BN_NOC_STATUS_ALL_HELD_IDLE_MASK", STATUS_ALL_HELD_IDLE_MASK);
    expect_value("BN_NOC_STATUS_RECOVER_MASK", STATUS_RECOVER_MASK);
    expect_value("BN_NOC_STATUS_MODE_HOLD_MASK", STATUS_MODE_HOLD_MASK);
    expect_value("BN_NOC_PWR_STATE", REG_PWR_STATE);
    expect_value("BN_NOC_PWR_ACTIVE", 0);
    expect_value("BN_NOC_PWR_GATED", 1);
    expect_value("BN_NOC_PWR_OFF", 2);
    expect_value("BN_NOC_PWR_WAKING", 3);
    expect_value("BN_NOC_DECERR_COUNT", REG_DECERR_COUNT);
    expect_value("BN_NOC_POISON_COUNT", REG_POISON_COUNT);
    expect_value("BN_NOC_STALE_COUNT", REG_STALE_COUNT);
    for (int t = 0; t < int'(ROUTERS_PER_TIER); t++) begin
      expect_value($sformatf("BN_NOC_PWR_STATE_SHIFT(%0d)", t), 2 * t);
      expect_value($sformatf("BN_NOC_PWR_STATE_MASK(%0d)", t), 64'(3) << (2 * t));
      expect_value($sformatf("BN_NOC_ROUTED_FLITS(%0d)", t), routed_flits(t));
      expect_value($sformatf("BN_NOC_SLEEP_CYCLES(%0d)", t), sleep_cycles(t));
    end
  endfunction

  function automatic void error(string msg);
    if (errors == 0) $display("TEST FAILED %s: %s", test_name, msg);
    else $display("ERROR: %s", msg);
    errors++;
  endfunction

  initial begin
    int fd;
    int status;
    string dir;
    string cmd;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs_header";
    errors = 0;
    fill_expected();
    $display("test %s: %0d header values expected", test_name, expected.size());

    // Compile the header as C and dump every macro
    cmd = {
      "d=${BN_ROOT:-$PWD}; while [ ! -f \"$d/include/bn_noc_regs.h\" ] && [ \"$d\" != / ]; ",
      "do d=$(dirname \"$d\"); done; ",
      "gcc -std=c99 -Wall -Wextra -Werror -pedantic -o regs_dump \"$d/dv/unit/regs/regs_dump.c\" ",
      "&& ./regs_dump > regs_dump.txt"
    };
    $display("compiling the header with gcc");
    status = $system(cmd);
    if (status != 0) begin
      error($sformatf("gcc or the dump program failed with status %0d", status));
      $finish;
    end

    // Read the dump and compare
    fd = $fopen("regs_dump.txt", "r");
    if (fd == 0) begin
      error("regs_dump.txt not written");
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      string name;
      longint unsigned value;
      if ($fscanf(fd, "%s %d\n", name, value) != 2) break;
      seen[name] = value;
    end
    $fclose(fd);
    $display("read %0d header values", seen.size());
    foreach (expected[name]) begin
      if (!seen.exists(name)) error($sformatf("%s missing from the dump", name));
      else if (seen[name] != expected[name])
        error($sformatf("%s is %0h in the header, %0h in the map", name, seen[name], expected[name]
              ));
    end
    foreach (seen[name]) if (!expected.exists(name)) error($sformatf("%s not in the map", name));
    if (errors == 0) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
