// Mesh scenarios: csr

  // Expected counts, kept from the requests accepted at the initiator ports
  bit csr_count_on;
  longint unsigned csr_routed[N];
  longint unsigned csr_routed_total;
  int unsigned csr_decerr[MESH_Z];

  // Port index of a node address {z, y, x}
  function automatic int unsigned csr_port_of(int unsigned id);
    return (id >> (2 * COORD_W)) * T + ((id >> COORD_W) % (1 << COORD_W)) * MESH_X
        + id % (1 << COORD_W);
  endfunction

  // Add F flits at every router of the XYZ path from port a to port b
  function automatic void csr_add_path(int unsigned a, int unsigned b, int unsigned flits);
    int x;
    int y;
    int z;
    int bx;
    int by;
    int bz;
    x  = int'(a % MESH_X);
    y  = int'((a / MESH_X) % MESH_Y);
    z  = int'(a / T);
    bx = int'(b % MESH_X);
    by = int'((b / MESH_X) % MESH_Y);
    bz = int'(b / T);
    forever begin
      csr_routed[z*T+y*MESH_X+x] += 64'(flits);
      csr_routed_total += 64'(flits);
      if (x != bx) x += (bx > x) ? 1 : -1;
      else if (y != by) y += (by > y) ? 1 : -1;
      else if (z != bz) z += (bz > z) ? 1 : -1;
      else break;
    end
  endfunction

  // Account one accepted request: NI errors stay local, the rest cross the network both ways
  function automatic void csr_note_request(int unsigned n, bit write, addr_t addr,
                                           int unsigned len);
    int unsigned dst;
    if (!model.mapped(addr)) begin
      csr_decerr[n/T]++;
      return;
    end
    if (len > MAX_BEATS - 1) return;
    dst = csr_port_of(model.target(addr));
    csr_add_path(n, dst, write ? len + 2 : 1);
    csr_add_path(dst, n, write ? 1 : len + 2);
  endfunction

  for (genvar n = 0; n < N; n++) begin : g_csr_mon
    always @(posedge clk[n/T]) begin
      if (csr_count_on && s_arvalid[n] && s_arready[n])
        csr_note_request(n, 1'b0, s_araddr[n], int'(s_arlen[n]));
      if (csr_count_on && s_awvalid[n] && s_awready[n])
        csr_note_request(n, 1'b1, s_awaddr[n], int'(s_awlen[n]));
    end
  end

  function automatic void csr_clear_expected();
    for (int n = 0; n < int'(N); n++) csr_routed[n] = 0;
    for (int z = 0; z < int'(MESH_Z); z++) csr_decerr[z] = 0;
    csr_routed_total = 0;
  endfunction

  // Register checks
  task automatic csr_expect(int tier, logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    bit err;
    apb_read(tier, addr, data, err);
    check(!err && data == expected, $sformatf(
          "tier %0d %s (%03h) reads %08h%s, %08h expected", tier, what, addr, data,
          err ? " with PSLVERR" : "", expected));
  endtask

  task automatic csr_expect_error(int tier, bit write, logic [11:0] addr, logic [31:0] data,
                                  logic [3:0] strb, string what);
    logic [31:0] rdata;
    bit err;
    apb_access(tier, write, addr, data, strb, rdata, err);
    check(err, $sformatf("tier %0d %s at %03h answers PSLVERR", tier, what, addr));
  endtask

  task automatic csr_read_value(int tier, logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_read(tier, addr, data, err);
    check(!err, $sformatf("tier %0d read of %03h answers OKAY", tier, addr));
  endtask

  function automatic logic [31:0] csr_geometry(int tier);
    return bn_csr_map_pkg::geometry_value(MESH_X, MESH_Y, MESH_Z, tier);
  endfunction

  // Every named register at its reset value; STATUS of an idle, unheld tier shows IDLE only
  task automatic csr_check_reset_values(int tier, logic [31:0] mode);
    bn_csr_map_pkg::reg_t regs[$];
    bn_csr_map_pkg::named_regs(regs);
    foreach (regs[i]) begin
      logic [31:0] expected;
      if (regs[i].name == "PWR_STATE") continue;
      expected = regs[i].reset;
      if (regs[i].name == "GEOMETRY") expected = csr_geometry(tier);
      if (regs[i].name == "STATUS") expected = bn_csr_map_pkg::STATUS_IDLE_MASK;
      if (regs[i].name == "MODE") expected = mode;
      csr_expect(tier, regs[i].offset, expected, {regs[i].name, " reset value"});
    end
  endtask

  task automatic csr_clear_counters(int tier);
    apb_write_ok(tier, bn_csr_map_pkg::REG_DECERR_COUNT, 32'h0);
    apb_write_ok(tier, bn_csr_map_pkg::REG_POISON_COUNT, 32'h0);
    apb_write_ok(tier, bn_csr_map_pkg::REG_STALE_COUNT, 32'hFFFF_FFFF);
    for (int t = 0; t < int'(T); t++) begin
      apb_write_ok(tier, bn_csr_map_pkg::routed_flits(t), 32'h1234_5678);
      apb_write_ok(tier, bn_csr_map_pkg::sleep_cycles(t), 32'h0);
    end
  endtask

  // Compare ROUTED_FLITS per router in XYZ mode, and their sum in every mode
  task automatic csr_check_routed(bit per_router);
    longint unsigned sum;
    sum = 0;
    for (int z = 0; z < int'(MESH_Z); z++) begin
      for (int t = 0; t < int'(T); t++) begin
        logic [31:0] value;
        csr_read_value(z, bn_csr_map_pkg::routed_flits(t), value);
        sum += 64'(value);
        if (per_router)
          check(64'(value) == csr_routed[z*T+t], $sformatf(
                "tier %0d ROUTED_FLITS[%0d] %0d, %0d expected from the XYZ paths", z, t, value,
                csr_routed[z*T+t]));
      end
    end
    check(sum == csr_routed_total, $sformatf(
          "ROUTED_FLITS sum %0d, %0d expected from the minimal paths", sum, csr_routed_total));
  endtask

  task automatic csr_check_event_counts(bit expect_quiet);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      csr_expect(z, bn_csr_map_pkg::REG_DECERR_COUNT, csr_decerr[z], "DECERR_COUNT");
      if (expect_quiet) begin
        csr_expect(z, bn_csr_map_pkg::REG_POISON_COUNT, 32'h0, "POISON_COUNT without a reset");
        csr_expect(z, bn_csr_map_pkg::REG_STALE_COUNT, 32'h0, "STALE_COUNT without a reset");
      end
    end
  endtask

  // SLEEP_CYCLES can never exceed the cycles since it was cleared
  task automatic csr_check_sleep(longint unsigned since);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      for (int t = 0; t < int'(T); t++) begin
        logic [31:0] value;
        longint unsigned bound;
        csr_read_value(z, bn_csr_map_pkg::sleep_cycles(t), value);
        bound = cycle - since + 4;
        check(64'(value) <= bound, $sformatf(
              "tier %0d SLEEP_CYCLES[%0d] %0d within the %0d cycles since clear", z, t, value,
              bound));
      end
    end
  endtask

  // Traffic on every node, counted from the first accepted request
  task automatic csr_counted_traffic(int unsigned quota);
    csr_clear_expected();
    csr_count_on = 1'b1;
    start_traffic(quota, '1);
    wait_done();
    wait_cycles(50);
    csr_count_on = 1'b0;
  endtask

  // Directed unmapped requests from one node of each tier, beyond the window and beyond the mesh
  task automatic csr_directed_decerr();
    for (int z = 0; z < int'(MESH_Z); z++) begin
      int unsigned node;
      node = node_id(z * T + T - 1);
      for (int k = 0; k <= z; k++) run_txn(node, make_read(32'h0000_1000 + 32'(64 * k), k, 0));
      run_txn(node, make_write(MAP_BASE + (addr_t'(MESH_X) << SLICE_OFFSET_W), 5, 0));
      run_txn(node, make_read(32'h4000_0000, 6, 3));
      csr_decerr[z] += z + 3;
    end
  endtask

  // Write back to back from the first edge after a reset until one is accepted
  task automatic csr_first_write(int tier, logic [11:0] addr, logic [31:0] value, string what);
    int unsigned tries;
    bit err;
    tries = 0;
    do begin
      apb_write(tier, addr, value, err);
      tries++;
    end while (err && tries < 64);
    check(!err, $sformatf("tier %0d %s accepted after %0d back-to-back tries", tier, what, tries));
    csr_expect(tier, addr, value, {what, " kept from the first accepted write"});
  endtask

  // Reset tiers in mask while their register ports are used, then write in the first cycle
  task automatic csr_reset_with_access(logic [MESH_Z-1:0] mask, bit use_por, int unsigned offset,
                                       int first_tier);
    fork
      pulse_reset(mask, use_por, 60);
      begin
        logic [31:0] data;
        bit err;
        wait_cycles(12);
        for (int z = 0; z < int'(MESH_Z); z++) begin
          if (!mask[z]) continue;
          apb_read(z, bn_csr_map_pkg::REG_ID, data, err);
          check(err && data == 32'h0, $sformatf(
                "tier %0d ID read in reset answers PSLVERR with 0 (%0d, %08h)", z, err, data));
          apb_write(z, bn_csr_map_pkg::REG_GATE_THRESHOLD, 32'h0000_0777, err);
          check(err, $sformatf("tier %0d write in reset answers PSLVERR", z));
        end
        for (int z = 0; z < int'(MESH_Z); z++) begin
          if (mask[z]) continue;
          apb_read(z, bn_csr_map_pkg::REG_STATUS, data, err);
          check(!err && (data & bn_csr_map_pkg::STATUS_RECOVER_MASK) != 0, $sformatf(
                "tier %0d STATUS %08h shows RECOVER while tier mask %b is in reset", z, data,
                mask));
        end
      end
    join
    repeat (offset) @(posedge clk[first_tier]);
    csr_first_write(first_tier, bn_csr_map_pkg::REG_HOLD, 32'h1, "HOLD written after reset");
    apb_write_ok(first_tier, bn_csr_map_pkg::REG_HOLD, 32'h0);
    wait_cycles(plusarg_uint("recover_wait", 600));
  endtask

  // Sticky and plain registers across the four kinds of reset
  task automatic csr_check_resets();
    logic [31:0] cost[MESH_Z];
    logic [31:0] gate[MESH_Z];
    logic [31:0] off[MESH_Z];
    logic [31:0] running;
    int k;
    k = int'(plusarg_uint("reset_tier", 1));
    running = bn_csr_map_pkg::mode_value(bn_csr_map_pkg::ROUTE_CONVENTIONAL,
                                         bn_csr_map_pkg::SEL_BUFFER);

    // Give every tier its own sticky values
    set_mode_all(bn_csr_map_pkg::ROUTE_CONVENTIONAL, bn_csr_map_pkg::SEL_BUFFER);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      cost[z] = 32'h0002_2003 + 32'(z);
      gate[z] = 32'h0000_0020 + 32'(z);
      off[z]  = 32'h0000_2000 + 32'(z);
      apb_write_ok(z, bn_csr_map_pkg::REG_COST_CFG, cost[z]);
      apb_write_ok(z, bn_csr_map_pkg::REG_GATE_THRESHOLD, gate[z]);
      apb_write_ok(z, bn_csr_map_pkg::REG_OFF_THRESHOLD, off[z]);
    end

    // rst_n of one tier keeps its sticky registers and clears its counters
    csr_counted_traffic(5);
    $display("%0t: rst_n of tier %0d alone", $time, k);
    csr_reset_with_access(MESH_Z'(1) << k, 1'b0, 0, k);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      csr_expect(z, bn_csr_map_pkg::REG_MODE, running, "MODE after rst_n of one tier");
      csr_expect(z, bn_csr_map_pkg::REG_COST_CFG, cost[z], "COST_CFG after rst_n of one tier");
      csr_expect(z, bn_csr_map_pkg::REG_GATE_THRESHOLD, gate[z], "GATE_THRESHOLD after rst_n");
      csr_expect(z, bn_csr_map_pkg::REG_OFF_THRESHOLD, off[z], "OFF_THRESHOLD after rst_n");
    end
    for (int t = 0; t < int'(T); t++)
      csr_expect(k, bn_csr_map_pkg::routed_flits(t), 32'h0, "ROUTED_FLITS after rst_n");
    csr_expect(k, bn_csr_map_pkg::REG_DECERR_COUNT, 32'h0, "DECERR_COUNT after rst_n");

    // por_n of one tier returns its own sticky registers and adopts the running route, not SEL
    $display("%0t: por_n of tier %0d alone", $time, k);
    csr_reset_with_access(MESH_Z'(1) << k, 1'b1, 1, k);
    cost[k] = bn_csr_map_pkg::COST_CFG_RESET;
    gate[k] = bn_csr_map_pkg::GATE_THRESHOLD_RESET;
    off[k]  = bn_csr_map_pkg::OFF_THRESHOLD_RESET;
    for (int z = 0; z < int'(MESH_Z); z++) begin
      csr_expect(z, bn_csr_map_pkg::REG_MODE,
                 z == k ? running & bn_csr_map_pkg::MODE_ROUTE_MASK : running,
                 "MODE after por_n of one tier");
      csr_expect(z, bn_csr_map_pkg::REG_COST_CFG, cost[z], "COST_CFG after por_n of one tier");
      csr_expect(z, bn_csr_map_pkg::REG_GATE_THRESHOLD, gate[z], "GATE_THRESHOLD after por_n");
      csr_expect(z, bn_csr_map_pkg::REG_OFF_THRESHOLD, off[z], "OFF_THRESHOLD after por_n");
    end

    // rst_n of every tier keeps every sticky register
    $display("%0t: rst_n of every tier", $time);
    csr_reset_with_access('1, 1'b0, 0, 0);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      csr_expect(z, bn_csr_map_pkg::REG_MODE,
                 z == k ? running & bn_csr_map_pkg::MODE_ROUTE_MASK : running,
                 "MODE after rst_n of every tier");
      csr_expect(z, bn_csr_map_pkg::REG_COST_CFG, cost[z], "COST_CFG after rst_n of every tier");
      csr_expect(z, bn_csr_map_pkg::REG_GATE_THRESHOLD, gate[z], "GATE_THRESHOLD after rst_n");
      csr_expect(z, bn_csr_map_pkg::REG_OFF_THRESHOLD, off[z], "OFF_THRESHOLD after rst_n");
      csr_expect(z, bn_csr_map_pkg::REG_HOLD, 32'h0, "HOLD after rst_n of every tier");
    end

    // por_n of every tier returns every register to its reset value
    $display("%0t: por_n of every tier", $time);
    csr_reset_with_access('1, 1'b1, 1, int'(MESH_Z) - 1);
    for (int z = 0; z < int'(MESH_Z); z++)
      csr_check_reset_values(z, bn_csr_map_pkg::MODE_RESET);
  endtask

  // Read and write every field, and every PSLVERR case of an idle network
  task automatic run_csr_access();
    bn_csr_map_pkg::reg_t regs[$];
    logic [11:0] undefined[$];
    logic [31:0] patterns[4];
    logic [31:0] data;
    longint unsigned sleep_since;
    bn_axi_txn held;
    int unsigned far;

    wait_cycles(plusarg_uint("start_delay", 300));
    bn_csr_map_pkg::named_regs(regs);

    // Reset values after power-on
    $display("%0t: reset values", $time);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      csr_check_reset_values(z, bn_csr_map_pkg::MODE_RESET);
      for (int t = 0; t < int'(T); t++)
        csr_expect(z, bn_csr_map_pkg::routed_flits(t), 32'h0, "ROUTED_FLITS after power-on");
    end

    // Undefined addresses
    $display("%0t: undefined addresses", $time);
    undefined = '{12'h00C, 12'h018, 12'h01C, 12'h02C, 12'h038, 12'h03C, 12'h04C, 12'h0FC,
                  12'h200, 12'h7FC, 12'hFFC};
    for (int t = int'(T); t < int'(bn_csr_map_pkg::ROUTERS_PER_TIER); t++) begin
      undefined.push_back(bn_csr_map_pkg::routed_flits(t));
      undefined.push_back(bn_csr_map_pkg::sleep_cycles(t));
    end
    foreach (undefined[i]) begin
      logic [31:0] rdata;
      bit err;
      apb_read(0, undefined[i], rdata, err);
      check(err && rdata == 32'h0, $sformatf(
            "undefined %03h reads PSLVERR with 0 (%0d, %08h)", undefined[i], err, rdata));
      csr_expect_error(int'(MESH_Z) - 1, 1'b1, undefined[i], 32'hFFFF_FFFF, 4'hF,
                       "write to an undefined address");
    end

    // Misaligned addresses and partial strobes change nothing
    $display("%0t: misaligned and partial writes", $time);
    for (int b = 1; b < 4; b++) begin
      begin
        logic [31:0] rdata;
        bit err;
        apb_read(0, bn_csr_map_pkg::REG_ID + 12'(b), rdata, err);
        check(err && rdata == 32'h0, $sformatf("misaligned read at %03h answers PSLVERR with 0",
                                               bn_csr_map_pkg::REG_ID + 12'(b)));
      end
      csr_expect_error(0, 1'b1, bn_csr_map_pkg::REG_HOLD + 12'(b), 32'h1, 4'hF,
                       "misaligned write");
      csr_expect_error(1, 1'b1, bn_csr_map_pkg::REG_COST_CFG + 12'(b), 32'h0, 4'hF,
                       "misaligned write");
    end
    for (int s = 0; s < 15; s++) begin
      csr_expect_error(0, 1'b1, bn_csr_map_pkg::REG_HOLD, 32'h1, 4'(s), "partial-strobe write");
      csr_expect_error(1, 1'b1, bn_csr_map_pkg::REG_GATE_THRESHOLD, 32'h0, 4'(s),
                       "partial-strobe write");
    end
    csr_expect(0, bn_csr_map_pkg::REG_HOLD, 32'h0, "HOLD after refused writes");
    csr_expect(1, bn_csr_map_pkg::REG_COST_CFG, bn_csr_map_pkg::COST_CFG_RESET,
               "COST_CFG after refused writes");
    csr_expect(1, bn_csr_map_pkg::REG_GATE_THRESHOLD, bn_csr_map_pkg::GATE_THRESHOLD_RESET,
               "GATE_THRESHOLD after refused writes");

    // Read-only registers refuse writes
    $display("%0t: read-only registers", $time);
    foreach (regs[i]) begin
      if (regs[i].access != bn_csr_map_pkg::ACC_RO) continue;
      csr_expect_error(2 % int'(MESH_Z), 1'b1, regs[i].offset, 32'hFFFF_FFFF, 4'hF,
                       {"write to read-only ", regs[i].name});
    end
    csr_expect(2 % int'(MESH_Z), bn_csr_map_pkg::REG_ID, bn_csr_map_pkg::ID_VALUE,
               "ID after a write");
    csr_expect(2 % int'(MESH_Z), bn_csr_map_pkg::REG_VERSION, bn_csr_map_pkg::VERSION_RESET,
               "VERSION after a write");
    csr_expect(2 % int'(MESH_Z), bn_csr_map_pkg::REG_GEOMETRY, csr_geometry(2 % int'(MESH_Z)),
               "GEOMETRY after a write");

    // Every field of the writable registers, in every tier
    $display("%0t: writable fields", $time);
    patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
    for (int z = 0; z < int'(MESH_Z); z++) begin
      foreach (regs[i]) begin
        if (regs[i].access != bn_csr_map_pkg::ACC_RW || regs[i].name == "MODE") continue;
        foreach (patterns[p]) begin
          apb_write_ok(z, regs[i].offset, patterns[p]);
          csr_expect(z, regs[i].offset, patterns[p] & regs[i].mask, {regs[i].name, " read back"});
        end
        apb_write_ok(z, regs[i].offset, regs[i].reset);
      end
    end

    // HOLD in one tier, then in all of them
    $display("%0t: injection hold and status", $time);
    apb_write_ok(0, bn_csr_map_pkg::REG_HOLD, 32'h1);
    wait_cycles(20);
    csr_expect(0, bn_csr_map_pkg::REG_STATUS, 32'h3, "STATUS with only this tier held");
    csr_expect(1, bn_csr_map_pkg::REG_STATUS, 32'h2, "STATUS with another tier held");
    csr_expect_error(0, 1'b1, bn_csr_map_pkg::REG_MODE, 32'h0, 4'hF,
                     "MODE write with one tier held");
    for (int z = 1; z < int'(MESH_Z) - 1; z++) apb_write_ok(z, bn_csr_map_pkg::REG_HOLD, 32'h1);
    wait_cycles(20);
    csr_expect_error(0, 1'b1, bn_csr_map_pkg::REG_MODE, 32'h0, 4'hF,
                     "MODE write with the last tier not held");
    apb_write_ok(int'(MESH_Z) - 1, bn_csr_map_pkg::REG_HOLD, 32'h1);
    wait_all_held_idle(200);
    for (int z = 0; z < int'(MESH_Z); z++)
      csr_expect(z, bn_csr_map_pkg::REG_STATUS, 32'h7, "STATUS with every tier held and idle");

    // MODE: every legal value, the refused ROUTE = 3 and reserved bits
    $display("%0t: MODE fields", $time);
    for (int r = 0; r < 3; r++) begin
      for (int s = 0; s < 2; s++) begin
        for (int z = 0; z < int'(MESH_Z); z++)
          apb_write_ok(z, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::mode_value(r, s));
        for (int z = 0; z < int'(MESH_Z); z++)
          csr_expect(z, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::mode_value(r, s),
                     "MODE read back");
      end
    end
    csr_expect_error(1, 1'b1, bn_csr_map_pkg::REG_MODE, 32'h0000_0013, 4'hF,
                     "MODE write with ROUTE = 3");
    csr_expect_error(1, 1'b1, bn_csr_map_pkg::REG_MODE, 32'h0000_0003, 4'hF,
                     "MODE write with ROUTE = 3");
    csr_expect_error(1, 1'b1, bn_csr_map_pkg::REG_MODE, 32'h0000_0000, 4'h7,
                     "MODE write with a partial strobe");
    csr_expect(1, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::mode_value(2, 1),
               "MODE after refused writes");
    for (int z = 0; z < int'(MESH_Z); z++)
      apb_write_ok(z, bn_csr_map_pkg::REG_MODE, 32'hFFFF_FFEE);
    for (int z = 0; z < int'(MESH_Z); z++)
      csr_expect(z, bn_csr_map_pkg::REG_MODE, 32'h0000_0002, "MODE with reserved bits written");
    for (int z = 0; z < int'(MESH_Z); z++)
      apb_write_ok(z, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::MODE_RESET);
    for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_HOLD, 32'h0);
    wait_cycles(20);
    csr_expect_error(2 % int'(MESH_Z), 1'b1, bn_csr_map_pkg::REG_MODE, 32'h0, 4'hF,
                     "MODE write with no tier held");
    csr_expect(2 % int'(MESH_Z), bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::MODE_RESET,
               "MODE after the refused write");

    // A MODE write while a held network still has a write at a slice
    $display("%0t: MODE write while the network is busy", $time);
    far = node_id(N - 1);
    slice_hold_req[far] = 1'b1;
    held = make_write(node_addr(far, 32'h0000_3000), 2, 3);
    directed_q[node_id(0)].push_back(held);
    wait_cycles(150);
    for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_HOLD, 32'h1);
    wait_cycles(50);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      csr_read_value(z, bn_csr_map_pkg::REG_STATUS, data);
      check((data & bn_csr_map_pkg::STATUS_ALL_HELD_IDLE_MASK) == 0, $sformatf(
            "tier %0d STATUS %08h without ALL_HELD_IDLE while a write waits at a slice", z, data));
      csr_expect_error(z, 1'b1, bn_csr_map_pkg::REG_MODE, 32'h0, 4'hF,
                       "MODE write while the network is busy");
      csr_expect(z, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::MODE_RESET,
                 "MODE after the refused write");
    end
    slice_hold_req[far] = 1'b0;
    while (held.t_end == 0) @(posedge clk[0]);
    check(held.resp[0] == RESP_OKAY, "held write answered OKAY");
    wait_all_held_idle(200);
    for (int z = 0; z < int'(MESH_Z); z++)
      apb_write_ok(z, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::MODE_RESET);
    for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_HOLD, 32'h0);

    // Counters against the testbench's own counts, XYZ paths per router
    $display("%0t: counters", $time);
    set_mode_all(bn_csr_map_pkg::ROUTE_XYZ, bn_csr_map_pkg::SEL_BUFFER);
    sleep_since = cycle;
    for (int z = 0; z < int'(MESH_Z); z++) csr_clear_counters(z);
    csr_counted_traffic(plusarg_uint("quota", 10));
    csr_directed_decerr();
    csr_check_routed(1'b1);
    csr_check_event_counts(1'b1);
    csr_check_sleep(sleep_since);

    // A partial clear is refused, a full one clears
    for (int z = 0; z < int'(MESH_Z); z++) begin
      logic [31:0] counted;
      csr_read_value(z, bn_csr_map_pkg::routed_flits(0), counted);
      check(counted != 0, $sformatf("tier %0d ROUTED_FLITS[0] counted traffic", z));
      csr_expect_error(z, 1'b1, bn_csr_map_pkg::routed_flits(0), 32'h0, 4'h3,
                       "partial-strobe counter clear");
      csr_expect(z, bn_csr_map_pkg::routed_flits(0), counted, "ROUTED_FLITS after refused clear");
      csr_expect_error(z, 1'b1, bn_csr_map_pkg::REG_DECERR_COUNT, 32'h0, 4'h1,
                       "partial-strobe counter clear");
      csr_expect(z, bn_csr_map_pkg::REG_DECERR_COUNT, csr_decerr[z],
                 "DECERR_COUNT after refused clear");
      csr_clear_counters(z);
      for (int t = 0; t < int'(T); t++)
        csr_expect(z, bn_csr_map_pkg::routed_flits(t), 32'h0, "ROUTED_FLITS after clear");
      csr_expect(z, bn_csr_map_pkg::REG_DECERR_COUNT, 32'h0, "DECERR_COUNT after clear");
    end

    // Resets, with accesses in reset and in the first cycle after
    csr_check_resets();

    // Traffic still runs after every reset
    csr_counted_traffic(5);
    csr_check_routed(1'b0);
  endtask

  // Random traffic in one mode, with every counter checked
  task automatic run_csr_counters();
    int unsigned route;
    int unsigned sel;
    longint unsigned sleep_since;
    route = plusarg_uint("route", 0);
    sel   = plusarg_uint("sel", 0);
    wait_cycles(plusarg_uint("start_delay", 300));
    set_mode_all(route, sel);
    for (int z = 0; z < int'(MESH_Z); z++)
      csr_expect(z, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::mode_value(route, sel), "MODE set");
    sleep_since = cycle;
    for (int z = 0; z < int'(MESH_Z); z++) csr_clear_counters(z);
    csr_counted_traffic(plusarg_uint("quota", 40));
    csr_check_routed(route == bn_csr_map_pkg::ROUTE_XYZ);
    csr_check_event_counts(1'b1);
    csr_check_sleep(sleep_since);
  endtask

  // Mode changes under traffic: every ordered pair of routing modes, both selections
  task automatic run_csr_mode_change();
    int unsigned routes[7];
    int unsigned quota;
    routes = '{0, 2, 1, 0, 1, 2, 0};
    quota  = plusarg_uint("quota", 8);
    wait_cycles(plusarg_uint("start_delay", 300));

    // A MODE write under traffic without the hold is refused
    start_traffic(quota, '1);
    wait_cycles(100);
    csr_expect_error(0, 1'b1, bn_csr_map_pkg::REG_MODE, 32'h0, 4'hF, "MODE write under traffic");
    csr_expect(0, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::MODE_RESET,
               "MODE after the refused write");

    for (int step = 1; step < 7; step++) begin
      int unsigned sel;
      sel = step % 2;
      start_traffic(quota, '1);
      wait_cycles(plusarg_uint("change_after", 150));
      set_mode_all(routes[step], sel);
      for (int z = 0; z < int'(MESH_Z); z++)
        csr_expect(z, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::mode_value(routes[step], sel),
                   $sformatf("MODE after change %0d", step));
      check(sb.errors == 0, $sformatf("scoreboard clean after mode change %0d", step));
    end
    start_traffic(quota, '1);
    wait_done();
  endtask

  // A lone reset of one tier while the others run a mode other than the reset value
  task automatic run_csr_mode_merge();
    int unsigned k;
    bit use_por;
    logic [31:0] running;
    bit watching;
    bit wrong_mode;
    logic [1:0] seen_mode;
    seen_mode = 2'd0;
    k = plusarg_uint("reset_tier", 1);
    use_por = plusarg_uint("use_por", 1) != 0;
    running = bn_csr_map_pkg::mode_value(plusarg_uint("route", 0), plusarg_uint("sel", 0));
    wait_cycles(plusarg_uint("start_delay", 300));
    set_mode_all(plusarg_uint("route", 0), plusarg_uint("sel", 0));

    // The reset tier sends ROUTE 3 or the running mode, never its own reset value
    watching = 1'b0;
    wrong_mode = 1'b0;
    fork
      begin
        start_traffic(plusarg_uint("quota", 20), '1);
        wait_cycles(plusarg_uint("reset_at", 150));
        pulse_reset(MESH_Z'(1) << k, use_por, 30);
        repeat (4) @(posedge clk[k]);
        watching = 1'b1;
        start_traffic(plusarg_uint("quota", 20), '1);
        wait_done();
        watching = 1'b0;
      end
      begin
        while (!watching) @(posedge clk[k]);
        while (watching) begin
          bond_tier_t up;
          bond_tier_t down;
          up   = bond_tier_t'(up_tier_o[k]);
          down = bond_tier_t'(down_tier_o[k]);
          if (!wrong_mode && ((up.mode != running[1:0] && up.mode != 2'd3)
              || (down.mode != running[1:0] && down.mode != 2'd3))) begin
            wrong_mode = 1'b1;
            seen_mode  = (up.mode != running[1:0]) ? up.mode : down.mode;
          end
          @(posedge clk[k]);
        end
      end
    join
    check(!wrong_mode, $sformatf(
          "tier %0d sent only ROUTE 3 or the running route %0d after its reset (saw %0d)", k,
          running[1:0], seen_mode));
    for (int z = 0; z < int'(MESH_Z); z++)
      csr_expect(z, bn_csr_map_pkg::REG_MODE,
                 (use_por && z == int'(k)) ? running & bn_csr_map_pkg::MODE_ROUTE_MASK : running,
                 "MODE after the lone reset");
    begin
      bond_tier_t sent;
      sent = bond_tier_t'(up_tier_o[k]);
      check(sent.mode == running[1:0], "reset tier sends the running route over the bond");
    end
  endtask

  // A tier reset in the middle of a mode change stays held until the change is run again
  task automatic run_csr_mode_reset_mid();
    int unsigned k;
    logic [31:0] status;
    k = plusarg_uint("reset_tier", 2);
    wait_cycles(plusarg_uint("start_delay", 300));
    set_mode_all(bn_csr_map_pkg::ROUTE_XYZ, bn_csr_map_pkg::SEL_BUFFER);
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_cycles(100);
    for (int z = 0; z < int'(MESH_Z); z++) apb_write_ok(z, bn_csr_map_pkg::REG_HOLD, 32'h1);
    wait_all_held_idle(2000);
    for (int z = 0; z < int'(k); z++)
      apb_write_ok(z, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::mode_value(1, 0));
    pulse_reset(MESH_Z'(1) << k, 1'b0, 30);
    wait_cycles(plusarg_uint("recover_wait", 600));
    csr_expect(k, bn_csr_map_pkg::REG_HOLD, 32'h0, "HOLD after rst_n in a mode change");
    csr_expect(k, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::mode_value(2, 1),
               "MODE kept by rst_n in a mode change");
    apb_read_ok(k, bn_csr_map_pkg::REG_STATUS, status);
    check((status & bn_csr_map_pkg::STATUS_MODE_HOLD_MASK) != 0, $sformatf(
          "tier %0d STATUS %08h shows MODE_HOLD while the stack disagrees", k, status));
    set_mode_all(1, 0);
    for (int z = 0; z < int'(MESH_Z); z++)
      csr_expect(z, bn_csr_map_pkg::REG_MODE, bn_csr_map_pkg::mode_value(1, 0),
                 "MODE after the repeated change");
    start_traffic(plusarg_uint("quota", 10), '1);
    wait_done();
  endtask

  // A response held at its slice across a reset arrives stale at its initiator
  task automatic run_csr_stale();
    int unsigned src;
    int unsigned dst;
    int unsigned k;
    bn_axi_txn old_read;
    k = plusarg_uint("stale_reset_tier", 0);
    src = node_id(0);
    dst = node_id(2 * T + T - 1);
    wait_cycles(plusarg_uint("start_delay", 300));
    for (int z = 0; z < int'(MESH_Z); z++) csr_clear_counters(z);
    slice_hold_rsp[dst] = 1'b1;
    old_read = make_read(node_addr(dst, 32'h0000_5000), 1, 3);
    directed_q[src].push_back(old_read);
    wait_cycles(300);
    pulse_reset(MESH_Z'(1) << k, 1'b0, 30);
    wait_cycles(plusarg_uint("recover_wait", 600));
    slice_hold_rsp[dst] = 1'b0;
    wait_cycles(500);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      csr_expect(z, bn_csr_map_pkg::REG_STALE_COUNT, z == 0 ? 32'h1 : 32'h0,
                 "STALE_COUNT after a held response crossed a reset");
      csr_expect(z, bn_csr_map_pkg::REG_POISON_COUNT, 32'h0,
                 "POISON_COUNT when no packet was cut");
    end
    if (k != 0)
      check(old_read.t_end != 0 && old_read.resp[0] == RESP_SLVERR,
            "read aborted by the reset answered SLVERR");
  endtask

  // Ports around a reset: a closed port takes nothing, and the first open cycle carries an AXI
  // request and an APB write on every tier that was reset. The reset pin model times the APB
  // stimulus and judges every port.
  bit rfa_go[MESH_Z];
  int unsigned rfa_opens[MESH_Z];
  int unsigned rfa_offered[MESH_Z];
  int unsigned rfa_first_apb[MESH_Z];
  int unsigned rfa_first_apb_ok[MESH_Z];
  int unsigned rfa_lead_refused[MESH_Z];
  longint rfa_lead_after_fall[MESH_Z];
  longint rfa_armed_edge[MESH_Z];
  logic [31:0] rfa_value[MESH_Z];

  localparam int unsigned RFA_LEAD_EDGE = 6;
  localparam int unsigned RFA_WAIT_LIMIT = 400;

  // Read in the link-reset lead, then write so that the access phase is the first open cycle.
  // A transfer started one step after edge k has its access phase in the cycle that ends at
  // edge k + 2.
  for (genvar z = 0; z < MESH_Z; z++) begin : g_rfa
    initial begin
      rfa_go[z] = 1'b0;
      forever begin
        logic [31:0] data;
        bit err;
        int unsigned waited;
        wait (rfa_go[z]);

        // Read at the lead edge once the model has taken the fall
        waited = 0;
        do begin
          @(posedge clk[z]);
          #1;
          waited++;
        end while (!(pin_fall_edge[z] > rfa_armed_edge[z] &&
                     pin_edge_now[z] + 2 >= pin_fall_edge[z] + longint'(RFA_LEAD_EDGE) - 1) &&
                   waited < RFA_WAIT_LIMIT);
        g_apb[z].u_drv.transfer(1'b0, bn_csr_map_pkg::REG_ID, 32'h0, 4'h0, data, err);
        rfa_lead_after_fall[z] = pin_apb_last_after_fall[z];
        if (pin_apb_last_verdict[z] == PIN_APB_CLOSED && pin_apb_last_good[z] &&
            pin_apb_last_after_fall[z] > longint'(PIN_CLOSE_EDGE) &&
            pin_apb_last_after_fall[z] <= longint'(PIN_CORE_EDGE) && err && data == 32'h0)
          rfa_lead_refused[z]++;

        // Write in the first open cycle
        waited = 0;
        do begin
          @(posedge clk[z]);
          #1;
          waited++;
        end while (!(pin_open_due[z] != PIN_NEVER && pin_edge_now[z] + 1 >= pin_open_due[z]) &&
                   waited < RFA_WAIT_LIMIT);
        g_apb[z].u_drv.transfer(1'b1, bn_csr_map_pkg::REG_GATE_THRESHOLD, rfa_value[z], 4'hF,
                                data, err);
        if (pin_apb_last_verdict[z] == PIN_APB_FIRST) begin
          rfa_first_apb[z]++;
          if (!err) rfa_first_apb_ok[z]++;
        end
        rfa_go[z] = 1'b0;
      end
    end
  end

  // Arm the first-cycle accesses of the tiers in mask
  task automatic rfa_arm(logic [MESH_Z-1:0] mask);
    pin_enable();
    for (int z = 0; z < int'(MESH_Z); z++) begin
      rfa_opens[z] = pin_opens[z];
      rfa_offered[z] = pin_first_offered[z];
      rfa_first_apb[z] = 0;
      rfa_first_apb_ok[z] = 0;
      rfa_lead_refused[z] = 0;
      rfa_lead_after_fall[z] = 0;
      rfa_armed_edge[z] = pin_edge_now[z];
      rfa_value[z] = 32'h0000_0100 + 32'(z);
    end
    for (int z = 0; z < int'(MESH_Z); z++) if (mask[z]) rfa_go[z] = 1'b1;
  endtask

  // Wait for the first-cycle writes, then judge each reset tier. The pin model judges every AXI
  // port while closed and in the first open cycle at the end of the test.
  task automatic rfa_judge(logic [MESH_Z-1:0] mask);
    for (int z = 0; z < int'(MESH_Z); z++) while (rfa_go[z]) @(posedge clk[z]);
    wait_cycles(4);
    for (int z = 0; z < int'(MESH_Z); z++) begin
      int unsigned opens;
      int unsigned offered;
      if (!mask[z]) continue;
      opens = pin_opens[z] - rfa_opens[z];
      offered = pin_first_offered[z] - rfa_offered[z];
      $display("%0t: tier %0d first open cycle: %0d of %0d initiator ports offered a request",
               $time, z, offered, T);
      check(opens == 1, $sformatf("tier %0d ports opened once (%0d)", z, opens));
      check(offered != 0, $sformatf("tier %0d AXI request in the first open cycle", z));
      check(rfa_first_apb[z] == 1 && rfa_first_apb_ok[z] == 1, $sformatf(
            "tier %0d APB write in the first open cycle accepted (%0d access, %0d ok)", z,
            rfa_first_apb[z], rfa_first_apb_ok[z]));
      check(rfa_lead_refused[z] == 1, $sformatf(
            "tier %0d APB read in the link-reset lead (edge %0d after the fall) answered PSLVERR with 0",
            z, rfa_lead_after_fall[z]));
      csr_expect(z, bn_csr_map_pkg::REG_GATE_THRESHOLD, rfa_value[z],
                 "GATE_THRESHOLD written in the first open cycle");
    end
  endtask

  // Reset tiers in mid-traffic with accesses in the lead, in reset and in the first open cycle
  task automatic run_reset_first_access();
    logic [MESH_Z-1:0] mask;
    int unsigned quota;
    bit use_por;
    quota = plusarg_uint("quota", 20);
    mask = plusarg_uint("all_tiers", 0) != 0 ? '1 : MESH_Z'(1) << plusarg_uint("reset_tier", 0);
    use_por = plusarg_uint("use_por", 0) != 0;
    wait_cycles(plusarg_uint("start_delay", 200));
    start_traffic(quota, '1);
    wait_cycles(plusarg_uint("reset_at", 150));

    // Arm the watchers, then reset while traffic runs
    rfa_arm(mask);
    pulse_reset(mask, use_por, plusarg_uint("reset_len", 20));
    start_traffic(quota, '1);
    rfa_judge(mask);
    wait_done();
    check(1'b1, "traffic completed after the reset");
  endtask

  // Run a scenario of this group, if the name is one of them
  task automatic run_csr_scenario(string name, output bit found);
    found = 1'b1;
    csr_count_on = 1'b0;
    case (name)
      "csr_access": run_csr_access();
      "csr_counters": run_csr_counters();
      "csr_mode_change": run_csr_mode_change();
      "csr_mode_merge": run_csr_mode_merge();
      "csr_mode_reset_mid": run_csr_mode_reset_mid();
      "csr_stale": run_csr_stale();
      "reset_first_access": run_reset_first_access();
      default: found = 1'b0;
    endcase
  endtask
