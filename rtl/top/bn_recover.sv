// Tier recovery controller

module bn_recover
  import bn_pkg::*;
#(
    parameter int unsigned QUIET_CYCLES = 16
) (
    input  logic        clk,
    input  logic        rst_n,
    input  route_mode_e mode_i,
    input  logic        quiet_i,
    input  bond_tier_t  up_tier_i,
    input  bond_tier_t  down_tier_i,
    output bond_tier_t  up_tier_o,
    output bond_tier_t  down_tier_o,
    output logic        recover_o
);

  localparam int unsigned COUNT_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned SYNC_W = 3;

  // Synchronizers start at busy and not held so that stale status never reads as quiet
  localparam logic [SYNC_W-1:0] SYNC_RESET = 3'b011;

  typedef enum logic {
    REC_RUN,
    REC_RECOVER
  } rec_state_e;

  logic       [ SYNC_W-1:0] up_sync;
  logic       [ SYNC_W-1:0] down_sync;
  logic                     up_in_reset;
  logic                     up_busy;
  logic                     up_not_held;
  logic                     down_in_reset;
  logic                     down_busy;
  logic                     down_not_held;
  logic                     up_in_reset_q;
  logic                     down_in_reset_q;
  logic                     up_armed_q;
  logic                     down_armed_q;
  logic                     any_in_reset;
  logic                     up_left;
  logic                     down_left;
  logic                     reset_seen;
  logic                     neighbor_left;
  logic                     quiet_q;
  logic                     network_quiet;
  rec_state_e               state_q;
  logic       [COUNT_W-1:0] quiet_count_q;
  logic                     local_busy;
  logic                     local_not_held;
  logic                     unused_mode;

  // Bring the neighbor status into this clock
  bn_sync2 #(
      .WIDTH      (SYNC_W),
      .RESET_VALUE(SYNC_RESET)
  ) u_up_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({up_tier_i.in_reset, up_tier_i.busy, up_tier_i.held_busy}),
      .q    (up_sync)
  );

  bn_sync2 #(
      .WIDTH      (SYNC_W),
      .RESET_VALUE(SYNC_RESET)
  ) u_down_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({down_tier_i.in_reset, down_tier_i.busy, down_tier_i.held_busy}),
      .q    (down_sync)
  );

  // Neighbor modes are compared by the register block, not here
  assign unused_mode = ^{up_tier_i.mode, down_tier_i.mode};

  assign {up_in_reset, up_busy, up_not_held} = up_sync;
  assign {down_in_reset, down_busy, down_not_held} = down_sync;

  // Detect a reset arriving
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_in_reset_q   <= 1'b0;
      down_in_reset_q <= 1'b0;
      quiet_q         <= 1'b0;
    end else begin
      up_in_reset_q   <= up_in_reset;
      down_in_reset_q <= down_in_reset;
      quiet_q         <= quiet_i;
    end
  end

  assign reset_seen   = (up_in_reset && !up_in_reset_q) || (down_in_reset && !down_in_reset_q);
  assign any_in_reset = up_in_reset || down_in_reset;

  // Arm each side once it reads held low after this tier's reset and the latest reset report
  // A held_busy edge from before a reset event can arrive after the event, so a side is
  // disarmed while any in_reset is seen. The synchronizer reset value never arms a side.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_armed_q   <= 1'b0;
      down_armed_q <= 1'b0;
    end else if (any_in_reset) begin
      up_armed_q   <= 1'b0;
      down_armed_q <= 1'b0;
    end else begin
      up_armed_q   <= up_armed_q || !up_not_held;
      down_armed_q <= down_armed_q || !down_not_held;
    end
  end

  // Take a neighbor leaving only from an armed side and with no reset reported
  assign up_left = up_armed_q && up_not_held && !any_in_reset;
  assign down_left = down_armed_q && down_not_held && !any_in_reset;
  assign neighbor_left = up_left || down_left;

  // Whole network quiet: this tier and every tier beyond each neighbor
  assign network_quiet = quiet_q && !up_busy && !down_busy && !up_in_reset && !down_in_reset;

  // Step the recovery state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= REC_RECOVER;
      quiet_count_q <= '0;
    end else begin
      case (state_q)
        REC_RUN: begin
          quiet_count_q <= '0;
          if (reset_seen) begin
            state_q <= REC_RECOVER;
          end
        end
        REC_RECOVER: begin
          if (!network_quiet || reset_seen) begin
            quiet_count_q <= '0;
          end else if (quiet_count_q != COUNT_W'(QUIET_CYCLES)) begin
            quiet_count_q <= quiet_count_q + 1'b1;
          end
          // Recheck the network on the leaving cycle, because an in_reset can arrive just as
          // the count completes
          if (neighbor_left || (network_quiet && quiet_count_q == COUNT_W'(QUIET_CYCLES))) begin
            state_q <= REC_RUN;
          end
        end
        default: state_q <= REC_RECOVER;
      endcase
    end
  end

  assign recover_o = state_q == REC_RECOVER;

  // Report toward each neighbor this tier merged with the tiers on the far side
  assign local_busy = !quiet_q || state_q != REC_RECOVER;
  assign local_not_held = state_q != REC_RECOVER;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_tier_o   <= '{in_reset: 1'b1, busy: 1'b1, held_busy: 1'b0, mode: mode_i};
      down_tier_o <= '{in_reset: 1'b1, busy: 1'b1, held_busy: 1'b0, mode: mode_i};
    end else begin
      up_tier_o.in_reset    <= down_in_reset;
      up_tier_o.busy        <= local_busy || down_busy;
      up_tier_o.held_busy   <= local_not_held || down_left;
      up_tier_o.mode        <= mode_i;
      down_tier_o.in_reset  <= up_in_reset;
      down_tier_o.busy      <= local_busy || up_busy;
      down_tier_o.held_busy <= local_not_held || up_left;
      down_tier_o.mode      <= mode_i;
    end
  end

endmodule
