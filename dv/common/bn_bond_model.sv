// Bond channel model

module bn_bond_model
  import bn_pkg::*;
#(
    parameter int unsigned NUM_TIERS = 4,
    parameter int unsigned T = 16,
    localparam int unsigned FWD_W = $bits(bond_fwd_t),
    localparam int unsigned BWD_W = $bits(bond_bwd_t),
    localparam int unsigned TIER_W = $bits(bond_tier_t)
) (
    // Driven by each tier
    input logic [NUM_TIERS-1:0][T-1:0][FWD_W-1:0] up_fwd_o,
    input logic [NUM_TIERS-1:0][T-1:0][BWD_W-1:0] up_bwd_o,
    input logic [NUM_TIERS-1:0][T-1:0][FWD_W-1:0] down_fwd_o,
    input logic [NUM_TIERS-1:0][T-1:0][BWD_W-1:0] down_bwd_o,
    input logic [NUM_TIERS-1:0][TIER_W-1:0] up_tier_o,
    input logic [NUM_TIERS-1:0][TIER_W-1:0] down_tier_o,

    // Seen by each tier
    output logic [NUM_TIERS-1:0][T-1:0][FWD_W-1:0] up_fwd_i,
    output logic [NUM_TIERS-1:0][T-1:0][BWD_W-1:0] up_bwd_i,
    output logic [NUM_TIERS-1:0][T-1:0][FWD_W-1:0] down_fwd_i,
    output logic [NUM_TIERS-1:0][T-1:0][BWD_W-1:0] down_bwd_i,
    output logic [NUM_TIERS-1:0][TIER_W-1:0] up_tier_i,
    output logic [NUM_TIERS-1:0][TIER_W-1:0] down_tier_i
);

  for (genvar k = 0; k < NUM_TIERS; k++) begin : g_tier
    // Tie the stack ends to zero, which reads as no tier there
    if (k == NUM_TIERS - 1) begin : g_top
      assign up_fwd_i[k]  = '0;
      assign up_bwd_i[k]  = '0;
      assign up_tier_i[k] = '0;
    end else begin : g_up
      assign up_fwd_i[k]  = down_fwd_o[k+1];
      assign up_bwd_i[k]  = down_bwd_o[k+1];
      assign up_tier_i[k] = down_tier_o[k+1];
    end
    if (k == 0) begin : g_bottom
      assign down_fwd_i[k]  = '0;
      assign down_bwd_i[k]  = '0;
      assign down_tier_i[k] = '0;
    end else begin : g_down
      assign down_fwd_i[k]  = up_fwd_o[k-1];
      assign down_bwd_i[k]  = up_bwd_o[k-1];
      assign down_tier_i[k] = up_tier_o[k-1];
    end
  end

endmodule
