// Cost unit with free ranks

module bn_cost
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  node_t                       node_i,
    input  route_mode_e                 mode_i,
    input  logic        [          3:0] decay_shift_i,
    input  logic        [          7:0] clamp_i,
    input  logic        [          7:0] hyst_i,
    input  logic        [ ROUTED_W-1:0] routed_i,
    input  port_mask_t                  link_up_i,
    input  port_mask_t                  asleep_i,
    input  cost_msg_t   [NUM_PORTS-1:0] cost_i,
    output cost_msg_t                   cost_o,
    output rank_t       [NUM_NODES-1:0] rank_o,
    output port_mask_t                  asleep_o,
    output logic                        idle_o
);

  localparam int unsigned AXIS_COST_W = 2;

  function automatic logic [1:0] compare(input logic [AXIS_COST_W-1:0] first,
                                         input logic [AXIS_COST_W-1:0] second);
    if (first < second) return 2'b01;
    if (second < first) return 2'b10;
    return 2'b00;
  endfunction

  // Draw a cost per axis for each corner of a 2x2x2 block, held for a whole cycle
  localparam int unsigned CORNERS = 8;

  logic [CORNERS-1:0][2:0][AXIS_COST_W-1:0] axis_cost_next;
  logic [CORNERS-1:0][2:0][AXIS_COST_W-1:0] axis_cost;

  logic [63:0] choice_free;

  bn_fv_anyseq u_choice (.value(choice_free));

  assign axis_cost_next = ($bits(axis_cost))'(choice_free);

  always_ff @(posedge clk) begin
    axis_cost <= axis_cost_next;
  end

  // Give every destination the ranks of its corner
  for (genvar d = 0; d < NUM_NODES; d++) begin : g_rank
    localparam node_t DST = node_t'(d);
    localparam int unsigned CORNER = {DST.z[0], DST.y[0], DST.x[0]};

    assign rank_o[d].xy = compare(axis_cost[CORNER][0], axis_cost[CORNER][1]);
    assign rank_o[d].xz = compare(axis_cost[CORNER][0], axis_cost[CORNER][2]);
    assign rank_o[d].yz = compare(axis_cost[CORNER][1], axis_cost[CORNER][2]);
  end

  // Leave every neighbor awake, so the free ranks alone decide
  assign asleep_o = '0;

  assign cost_o = '0;
  assign idle_o = 1'b1;

endmodule
