// Vertical link state

module bn_vlink_ctrl (
    input  logic clk,
    input  logic rst_n,
    input  logic rst_link_n,
    input  logic enable_i,
    input  logic enable_next_i,
    input  logic far_alive_i,
    input  logic bond_zero_i,
    input  logic primed_i,
    output logic alive_o,
    output logic up_o,
    output logic session_up_o,
    output logic up_next_o,
    output logic clear_o,
    output logic settled_o,
    output logic edge_o,
    output logic edge_next_o
);

  // Cycles the local alive stays low before the session counters are cleared, so the far end
  // has stopped reading them, and cycles the cleared values settle before alive rises again
  localparam int unsigned QUIET_WAIT = 8;
  localparam int unsigned SETTLE_WAIT = 4;
  localparam int unsigned COUNT_W = $clog2(QUIET_WAIT + SETTLE_WAIT + 1);

  // A far end in reset also reads as all zero, so the tie-off is believed only after it has
  // lasted far longer than any reset
  localparam int unsigned EDGE_WAIT_W = 8;

  typedef enum logic [1:0] {
    LINK_DOWN  = 2'd0,
    LINK_READY = 2'd1,
    LINK_UP    = 2'd2
  } link_state_e;

  link_state_e state;
  link_state_e state_next;
  logic [COUNT_W-1:0] down_count;
  logic far_seen_low;
  logic far_alive;
  logic bond_zero;
  logic [EDGE_WAIT_W-1:0] edge_count;

  // Synchronize the far alive
  bn_sync2 #(
      .WIDTH(1)
  ) u_alive_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (far_alive_i),
      .q    (far_alive)
  );

  // Synchronize the edge tie-off
  bn_sync2 #(
      .WIDTH(1)
  ) u_edge_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (bond_zero_i),
      .q    (bond_zero)
  );

  // Filter the tie-off
  always_ff @(posedge clk) begin
    if (!rst_n || !bond_zero) begin
      edge_count <= '0;
    end else if (edge_count != '1) begin
      edge_count <= edge_count + 1'b1;
    end
  end

  assign edge_o = (edge_count == '1);
  assign edge_next_o = rst_n && bond_zero && (edge_count[EDGE_WAIT_W-1:1] == '1);

  // Choose the next state
  always_comb begin
    state_next = state;
    case (state)
      LINK_DOWN: begin
        if (enable_i && (down_count == COUNT_W'(QUIET_WAIT + SETTLE_WAIT)) && far_seen_low
            && primed_i) begin
          state_next = LINK_READY;
        end
      end
      LINK_READY: begin
        if (!enable_i) begin
          state_next = LINK_DOWN;
        end else if (far_alive) begin
          state_next = LINK_UP;
        end
      end
      LINK_UP: begin
        if (!enable_i || !far_alive) begin
          state_next = LINK_DOWN;
        end
      end
      default: state_next = LINK_DOWN;
    endcase
  end

  // Find the next session flag for the copies outside
  assign up_next_o = rst_n && rst_link_n && (state_next == LINK_UP) && enable_next_i;

  // Advance the state and the flags that leave the unit
  // The link reset is the reset of the session flops, so alive and up fall at the edge after it
  // is asserted and reach the bond and the FIFO pointers from flops. Both also take the next
  // enable, so they fall in the cycle the enable does, a cycle before the state.
  always_ff @(posedge clk) begin
    if (!rst_n || !rst_link_n) begin
      state      <= LINK_DOWN;
      down_count <= '0;
      alive_o    <= 1'b0;
      up_o       <= 1'b0;
    end else begin
      state   <= state_next;
      alive_o <= (state_next != LINK_DOWN) && enable_next_i;
      up_o    <= up_next_o;
      if (state_next != LINK_DOWN) begin
        down_count <= '0;
      end else if (down_count != COUNT_W'(QUIET_WAIT + SETTLE_WAIT)) begin
        down_count <= down_count + 1'b1;
      end
    end
  end

  // Record the far end low
  // A core reset counts as having seen the far end low. The far end leaves its session within a
  // few cycles of our alive dropping, long before our reset and settle time have passed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      far_seen_low <= 1'b1;
    end else begin
      if (state != LINK_DOWN) begin
        far_seen_low <= !far_alive;
      end else if (!far_alive) begin
        far_seen_low <= 1'b1;
      end
    end
  end

  // Drive the session status
  // The session flag flop feeds only the credit toward the router and the status ports, so its
  // net stays light on the vertical credit path. The rest of the link reads the same value from
  // the state and the registered enable.
  assign session_up_o = (state == LINK_UP) && enable_i;
  assign clear_o = (state == LINK_DOWN) && (down_count >= COUNT_W'(QUIET_WAIT));
  assign settled_o = (state == LINK_READY)
      || ((state == LINK_DOWN) && (down_count == COUNT_W'(QUIET_WAIT + SETTLE_WAIT)));

endmodule
