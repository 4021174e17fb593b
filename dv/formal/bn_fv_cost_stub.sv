// Cost unit with free ranks

module bn_cost
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X  = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y  = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z  = MESH_Z_DEFAULT,
    parameter int unsigned LOOKUPS = 8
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
    input  node_t       [  LOOKUPS-1:0] lookup_dst_i,
    output cost_msg_t                   cost_o,
    output rank_t       [  LOOKUPS-1:0] rank_o,
    output logic                        idle_o
);

  localparam int unsigned AXIS_COST_W = 2;

  function automatic logic [1:0] compare(input logic [AXIS_COST_W-1:0] first,
                                         input logic [AXIS_COST_W-1:0] second);
    if (first < second) return 2'b01;
    if (second < first) return 2'b10;
    return 2'b00;
  endfunction

  // Draw a cost per axis and lookup, held for a whole cycle
  logic [LOOKUPS-1:0][2:0][AXIS_COST_W-1:0] axis_cost_next;
  logic [LOOKUPS-1:0][2:0][AXIS_COST_W-1:0] axis_cost;

  logic [63:0] choice_free;

  bn_fv_anyseq u_choice (.value(choice_free));

  assign axis_cost_next = ($bits(axis_cost))'(choice_free);

  always_ff @(posedge clk) begin
    axis_cost <= axis_cost_next;
  end

  for (genvar l = 0; l < LOOKUPS; l++) begin : g_lookup
    assign rank_o[l].xy = compare(axis_cost[l][0], axis_cost[l][1]);
    assign rank_o[l].xz = compare(axis_cost[l][0], axis_cost[l][2]);
    assign rank_o[l].yz = compare(axis_cost[l][1], axis_cost[l][2]);
  end

  assign cost_o = '0;
  assign idle_o = 1'b1;

endmodule
