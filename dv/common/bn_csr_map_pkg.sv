// Register map for the testbenches

package bn_csr_map_pkg;

  typedef enum int unsigned {
    ACC_RO,
    ACC_RW,
    ACC_COUNT
  } access_e;

  typedef struct {
    string           name;
    logic [11:0]     offset;
    access_e access;
    bit              sticky;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_t;

  // Offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_GEOMETRY = 12'h008;
  localparam logic [11:0] REG_MODE = 12'h010;
  localparam logic [11:0] REG_HOLD = 12'h014;
  localparam logic [11:0] REG_COST_CFG = 12'h020;
  localparam logic [11:0] REG_GATE_THRESHOLD = 12'h024;
  localparam logic [11:0] REG_OFF_THRESHOLD = 12'h028;
  localparam logic [11:0] REG_STATUS = 12'h030;
  localparam logic [11:0] REG_PWR_STATE = 12'h034;
  localparam logic [11:0] REG_DECERR_COUNT = 12'h040;
  localparam logic [11:0] REG_POISON_COUNT = 12'h044;
  localparam logic [11:0] REG_STALE_COUNT = 12'h048;
  localparam logic [11:0] REG_ROUTED_FLITS = 12'h100;
  localparam logic [11:0] REG_SLEEP_CYCLES = 12'h180;
  localparam int unsigned ROUTERS_PER_TIER = 16;

  // Values and fields
  localparam logic [31:0] ID_VALUE = 32'h424E_4F43;
  localparam logic [31:0] VERSION_RESET = 32'h0001_0000;
  localparam logic [31:0] MODE_RESET = 32'h0000_0000;
  localparam logic [31:0] COST_CFG_RESET = 32'h0001_1004;
  localparam logic [31:0] GATE_THRESHOLD_RESET = 32'h0000_0010;
  localparam logic [31:0] OFF_THRESHOLD_RESET = 32'h0001_0000;

  localparam int unsigned GEOMETRY_MESH_X_SHIFT = 0;
  localparam int unsigned GEOMETRY_MESH_Y_SHIFT = 4;
  localparam int unsigned GEOMETRY_MESH_Z_SHIFT = 8;
  localparam int unsigned GEOMETRY_TIER_SHIFT = 16;
  localparam logic [31:0] GEOMETRY_MESH_X_MASK = 32'h0000_0007;
  localparam logic [31:0] GEOMETRY_MESH_Y_MASK = 32'h0000_0070;
  localparam logic [31:0] GEOMETRY_MESH_Z_MASK = 32'h0000_0700;
  localparam logic [31:0] GEOMETRY_TIER_MASK = 32'h0003_0000;

  localparam int unsigned MODE_ROUTE_SHIFT = 0;
  localparam int unsigned MODE_SEL_SHIFT = 4;
  localparam logic [31:0] MODE_ROUTE_MASK = 32'h0000_0003;
  localparam logic [31:0] MODE_SEL_MASK = 32'h0000_0010;
  localparam logic [31:0] HOLD_INJECT_MASK = 32'h0000_0001;

  localparam int unsigned COST_CFG_DECAY_SHIFT_SHIFT = 0;
  localparam int unsigned COST_CFG_CLAMP_SHIFT = 8;
  localparam int unsigned COST_CFG_HYST_SHIFT = 16;
  localparam logic [31:0] COST_CFG_DECAY_SHIFT_MASK = 32'h0000_000F;
  localparam logic [31:0] COST_CFG_CLAMP_MASK = 32'h0000_FF00;
  localparam logic [31:0] COST_CFG_HYST_MASK = 32'h00FF_0000;
  localparam logic [31:0] GATE_THRESHOLD_MASK = 32'h0000_FFFF;
  localparam logic [31:0] OFF_THRESHOLD_MASK = 32'h00FF_FFFF;

  localparam logic [31:0] STATUS_HELD_MASK = 32'h0000_0001;
  localparam logic [31:0] STATUS_IDLE_MASK = 32'h0000_0002;
  localparam logic [31:0] STATUS_ALL_HELD_IDLE_MASK = 32'h0000_0004;
  localparam logic [31:0] STATUS_RECOVER_MASK = 32'h0000_0008;
  localparam logic [31:0] STATUS_MODE_HOLD_MASK = 32'h0000_0010;

  localparam int unsigned ROUTE_BALANCED = 0;
  localparam int unsigned ROUTE_CONVENTIONAL = 1;
  localparam int unsigned ROUTE_XYZ = 2;
  localparam int unsigned SEL_COST = 0;
  localparam int unsigned SEL_BUFFER = 1;

  function automatic logic [31:0] mode_value(int unsigned route, int unsigned sel);
    return (32'(route) << MODE_ROUTE_SHIFT) | (32'(sel) << MODE_SEL_SHIFT);
  endfunction

  function automatic logic [31:0] geometry_value(int unsigned x, int unsigned y, int unsigned z,
                                                 int unsigned tier);
    return (32'(x) << GEOMETRY_MESH_X_SHIFT) | (32'(y) << GEOMETRY_MESH_Y_SHIFT) |
        (32'(z) << GEOMETRY_MESH_Z_SHIFT) | (32'(tier) << GEOMETRY_TIER_SHIFT);
  endfunction

  function automatic logic [11:0] routed_flits(int unsigned router);
    return REG_ROUTED_FLITS + 12'(4 * router);
  endfunction

  function automatic logic [11:0] sleep_cycles(int unsigned router);
    return REG_SLEEP_CYCLES + 12'(4 * router);
  endfunction

  // Every named register of one tier; GEOMETRY's reset depends on the mesh and is filled in
  function automatic void named_regs(output reg_t regs[$]);
    regs = {};
    regs.push_back('{"ID", REG_ID, ACC_RO, 1'b0, ID_VALUE, 32'h0});
    regs.push_back('{"VERSION", REG_VERSION, ACC_RO, 1'b0, VERSION_RESET, 32'h0});
    regs.push_back('{"GEOMETRY", REG_GEOMETRY, ACC_RO, 1'b0, 32'h0, 32'h0});
    regs.push_back('{"MODE", REG_MODE, ACC_RW, 1'b1, MODE_RESET, MODE_ROUTE_MASK | MODE_SEL_MASK});
    regs.push_back('{"HOLD", REG_HOLD, ACC_RW, 1'b0, 32'h0, HOLD_INJECT_MASK});
    regs.push_back('{"COST_CFG", REG_COST_CFG, ACC_RW, 1'b1, COST_CFG_RESET,
                   COST_CFG_DECAY_SHIFT_MASK | COST_CFG_CLAMP_MASK | COST_CFG_HYST_MASK});
    regs.push_back('{"GATE_THRESHOLD", REG_GATE_THRESHOLD, ACC_RW, 1'b1, GATE_THRESHOLD_RESET,
                   GATE_THRESHOLD_MASK});
    regs.push_back('{"OFF_THRESHOLD", REG_OFF_THRESHOLD, ACC_RW, 1'b1, OFF_THRESHOLD_RESET,
                   OFF_THRESHOLD_MASK});
    regs.push_back('{"STATUS", REG_STATUS, ACC_RO, 1'b0, 32'h0, 32'h0});
    regs.push_back('{"PWR_STATE", REG_PWR_STATE, ACC_RO, 1'b0, 32'h0, 32'h0});
    regs.push_back('{"DECERR_COUNT", REG_DECERR_COUNT, ACC_COUNT, 1'b0, 32'h0, 32'h0});
    regs.push_back('{"POISON_COUNT", REG_POISON_COUNT, ACC_COUNT, 1'b0, 32'h0, 32'h0});
    regs.push_back('{"STALE_COUNT", REG_STALE_COUNT, ACC_COUNT, 1'b0, 32'h0, 32'h0});
  endfunction

endpackage
