// Vertical link adapter

module bn_vlink
  import bn_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    rst_link_n,
    input  logic                    router_run_i,
    input  logic                    router_on_i,
    input  logic                    router_rst_n_next_i,
    input  logic                    router_drained_i,
    input  logic                    sleep_i,
           bn_link_if.rx            from_router,
    input  logic                    ahead_valid_i,
    input  logic         [VC_W-1:0] ahead_vc_i,
           bn_link_if.tx            to_router,
    output bond_fwd_t               fwd_o,
    input  bond_bwd_t               bwd_i,
    input  bond_fwd_t               fwd_i,
    output bond_bwd_t               bwd_o,
    output logic                    far_sleep_o,
    output logic                    far_hold_o,
    output logic                    link_up_o,
    output logic                    edge_o,
    output logic                    idle_o
);

  logic alive;
  logic tier_up;
  logic router_live;
  logic wake_q;
  logic link_up;
  logic session_up;
  logic link_up_next;
  logic clear;
  logic far_edge;
  logic far_edge_next;
  logic bond_zero;
  logic primed;
  logic tx_idle;
  logic tx_empty;
  logic rx_idle;
  logic tx_quiet;
  logic rx_quiet;
  logic far_wake;
  logic far_sleep;
  logic far_hold;
  logic hold_q;
  logic asleep;
  logic settled;
  logic link_en;
  logic link_clk;

  // Stop the data path clock while the router is stopped and the link has nothing to do
  // The link state, the synchronizers and the wake flags stay on the tier clock, so a far write
  // pointer, credit or session change turns the clock back on.
  // The router's side is the registered enable of bn_pwr, because the router's own clock enable
  // settles too late for this gate. A stopped router that is clocked for an arrival or a flag
  // change is idle and hands the link nothing in that cycle. What the arrival starts reaches the
  // link once bn_pwr has returned the router to Active. A credit or flit that the link hands a
  // stopped router still moves the link's own counters, so it turns the clock on itself.
  assign link_en = !rst_n || router_run_i || !tx_quiet || !rx_quiet || to_router.valid
      || (from_router.credit != '0);

  bn_clk_gate u_cg (
      .clk    (clk),
      .en     (link_en),
      .test_en(1'b0),
      .gclk   (link_clk)
  );

  // An all-zero bond input is a tie-off at the stack end
  // The entry is left out because it is not reset, so an unwritten far FIFO cannot make the
  // edge flag unknown.
  assign bond_zero = !fwd_i.alive && !fwd_i.wake && !fwd_i.sleep && (fwd_i.wptr_gray == '0)
      && (bwd_i == '0);

  // Register the router's link flag
  // A router that powers off ends the session as a link reset of this end would, a cycle after
  // the flag falls.
  logic router_on_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      router_on_q <= 1'b0;
    end else begin
      router_on_q <= router_on_i;
    end
  end

  // Mark the tier out of link reset toward the router
  always_ff @(posedge clk) begin
    if (!rst_n || !rst_link_n) begin
      tier_up <= 1'b0;
    end else begin
      tier_up <= 1'b1;
    end
  end

  // Copy the router domain reset
  // bn_pwr hands over the reset of its next step, so this copy changes at the same edge as the
  // router's own reset and closes the credit toward the router in the first cycle of it. The
  // copy follows that decode in every cycle, in reset too, so it needs no reset of its own.
  always_ff @(posedge clk) begin
    router_live <= router_rst_n_next_i;
  end

  // Delay the core reset for the flops that the far tier reads
  // A power-on reset starts the link and core resets together, and alive falls only at the first
  // edge of it. The pointers and credit counts on the bond therefore return to zero one edge
  // later, so the far end never sees them move back before alive falls.
  logic bond_rst_n;

  always_ff @(posedge clk) begin
    bond_rst_n <= rst_n;
  end

  // Link state
  bn_vlink_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_link_n   (rst_link_n),
      .enable_i     (router_on_q),
      .enable_next_i(router_on_i),
      .far_alive_i  (fwd_i.alive),
      .bond_zero_i  (bond_zero),
      .primed_i     (primed),
      .alive_o      (alive),
      .up_o         (link_up),
      .session_up_o (session_up),
      .up_next_o    (link_up_next),
      .clear_o      (clear),
      .settled_o    (settled),
      .edge_o       (far_edge),
      .edge_next_o  (far_edge_next)
  );

  // Register the terms of the credit toward the router
  // The edge flag and the router domain reset copy drive many loads, so the credit reads flops
  // of its own, one with the reset copy and one with the edge flag of a session that is down. The
  // session flag flop drives only the credit and the status ports. The reset copy enters its flop
  // through the reset gate alone, because it settles late in the cycle.
  logic offer_live;
  logic offer_edge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_live <= 1'b0;
      offer_edge <= 1'b0;
    end else begin
      offer_live <= router_rst_n_next_i;
      offer_edge <= !link_up_next && far_edge_next;
    end
  end

  // One end sleeps, so the session stays down until it wakes
  assign asleep = far_sleep || !router_on_i;

  // Sender toward the far tier
  // Toward the router each side is up whenever this tier is out of link reset, so the router
  // never sees a bond session end. Credits stay consistent across it here.
  bn_vlink_tx u_tx (
      .clk          (link_clk),
      .aon_clk      (clk),
      .rst_n        (rst_n),
      .bond_rst_n_i (bond_rst_n),
      .router_live_i(router_live),
      .tier_up_i    (tier_up),
      .up_i         (session_up),
      .clear_i      (clear),
      .edge_i       (far_edge),
      .asleep_i     (asleep && settled),
      .offer_live_i (offer_live),
      .offer_up_i   (link_up),
      .offer_edge_i (offer_edge),
      .from_router  (from_router),
      .ahead_valid_i(ahead_valid_i),
      .ahead_vc_i   (ahead_vc_i),
      .entry_o      (fwd_o.entry),
      .wptr_gray_o  (fwd_o.wptr_gray),
      .rptr_gray_i  (bwd_i.rptr_gray),
      .credit_gray_i(bwd_i.credit_gray),
      .empty_o      (tx_empty),
      .idle_o       (tx_idle),
      .quiet_o      (tx_quiet)
  );

  // Receiver from the far tier
  bn_vlink_rx u_rx (
      .clk          (link_clk),
      .aon_clk      (clk),
      .rst_n        (rst_n),
      .bond_rst_n_i (bond_rst_n),
      .router_live_i(router_live),
      .up_i         (session_up),
      .up_flop_i    (link_up),
      .clear_i      (clear),
      .edge_i       (far_edge),
      .asleep_i     (asleep && settled),
      .far_sleep_i  (far_sleep || hold_q),
      .wake_i       (far_wake),
      .to_router    (to_router),
      .entry_i      (fwd_i.entry),
      .wptr_gray_i  (fwd_i.wptr_gray),
      .rptr_gray_o  (bwd_o.rptr_gray),
      .credit_gray_o(bwd_o.credit_gray),
      .primed_o     (primed),
      .idle_o       (rx_idle),
      .quiet_o      (rx_quiet)
  );

  // Stretch the router's wake over the bond
  // The wake is a one-cycle pulse, and the far clock may sample it at either edge, so it is held
  // for WAKE_HOLD cycles. The bond bit is a flop of its own, loaded with the count's next value.
  localparam int unsigned WAKE_HOLD = 3;
  localparam int unsigned WAKE_W = $clog2(WAKE_HOLD + 1);

  logic [WAKE_W-1:0] wake_count;
  logic [WAKE_W-1:0] wake_count_next;

  always_comb begin
    wake_count_next = wake_count;
    if (from_router.wake) begin
      wake_count_next = WAKE_W'(WAKE_HOLD);
    end else if (wake_count != '0) begin
      wake_count_next = wake_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_count <= '0;
      wake_q     <= 1'b0;
    end else begin
      wake_count <= wake_count_next;
      wake_q     <= wake_count_next != '0;
    end
  end

  // Synchronize the far wake
  bn_sync2 #(
      .WIDTH(1)
  ) u_wake_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (fwd_i.wake),
      .q    (far_wake)
  );

  // Synchronize the far sleep and the far answer to ours
  bn_sync2 #(
      .WIDTH(1)
  ) u_sleep_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (fwd_i.sleep),
      .q    (far_sleep)
  );

  bn_sync2 #(
      .WIDTH(1)
  ) u_hold_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (bwd_i.hold),
      .q    (far_hold)
  );

  // Answer the far sleep once nothing is left in the crossing FIFO as this end sees it
  // A session that is down has nothing in flight, and its pointers clear at each end at a
  // different time, so they are not compared then. The answer stays until the far sleep falls,
  // because the credits of flits from the far router keep crossing after it.

  bn_sticky_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .sleep_i(far_sleep),
      .ready_i(router_drained_i && (tx_empty || !session_up) && !from_router.valid
          && !from_router.cost.valid),
      .hold_o(hold_q)
  );

  // Drive the bond flags
  assign fwd_o.alive = alive;
  assign fwd_o.wake  = wake_q;
  assign fwd_o.sleep = sleep_i;
  assign bwd_o.alive = alive;
  assign bwd_o.hold  = hold_q;

  // Flags toward the router
  assign far_sleep_o = far_sleep;
  assign far_hold_o  = far_hold;

  // The router's alive and the router input's ready carry nothing the link needs
  logic unused_flags;

  assign unused_flags = from_router.alive ^ from_router.sleep ^ to_router.ready ^ to_router.hold;

  // Report status
  assign link_up_o = link_up;
  assign edge_o    = far_edge;
  assign idle_o    = far_edge || (tx_idle && rx_idle);

endmodule
