// Register block and header tests

module tb_regs;
  import bn_pkg::*;
  import bn_csr_map_pkg::*;

  localparam int unsigned PERIOD = 2500;
  localparam int unsigned BLOCKS = 2;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  longint unsigned expected[string];
  longint unsigned seen[string];
  string test_name;
  int unsigned errors;
  longint unsigned cycle;

  function automatic void error(string msg);
    if (errors == 0) $display("TEST FAILED %s: %s", test_name, msg);
    else $display("ERROR: %s", msg);
    errors++;
  endfunction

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

  // Compile the header as C and compare every macro with the map
  task automatic run_header();
    int fd;
    int status;
    string cmd;
    fill_expected();
    $display("test %s: %0d header values expected", test_name, expected.size());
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
      return;
    end

    // Read the dump and compare
    fd = $fopen("regs_dump.txt", "r");
    if (fd == 0) begin
      error("regs_dump.txt not written");
      return;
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
  endtask

  // Blocks under test, a 4x4 tier and a 2x2 tier
  logic clk;
  logic [BLOCKS-1:0] por_n;
  logic [BLOCKS-1:0] rst_n;
  logic [BLOCKS-1:0] open_next;
  logic [BLOCKS-1:0] psel;
  logic [BLOCKS-1:0] penable;
  logic [BLOCKS-1:0] pwrite;
  logic [BLOCKS-1:0][11:0] paddr;
  logic [BLOCKS-1:0][31:0] pwdata;
  logic [BLOCKS-1:0][3:0] pstrb;
  logic [BLOCKS-1:0][31:0] prdata;
  logic [BLOCKS-1:0] pready;
  logic [BLOCKS-1:0] pslverr;
  cfg_t cfg[BLOCKS];
  logic [BLOCKS-1:0] mode_known;
  logic [BLOCKS-1:0] mode_adopt;
  route_mode_e mode_adopt_value[BLOCKS];
  logic [BLOCKS-1:0] mode_default;
  logic [BLOCKS-1:0] mode_match;
  logic [BLOCKS-1:0][4:0] status_in;
  logic [BLOCKS-1:0][15:0][ROUTED_W-1:0] routed;
  pwr_state_e [15:0] pwr_state[BLOCKS];
  logic [BLOCKS-1:0][15:0] decerr;
  logic [BLOCKS-1:0][15:0] poison;
  logic [BLOCKS-1:0][15:0] stale;

  function automatic int unsigned mesh_side(int unsigned block);
    return block == 0 ? 4 : 2;
  endfunction

  function automatic int unsigned tier_of(int unsigned block);
    return block == 0 ? 1 : 3;
  endfunction

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    localparam int unsigned SIDE = b == 0 ? 4 : 2;
    localparam int unsigned T = SIDE * SIDE;

    bn_apb_if apb ();
    logic mode_known_next;
    route_mode_e mode_next;
    logic mode_known_next_q;
    route_mode_e mode_next_q;

    assign apb.psel = psel[b];
    assign apb.penable = penable[b];
    assign apb.pwrite = pwrite[b];
    assign apb.paddr = paddr[b];
    assign apb.pwdata = pwdata[b];
    assign apb.pstrb = pstrb[b];
    assign apb.pprot = 3'(cycle);
    assign prdata[b] = apb.prdata;
    assign pready[b] = apb.pready;
    assign pslverr[b] = apb.pslverr;

    bn_csr #(
        .MESH_X(SIDE),
        .MESH_Y(SIDE),
        .MESH_Z(4)
    ) u_csr (
        .clk               (clk),
        .por_n             (por_n[b]),
        .rst_n             (rst_n[b]),
        .port_open_next_i  (open_next[b]),
        .tier_id           (COORD_W'(b == 0 ? 1 : 3)),
        .apb               (apb),
        .cfg_o             (cfg[b]),
        .mode_known_o      (mode_known[b]),
        .mode_known_next_o (mode_known_next),
        .mode_next_o       (mode_next),
        .mode_adopt_i      (mode_adopt[b]),
        .mode_adopt_value_i(mode_adopt_value[b]),
        .mode_default_i    (mode_default[b]),
        .mode_match_i      (mode_match[b]),
        .held_i            (status_in[b][0]),
        .idle_i            (status_in[b][1]),
        .all_held_idle_i   (status_in[b][2]),
        .recover_i         (status_in[b][3]),
        .routed_i          (routed[b][T-1:0]),
        .pwr_state_i       (pwr_state[b][T-1:0]),
        .decerr_i          (decerr[b][T-1:0]),
        .poison_i          (poison[b][T-1:0]),
        .stale_i           (stale[b][T-1:0])
    );

    // Check the next mode that the block reports against the mode it then holds
    // A power-on reset loads the reset mode, not known, whatever the block reports.
    always @(posedge clk) begin
      mode_known_next_q <= por_n[b] ? mode_known_next : 1'b0;
      mode_next_q <= por_n[b] ? mode_next : MODE_BALANCED;
    end

    always @(negedge clk) begin
      if (cycle > 2 && (mode_known[b] !== mode_known_next_q
          || route_mode_e'(cfg[b].route_mode) !== mode_next_q))
        error($sformatf("block %0d: reported next mode not taken", b));
    end
  end

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      error($sformatf("watchdog after %0d cycles", cycle));
      $finish;
    end
  end

  // Expected state of each block
  logic [31:0] model_mode[BLOCKS];
  logic [31:0] model_hold[BLOCKS];
  logic [31:0] model_cost[BLOCKS];
  logic [31:0] model_gate[BLOCKS];
  logic [31:0] model_off[BLOCKS];
  longint unsigned model_decerr[BLOCKS];
  longint unsigned model_poison[BLOCKS];
  longint unsigned model_stale[BLOCKS];
  longint unsigned model_routed[BLOCKS][16];
  longint unsigned model_sleep[BLOCKS][16];

  function automatic void model_por(int unsigned b);
    model_mode[b] = MODE_RESET;
    model_cost[b] = COST_CFG_RESET;
    model_gate[b] = GATE_THRESHOLD_RESET;
    model_off[b]  = OFF_THRESHOLD_RESET;
    model_rst(b);
  endfunction

  function automatic void model_rst(int unsigned b);
    model_hold[b]   = 32'h0;
    model_decerr[b] = 0;
    model_poison[b] = 0;
    model_stale[b]  = 0;
    for (int t = 0; t < 16; t++) begin
      model_routed[b][t] = 0;
      model_sleep[b][t]  = 0;
    end
  endfunction

  // Count events at each rising edge
  always @(posedge clk) begin
    for (int b = 0; b < int'(BLOCKS); b++) begin
      int unsigned tiles;
      tiles = mesh_side(b) * mesh_side(b);
      if (rst_n[b] && por_n[b]) begin
        for (int t = 0; t < int'(tiles); t++) begin
          model_decerr[b] += longint'(decerr[b][t]);
          model_poison[b] += longint'(poison[b][t]);
          model_stale[b] += longint'(stale[b][t]);
          model_routed[b][t] += longint'(routed[b][t]);
          if (pwr_state[b][t] == PWR_GATED || pwr_state[b][t] == PWR_OFF) model_sleep[b][t]++;
        end
      end
    end
  end

  // Predict the read value of one offset
  function automatic bit model_read(int unsigned b, logic [11:0] addr, output logic [31:0] value);
    int unsigned tiles;
    tiles = mesh_side(b) * mesh_side(b);
    value = 32'h0;
    case (addr)
      REG_ID: value = ID_VALUE;
      REG_VERSION: value = VERSION_RESET;
      REG_GEOMETRY: value = geometry_value(mesh_side(b), mesh_side(b), 4, tier_of(b));
      REG_MODE: value = model_mode[b];
      REG_HOLD: value = model_hold[b];
      REG_COST_CFG: value = model_cost[b];
      REG_GATE_THRESHOLD: value = model_gate[b];
      REG_OFF_THRESHOLD: value = model_off[b];
      REG_STATUS: value = 32'({!mode_match[b], status_in[b][3:0]});
      REG_PWR_STATE: begin
        for (int t = 0; t < int'(tiles); t++) value[2*t+:2] = pwr_state[b][t];
      end
      REG_DECERR_COUNT: value = model_decerr[b][31:0];
      REG_POISON_COUNT: value = model_poison[b][31:0];
      REG_STALE_COUNT: value = model_stale[b][31:0];
      default: begin
        if (addr[1:0] != 2'b00) return 1'b0;
        if (addr >= REG_ROUTED_FLITS && addr < routed_flits(tiles)) begin
          value = model_routed[b][(addr-REG_ROUTED_FLITS)/4][31:0];
        end else if (addr >= REG_SLEEP_CYCLES && addr < sleep_cycles(tiles)) begin
          value = model_sleep[b][(addr-REG_SLEEP_CYCLES)/4][31:0];
        end else begin
          return 1'b0;
        end
      end
    endcase
    return 1'b1;
  endfunction

  // Apply an accepted write
  function automatic void model_write(int unsigned b, logic [11:0] addr, logic [31:0] data);
    int unsigned tiles;
    tiles = mesh_side(b) * mesh_side(b);
    case (addr)
      REG_MODE: model_mode[b] = data & (MODE_ROUTE_MASK | MODE_SEL_MASK);
      REG_HOLD: model_hold[b] = data & HOLD_INJECT_MASK;
      REG_COST_CFG:
      model_cost[b] = data & (COST_CFG_DECAY_SHIFT_MASK | COST_CFG_CLAMP_MASK | COST_CFG_HYST_MASK);
      REG_GATE_THRESHOLD: model_gate[b] = data & GATE_THRESHOLD_MASK;
      REG_OFF_THRESHOLD: model_off[b] = data & OFF_THRESHOLD_MASK;
      REG_DECERR_COUNT: model_decerr[b] = 0;
      REG_POISON_COUNT: model_poison[b] = 0;
      REG_STALE_COUNT: model_stale[b] = 0;
      default: begin
        if (addr >= REG_ROUTED_FLITS && addr < routed_flits(tiles))
          model_routed[b][(addr-REG_ROUTED_FLITS)/4] = 0;
        if (addr >= REG_SLEEP_CYCLES && addr < sleep_cycles(tiles))
          model_sleep[b][(addr-REG_SLEEP_CYCLES)/4] = 0;
      end
    endcase
  endfunction

  // Hold every input still
  task automatic quiet_inputs(int unsigned b);
    routed[b] = '0;
    decerr[b] = '0;
    poison[b] = '0;
    stale[b]  = '0;
    for (int t = 0; t < 16; t++) pwr_state[b][t] = PWR_ACTIVE;
    mode_adopt[b] = 1'b0;
    mode_default[b] = 1'b0;
    mode_adopt_value[b] = MODE_BALANCED;
  endtask

  // Run one APB transfer, sampled just before the access edge
  task automatic apb(int unsigned b, bit write, logic [11:0] addr, logic [31:0] data,
                     logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    psel[b] = 1'b1;
    penable[b] = 1'b0;
    pwrite[b] = write;
    paddr[b] = addr;
    pwdata[b] = data;
    pstrb[b] = strb;
    @(negedge clk);
    penable[b] = 1'b1;
    #(PERIOD / 2 - 100);
    if (pready[b] !== 1'b1) error($sformatf("block %0d: pready low at %03h", b, addr));
    rdata = prdata[b];
    err   = pslverr[b];
    @(negedge clk);
    psel[b] = 1'b0;
    penable[b] = 1'b0;
    #1;
    if (pslverr[b] !== 1'b0 || prdata[b] !== 32'h0)
      error($sformatf("block %0d: pslverr or prdata driven outside an access", b));
  endtask

  // Read one offset and compare it with the model
  task automatic check_read(int unsigned b, logic [11:0] addr, string what);
    logic [31:0] data;
    logic [31:0] value;
    bit err;
    bit defined;
    apb(b, 1'b0, addr, 32'h0, 4'h0, data, err);
    defined = model_read(b, addr, value);
    if (!defined && !(err && data == 32'h0))
      error($sformatf(
            "block %0d %s: undefined %03h read %08h with pslverr %0d", b, what, addr, data, err));
    if (defined && (err || data !== value))
      error($sformatf(
            "block %0d %s: %03h read %08h (pslverr %0d), expected %08h",
            b,
            what,
            addr,
            data,
            err,
            value
            ));
  endtask

  // Write one offset, expecting the answer the access rules give
  task automatic check_write(int unsigned b, logic [11:0] addr, logic [31:0] data, bit fail,
                             string what);
    logic [31:0] unused;
    bit err;
    apb(b, 1'b1, addr, data, 4'hF, unused, err);
    if (err != fail)
      error($sformatf(
            "block %0d %s: write %08h to %03h answered pslverr %0d", b, what, data, addr, err));
    if (!err) model_write(b, addr, data);
  endtask

  // Read every named register and every defined counter
  task automatic check_all(int unsigned b, string what);
    reg_t regs[$];
    int unsigned tiles;
    tiles = mesh_side(b) * mesh_side(b);
    named_regs(regs);
    foreach (regs[i]) check_read(b, regs[i].offset, what);
    for (int t = 0; t < int'(tiles); t++) begin
      check_read(b, routed_flits(t), what);
      check_read(b, sleep_cycles(t), what);
    end
  endtask

  // Pulse the resets of one block
  // The port opens from the next value of the reset, which the sequencer drives a cycle ahead
  task automatic pulse(int unsigned b, bit power_on);
    @(negedge clk);
    if (power_on) por_n[b] = 1'b0;
    rst_n[b] = 1'b0;
    open_next[b] = 1'b0;
    repeat (2) @(negedge clk);
    open_next[b] = 1'b1;
    @(negedge clk);
    por_n[b] = 1'b1;
    rst_n[b] = 1'b1;
    if (power_on) model_por(b);
    else model_rst(b);
  endtask

  // Every offset, every access rule and the reset behaviour of both blocks
  task automatic run_access();
    for (int b = 0; b < int'(BLOCKS); b++) begin
      logic [31:0] data;
      bit err;
      reg_t regs[$];
      $display("%0t: block %0d, %0dx%0d tier, reset values", $time, b, mesh_side(b), mesh_side(b));
      status_in[b]  = 5'b00110;
      mode_match[b] = 1'b1;
      check_all(b, "after por_n");

      // Scan the whole window
      $display("%0t: block %0d, reading all 1024 words", $time, b);
      for (int w = 0; w < 1024; w++) check_read(b, 12'(4 * w), "scan");

      // Write ones, then a pattern, to every named register
      $display("%0t: block %0d, field masks", $time, b);
      named_regs(regs);
      foreach (regs[i]) begin
        if (regs[i].access == ACC_RW) begin
          check_write(b, regs[i].offset, 32'hFFFF_FFEE, 1'b0, {regs[i].name, " ones"});
          check_read(b, regs[i].offset, {regs[i].name, " ones"});
          check_write(b, regs[i].offset, 32'h5A5A_A5A5 ^ 32'(i), 1'b0, {regs[i].name, " pattern"});
          check_read(b, regs[i].offset, {regs[i].name, " pattern"});
        end else if (regs[i].access == ACC_RO) begin
          check_write(b, regs[i].offset, 32'hFFFF_FFFF, 1'b1, {regs[i].name, " read-only"});
          check_read(b, regs[i].offset, {regs[i].name, " after a refused write"});
        end
      end

      // Refuse bad transfers
      $display("%0t: block %0d, refused transfers", $time, b);
      for (int w = 0; w < 1024; w++) begin
        logic [31:0] unused;
        if (model_read(b, 12'(4 * w), unused)) continue;
        check_write(b, 12'(4 * w), 32'hFFFF_FFFF, 1'b1, "undefined offset");
      end
      apb(b, 1'b1, REG_GATE_THRESHOLD + 12'd2, 32'h0000_0123, 4'hF, data, err);
      if (!err) error("misaligned write accepted");
      apb(b, 1'b0, REG_ID + 12'd1, 32'h0, 4'h0, data, err);
      if (!err || data != 32'h0) error("misaligned read accepted");
      apb(b, 1'b1, REG_GATE_THRESHOLD, 32'h0000_0123, 4'h7, data, err);
      if (!err) error("write with a partial strobe accepted");
      apb(b, 1'b0, REG_ID, 32'h0, 4'h3, data, err);
      if (err || data != ID_VALUE) error("read with a strobe refused");
      check_write(b, REG_MODE, mode_value(3, 0), 1'b1, "MODE route 3");
      status_in[b] = 5'b00011;
      repeat (2) @(negedge clk);
      check_write(b, REG_MODE, mode_value(ROUTE_XYZ, SEL_COST), 1'b1, "MODE while not all idle");
      status_in[b] = 5'b00111;
      repeat (2) @(negedge clk);
      check_write(b, REG_MODE, mode_value(ROUTE_XYZ, SEL_COST), 1'b0, "MODE while all idle");
      check_all(b, "after refused transfers");

      // Try transfers in reset
      $display("%0t: block %0d, transfers in reset", $time, b);
      check_write(b, REG_HOLD, 32'h1, 1'b0, "HOLD before reset");
      @(negedge clk);
      rst_n[b] = 1'b0;
      open_next[b] = 1'b0;
      apb(b, 1'b0, REG_ID, 32'h0, 4'h0, data, err);
      if (!err || data != 32'h0) error($sformatf("ID read in reset: %08h, pslverr %0d", data, err));
      apb(b, 1'b1, REG_COST_CFG, 32'h0000_0202, 4'hF, data, err);
      if (!err) error("COST_CFG write in reset accepted");

      // Set up in the last reset cycle, so the access phase is the first cycle after reset
      @(negedge clk);
      open_next[b] = 1'b1;
      psel[b] = 1'b1;
      penable[b] = 1'b0;
      pwrite[b] = 1'b1;
      paddr[b] = REG_GATE_THRESHOLD;
      pwdata[b] = 32'h0000_0042;
      pstrb[b] = 4'hF;
      @(negedge clk);
      rst_n[b] = 1'b1;
      model_rst(b);
      penable[b] = 1'b1;
      #(PERIOD / 2 - 100);
      if (pslverr[b]) error("write in the first cycle after rst_n refused");
      @(negedge clk);
      psel[b] = 1'b0;
      penable[b] = 1'b0;
      model_write(b, REG_GATE_THRESHOLD, 32'h0000_0042);
      check_all(b, "after rst_n");

      // Read in the first cycle after por_n
      @(negedge clk);
      por_n[b] = 1'b0;
      rst_n[b] = 1'b0;
      open_next[b] = 1'b0;
      repeat (2) @(negedge clk);
      open_next[b] = 1'b1;
      psel[b] = 1'b1;
      penable[b] = 1'b0;
      pwrite[b] = 1'b0;
      paddr[b] = REG_GATE_THRESHOLD;
      @(negedge clk);
      por_n[b] = 1'b1;
      rst_n[b] = 1'b1;
      model_por(b);
      penable[b] = 1'b1;
      #(PERIOD / 2 - 100);
      if (pslverr[b] || prdata[b] != GATE_THRESHOLD_RESET)
        error($sformatf(
              "GATE_THRESHOLD in the first cycle after por_n: %08h, pslverr %0d",
              prdata[b],
              pslverr[b]
              ));
      @(negedge clk);
      psel[b] = 1'b0;
      penable[b] = 1'b0;
      check_all(b, "after por_n");
    end
  endtask

  // Status, power state and event counters against their inputs
  task automatic run_counters();
    for (int b = 0; b < int'(BLOCKS); b++) begin
      int unsigned tiles;
      tiles = mesh_side(b) * mesh_side(b);
      $display("%0t: block %0d, status bits", $time, b);
      for (int s = 0; s < 32; s++) begin
        @(negedge clk);
        status_in[b]  = 5'(s);
        mode_match[b] = !status_in[b][4];
        @(negedge clk);
        check_read(b, REG_STATUS, "STATUS");
      end
      mode_match[b] = 1'b1;

      // Drive random events, then read each count
      for (int round = 0; round < 4; round++) begin
        $display("%0t: block %0d, event round %0d", $time, b, round);
        repeat (200) begin
          @(negedge clk);
          for (int t = 0; t < 16; t++) begin
            routed[b][t] = ROUTED_W'($urandom_range(0, 7));
            decerr[b][t] = $urandom_range(0, 3) == 0;
            poison[b][t] = $urandom_range(0, 7) == 0;
            stale[b][t] = $urandom_range(0, 5) == 0;
            pwr_state[b][t] = pwr_state_e'($urandom_range(0, 3));
          end
        end
        @(negedge clk);
        quiet_inputs(b);
        for (int t = 0; t < 16; t++) pwr_state[b][t] = pwr_state_e'($urandom_range(0, 3));
        repeat (4) @(negedge clk);
        check_read(b, REG_PWR_STATE, "PWR_STATE");
        for (int t = 0; t < 16; t++) pwr_state[b][t] = PWR_ACTIVE;
        repeat (4) @(negedge clk);
        check_all(b, $sformatf("after event round %0d", round));

        // Clear one counter of each kind
        check_write(b, REG_DECERR_COUNT, 32'h0, 1'b0, "DECERR_COUNT clear");
        check_write(b, REG_POISON_COUNT, 32'h1234, 1'b0, "POISON_COUNT clear");
        check_write(b, REG_STALE_COUNT, 32'hFFFF_FFFF, 1'b0, "STALE_COUNT clear");
        check_write(b, routed_flits(round % tiles), 32'h1, 1'b0, "ROUTED_FLITS clear");
        check_write(b, sleep_cycles((round + 1) % tiles), 32'h0, 1'b0, "SLEEP_CYCLES clear");
        check_all(b, $sformatf("after clearing in round %0d", round));
      end

      // Clear every counter with a tier reset
      pulse(b, 1'b0);
      check_all(b, "counters after rst_n");
    end
  endtask

  // Mode merge at the register block's ports
  task automatic run_mode();
    for (int b = 0; b < int'(BLOCKS); b++) begin
      $display("%0t: block %0d, reset value taken on leaving recovery", $time, b);
      pulse(b, 1'b1);
      repeat (2) @(negedge clk);
      if (mode_known[b]) error("mode known after por_n");
      mode_default[b] = 1'b1;
      @(negedge clk);
      mode_default[b] = 1'b0;
      if (!mode_known[b]) error("reset value not taken");
      mode_adopt[b] = 1'b1;
      mode_adopt_value[b] = MODE_XYZ;
      repeat (2) @(negedge clk);
      mode_adopt[b] = 1'b0;
      check_read(b, REG_MODE, "MODE after an offer to a tier that took the reset value");

      $display("%0t: block %0d, adoption", $time, b);
      pulse(b, 1'b1);
      check_write(b, REG_COST_CFG, 32'h0003_0805, 1'b0, "COST_CFG before adoption");
      @(negedge clk);
      mode_adopt[b] = 1'b1;
      mode_adopt_value[b] = MODE_CONV;
      @(negedge clk);
      mode_adopt[b] = 1'b0;
      model_mode[b] = mode_value(ROUTE_CONVENTIONAL, SEL_COST);
      if (!mode_known[b]) error("adopted mode not known");
      mode_adopt[b] = 1'b1;
      mode_adopt_value[b] = MODE_XYZ;
      mode_default[b] = 1'b1;
      repeat (2) @(negedge clk);
      mode_adopt[b]   = 1'b0;
      mode_default[b] = 1'b0;
      check_read(b, REG_MODE, "MODE after a second offer");
      if (cfg[b].route_mode != MODE_CONV) error("cfg route differs from MODE");

      $display("%0t: block %0d, write before any offer", $time, b);
      pulse(b, 1'b1);
      status_in[b] = 5'b00111;
      repeat (2) @(negedge clk);
      check_write(b, REG_MODE, mode_value(ROUTE_XYZ, SEL_BUFFER), 1'b0, "MODE write");
      if (!mode_known[b]) error("written mode not known");
      mode_adopt[b] = 1'b1;
      mode_adopt_value[b] = MODE_BALANCED;
      repeat (2) @(negedge clk);
      mode_adopt[b] = 1'b0;
      check_read(b, REG_MODE, "MODE after an offer to a written tier");

      // Keep the mode across a tier reset
      pulse(b, 1'b0);
      repeat (2) @(negedge clk);
      if (!mode_known[b]) error("mode not known after rst_n");
      check_all(b, "after rst_n with a written mode");

      // Compare the configuration outputs
      mode_match[b] = 1'b0;
      @(negedge clk);
      if (!cfg[b].inject_hold) error("injection open with a mode disagreement");
      mode_match[b] = 1'b1;
      check_write(b, REG_HOLD, 32'h1, 1'b0, "HOLD set");
      @(negedge clk);
      if (!cfg[b].inject_hold) error("injection open with HOLD.INJECT set");
      check_write(b, REG_HOLD, 32'h0, 1'b0, "HOLD clear");
      @(negedge clk);
      if (cfg[b].inject_hold) error("injection held with no reason");
      if (cfg[b].route_mode != MODE_XYZ || cfg[b].sel_mode != SEL_BUFFER)
        error("cfg mode differs from MODE");
      if ({cfg[b].cost_hyst, cfg[b].cost_clamp, 4'h0, cfg[b].cost_decay_shift} !=
          model_cost[b][23:0] || 32'(cfg[b].gate_threshold) != model_gate[b] ||
          32'(cfg[b].off_threshold) != model_off[b])
        error("cfg cost or power settings differ from the registers");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs_header";
    errors = 0;
    cycle = 0;
    psel = '0;
    penable = '0;
    pwrite = '0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    status_in = '0;
    mode_match = '1;
    por_n = '0;
    rst_n = '0;
    open_next = '0;
    for (int b = 0; b < int'(BLOCKS); b++) begin
      quiet_inputs(b);
      model_por(b);
    end
    $display("test %s", test_name);

    // Power-on reset of both blocks
    repeat (3) @(negedge clk);
    open_next = '1;
    @(negedge clk);
    por_n = '1;
    rst_n = '1;

    case (test_name)
      "regs_header": run_header();
      "regs_access": run_access();
      "regs_counters": run_counters();
      "regs_mode": run_mode();
      default: error($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
