// Vertical link receiver

module bn_vlink_rx
  import bn_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         aon_clk,
    input  logic                                         rst_n,
    input  logic                                         bond_rst_n_i,
    input  logic                                         router_live_i,
    input  logic                                         up_i,
    input  logic                                         up_flop_i,
    input  logic                                         clear_i,
    input  logic                                         edge_i,
    input  logic                                         asleep_i,
    input  logic                                         far_sleep_i,
    input  logic                                         wake_i,
           bn_link_if.tx                                 to_router,
    input  vlink_entry_t                                 entry_i,
    input  logic         [VLINK_PTR_W-1:0]               wptr_gray_i,
    output logic         [VLINK_PTR_W-1:0]               rptr_gray_o,
    output logic         [    NUM_VCS-1:0][CREDIT_W-1:0] credit_gray_o,
    output logic                                         primed_o,
    output logic                                         idle_o,
    output logic                                         quiet_o
);

  localparam int unsigned LENT_W = CREDIT_W + 2;

  typedef logic [VLINK_PTR_W-1:0] ptr_t;
  typedef logic [CREDIT_W-1:0] count_t;
  typedef logic signed [LENT_W-1:0] lent_t;

  function automatic count_t count_gray_inc(input count_t gray);
    count_t bin;
    bin[CREDIT_W-1] = gray[CREDIT_W-1];
    for (int i = CREDIT_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    bin = bin + 1'b1;
    return bin ^ (bin >> 1);
  endfunction

  ptr_t wptr_sync;
  ptr_t rptr;
  ptr_t rptr_gray;

  // Per-VC state
  // own counts the router's free input slots that it has credited to this link, and lent the
  // ones passed on to the far sender in this session. lent can go negative for a while after a
  // far-only reset, when the far router spends credits it kept from the last session before
  // this end has lent them again.
  count_t own[NUM_VCS];
  lent_t lent[NUM_VCS];
  logic [NUM_VCS-1:0] due_nz;
  count_t credit_gray[NUM_VCS];
  logic [NUM_VCS-1:0] open_packet;
  logic [NUM_VCS-1:0] cut;
  logic [NUM_VCS-1:0] lend;
  logic [NUM_VCS-1:0] poison_want;
  logic [NUM_VCS-1:0] flit_to_router;
  logic [NUM_VCS-1:0] flit_from_bond;

  // Synchronize the far write pointer
  bn_sync2 #(
      .WIDTH(VLINK_PTR_W)
  ) u_wptr_sync (
      .clk  (aon_clk),
      .rst_n(rst_n),
      .d    (wptr_gray_i),
      .q    (wptr_sync)
  );

  // Read one entry a cycle while the link is up
  logic entry_read;
  logic bond_flit;

  assign entry_read = up_i && (wptr_sync != rptr_gray);
  assign bond_flit  = entry_read && entry_i.flit_valid;

  always_ff @(posedge clk) begin
    if (!bond_rst_n_i || clear_i) begin
      rptr      <= '0;
      rptr_gray <= '0;
    end else if (entry_read) begin
      rptr      <= rptr + 1'b1;
      rptr_gray <= (rptr + 1'b1) ^ ((rptr + 1'b1) >> 1);
    end
  end

  assign rptr_gray_o = rptr_gray;

  // Pick a VC to close with a poisoned tail
  // A packet cut by the end of a session is closed as soon as its VC has a free input slot and
  // the router input is not taken by a flit from the bond. The link does not wait for this, so
  // other VCs restart even when the cut packet's VC is full and drains only once they do.
  localparam int unsigned STARVE_W = 3;

  logic poison_valid;
  logic [VC_W-1:0] poison_vc;
  logic poison_ready;
  logic [STARVE_W-1:0] starve_count;
  logic hold_lend;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_want
    assign poison_want[v] = cut[v] && (own[v] != '0);
  end

  assign poison_ready = (poison_want != '0);
  assign poison_valid = poison_ready && !bond_flit;

  always_comb begin
    poison_vc = '0;
    for (int v = NUM_VCS - 1; v >= 0; v--) begin
      if (poison_want[v]) poison_vc = VC_W'(v);
    end
  end

  // Stop lending on every VC while a poisoned tail keeps losing the router input, so the far
  // sender runs out of credits and leaves it a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starve_count <= '0;
    end else if (!poison_ready || poison_valid) begin
      starve_count <= '0;
    end else if (!hold_lend) begin
      starve_count <= starve_count + 1'b1;
    end
  end

  assign hold_lend = (starve_count == '1);

  // Drive the router input
  // Bond data is passed only in a read cycle, so an idle link does not toggle the input. A
  // poisoned tail can share a cycle with a cost-only entry.
  always_comb begin
    to_router.valid = bond_flit || poison_valid;
    to_router.vc    = poison_vc;
    to_router.flit  = '0;
    to_router.cost  = '0;
    if (entry_read) begin
      to_router.cost = entry_i.cost;
    end
    if (bond_flit) begin
      to_router.vc   = entry_i.vc;
      to_router.flit = entry_i.flit;
    end else if (poison_valid) begin
      to_router.flit.tail   = 1'b1;
      to_router.flit.poison = 1'b1;
    end
  end

  assign to_router.wake  = wake_i;
  assign to_router.sleep = far_sleep_i;
  // Report the session as alive so the router resends its cost table on every bring-up
  // The flag's own flop drives the port, because the router reads it early in the cycle.
  assign to_router.alive = up_flop_i;

  // Count credits and lend them across the bond
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    lent_t  unlent;
    logic   may_lend;
    count_t own_kept;
    count_t own_freed;
    lent_t  lent_kept;
    lent_t  lent_lent;

    assign flit_to_router[v] = to_router.valid && (to_router.vc == v);
    assign flit_from_bond[v] = flit_to_router[v] && bond_flit;

    // Lend a credit in the cycle it comes back from the router. A far router that asks to sleep
    // gets back only as many as it sent flits in this session (due).
    // The router's credit arrives late in the cycle, from its allocator, so everything else is
    // settled from flops before it and the credit only passes the last gate.
    assign unlent = lent_t'(own[v]) - lent[v];
    assign may_lend = up_i && (!far_sleep_i || due_nz[v]) && !cut[v] && !hold_lend;
    assign lend[v] = may_lend && ((unlent > 0) || ((unlent == 0) && to_router.credit[v]));

    // Prepare both next counts, so the credit and the lend only pick one
    assign own_kept = own[v] - count_t'(flit_to_router[v]);
    assign own_freed = own_kept + 1'b1;
    assign lent_kept = lent[v] - lent_t'(flit_from_bond[v]);
    assign lent_lent = lent_kept + 1'b1;

    bn_due_count #(
        .WIDTH(CREDIT_W)
    ) u_due (
        .clk      (clk),
        .clear_i  (!rst_n || !up_i),
        .advance_i(1'b1),
        .arrive_i (flit_from_bond[v]),
        .repay_i  (lend[v]),
        .owed_o   (due_nz[v])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        own[v]         <= '0;
        lent[v]        <= '0;
        open_packet[v] <= 1'b0;
        cut[v]         <= 1'b0;
      end else begin
        // A router reset after power-off advertises its whole depth again
        if (!router_live_i) begin
          own[v] <= '0;
        end else begin
          own[v] <= to_router.credit[v] ? own_freed : own_kept;
        end

        // Take back what the far sender held once the session ends
        if (!up_i) begin
          lent[v] <= '0;
        end else begin
          lent[v] <= lend[v] ? lent_lent : lent_kept;
        end

        if (flit_to_router[v]) begin
          open_packet[v] <= !to_router.flit.tail;
        end

        // Mark the packets a session end cuts; the poisoned tail clears the mark
        if (flit_to_router[v] && poison_valid) begin
          cut[v] <= 1'b0;
        end else if (!up_i && open_packet[v]) begin
          cut[v] <= 1'b1;
        end
      end
    end

    // Count the lent credits for the bond
    always_ff @(posedge clk) begin
      if (!bond_rst_n_i || clear_i) begin
        credit_gray[v] <= '0;
      end else if (lend[v]) begin
        credit_gray[v] <= count_gray_inc(credit_gray[v]);
      end
    end

    assign credit_gray_o[v] = credit_gray[v];
  end

  // Report bring-up progress
  // The router input advertises its whole depth after a core reset; waiting for it keeps credits
  // that the far router kept from the last session backed by real slots.
  logic all_own;

  always_comb begin
    all_own = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (own[v] != count_t'(DEPTH_VERT)) all_own = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !router_live_i) begin
      primed_o <= 1'b0;
    end else if (all_own) begin
      primed_o <= 1'b1;
    end
  end

  // Report idle
  logic credits_lent;

  always_comb begin
    credits_lent = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (lent_t'(own[v]) != lent[v]) credits_lent = 1'b0;
    end
  end

  assign idle_o = (up_i && (wptr_sync == rptr_gray) && credits_lent && (cut == '0))
      || (asleep_i && !up_i && (cut == '0));

  // Report when a stopped clock would change nothing
  // On a running link there is no entry to read and nothing to lend. Facing the stack end no
  // packet may wait for its poisoned tail.
  assign quiet_o = router_live_i && (starve_count == '0) && (cut == '0)
      && ((idle_o && !clear_i) || (!up_i && (edge_i || asleep_i) && (open_packet == '0)));

endmodule
