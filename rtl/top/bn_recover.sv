// Tier recovery controller

module bn_recover
  import bn_pkg::*;
#(
    parameter int unsigned QUIET_CYCLES = 16
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       up_absent_i,
    input  logic       down_absent_i,
    input  logic       quiet_i,
    input  bond_tier_t up_tier_i,
    input  bond_tier_t down_tier_i,
    output bond_tier_t up_tier_o,
    output bond_tier_t down_tier_o,
    output logic       recover_o,
    output logic       all_held_idle_o,

    // Mode agreement along the stack
    input  route_mode_e mode_i,
    input  logic        mode_known_i,
    input  route_mode_e mode_next_i,
    input  logic        mode_known_next_i,
    output logic        mode_adopt_o,
    output route_mode_e mode_adopt_value_o,
    output logic        mode_default_o,
    output logic        mode_match_o
);

  localparam int unsigned COUNT_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned SYNC_W = 5;

  // Bond mode value of a tier whose mode is not known
  localparam logic [1:0] MODE_UNKNOWN = 2'd3;

  // Synchronizers start at busy, not held and mode unknown, so that stale status never reads as
  // quiet or as a mode
  localparam logic [SYNC_W-1:0] SYNC_RESET = {3'b011, MODE_UNKNOWN};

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
  logic                     quiet_exit;
  logic       [        1:0] up_mode;
  logic       [        1:0] down_mode;
  logic       [        1:0] up_mode_last_q;
  logic       [        1:0] down_mode_last_q;
  logic       [        1:0] up_mode_q;
  logic       [        1:0] down_mode_q;
  logic       [        1:0] own_mode;
  logic                     up_agrees;
  logic                     down_agrees;
  logic       [        1:0] up_mode_next;
  logic       [        1:0] down_mode_next;
  logic       [        1:0] own_mode_next;
  logic                     mode_match_q;

  // Bring the neighbor status into this clock
  bn_sync2 #(
      .WIDTH      (SYNC_W),
      .RESET_VALUE(SYNC_RESET)
  ) u_up_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({up_tier_i.in_reset, up_tier_i.busy, up_tier_i.held_busy, up_tier_i.mode}),
      .q    (up_sync)
  );

  bn_sync2 #(
      .WIDTH      (SYNC_W),
      .RESET_VALUE(SYNC_RESET)
  ) u_down_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({down_tier_i.in_reset, down_tier_i.busy, down_tier_i.held_busy, down_tier_i.mode}),
      .q    (down_sync)
  );

  assign {up_in_reset, up_busy, up_not_held, up_mode} = up_sync;
  assign {down_in_reset, down_busy, down_not_held, down_mode} = down_sync;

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
          if (neighbor_left || quiet_exit) begin
            state_q <= REC_RUN;
          end
        end
        default: state_q <= REC_RECOVER;
      endcase
    end
  end

  assign quiet_exit = state_q == REC_RECOVER && network_quiet &&
      quiet_count_q == COUNT_W'(QUIET_CYCLES);

  assign recover_o = state_q == REC_RECOVER;
  assign all_held_idle_o = network_quiet;

  // Keep each neighbor mode once it has read the same for two cycles
  // The two bits can leave the synchronizer one cycle apart while a mode changes, and the value
  // between them must not be adopted or compared.
  always_comb begin
    up_mode_next   = up_mode_q;
    down_mode_next = down_mode_q;
    if (up_mode == up_mode_last_q) begin
      up_mode_next = up_absent_i ? MODE_UNKNOWN : up_mode;
    end
    if (down_mode == down_mode_last_q) begin
      down_mode_next = down_absent_i ? MODE_UNKNOWN : down_mode;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_mode_last_q   <= MODE_UNKNOWN;
      down_mode_last_q <= MODE_UNKNOWN;
      up_mode_q        <= MODE_UNKNOWN;
      down_mode_q      <= MODE_UNKNOWN;
    end else begin
      up_mode_last_q   <= up_mode;
      down_mode_last_q <= down_mode;
      up_mode_q        <= up_mode_next;
      down_mode_q      <= down_mode_next;
    end
  end

  // Report a mode beyond this tier only where every tier on that side knows it and agrees
  assign own_mode = mode_known_i ? mode_i : MODE_UNKNOWN;
  assign up_agrees = up_absent_i || up_mode_q == own_mode;
  assign down_agrees = down_absent_i || down_mode_q == own_mode;

  // Adopt a mode that one side agrees on, or the reset value when neither side offers one
  // The reset value is taken only when leaving recovery. By then every tier has been out of reset
  // for QUIET_CYCLES, longer than a known mode takes to be adopted across the stack. It is taken
  // on a neighbor's exit too, because a tier that chose the reset value reports 3 toward a side
  // that does not yet agree, and its neighbors would otherwise wait for each other.

  assign mode_adopt_o = !mode_known_i && (up_mode_q != MODE_UNKNOWN || down_mode_q != MODE_UNKNOWN);
  assign mode_adopt_value_o = route_mode_e'(up_mode_q != MODE_UNKNOWN ? up_mode_q : down_mode_q);
  assign mode_default_o = !mode_known_i && state_q == REC_RECOVER && (neighbor_left || quiet_exit)
      && up_mode_q == MODE_UNKNOWN && down_mode_q == MODE_UNKNOWN;

  // Agree once the whole stack knows this tier's mode
  // The agreement holds injection in every tile, so it leaves from a flop loaded from the next
  // neighbor modes and the register block's next mode, with no cycle of lag.
  assign own_mode_next = mode_known_next_i ? mode_next_i : MODE_UNKNOWN;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_match_q <= mode_known_next_i && up_absent_i && down_absent_i;
    end else begin
      mode_match_q <= mode_known_next_i && (up_absent_i || up_mode_next == own_mode_next)
          && (down_absent_i || down_mode_next == own_mode_next);
    end
  end

  assign mode_match_o = mode_match_q;

  // Report toward each neighbor this tier merged with the tiers on the far side
  // The tiles count a tier held by HOLD.INJECT or by a mode disagreement as held, so a drained
  // tier outside recovery reads as quiet.
  assign local_busy = !quiet_q;
  assign local_not_held = state_q != REC_RECOVER;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_tier_o   <= '{in_reset: 1'b1, busy: 1'b1, held_busy: 1'b0, mode: route_mode_e'(own_mode)};
      down_tier_o <= '{in_reset: 1'b1, busy: 1'b1, held_busy: 1'b0, mode: route_mode_e'(own_mode)};
    end else begin
      up_tier_o.in_reset    <= down_in_reset;
      up_tier_o.busy        <= local_busy || down_busy;
      up_tier_o.held_busy   <= local_not_held || down_left;
      up_tier_o.mode        <= route_mode_e'(down_agrees ? own_mode : MODE_UNKNOWN);
      down_tier_o.in_reset  <= up_in_reset;
      down_tier_o.busy      <= local_busy || up_busy;
      down_tier_o.held_busy <= local_not_held || up_left;
      down_tier_o.mode      <= route_mode_e'(up_agrees ? own_mode : MODE_UNKNOWN);
    end
  end

endmodule
