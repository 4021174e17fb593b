// Vertical link sender

module bn_vlink_tx
  import bn_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         aon_clk,
    input  logic                                         rst_n,
    input  logic                                         bond_rst_n_i,
    input  logic                                         router_live_i,
    input  logic                                         tier_up_i,
    input  logic                                         up_i,
    input  logic                                         clear_i,
    input  logic                                         edge_i,
    input  logic                                         asleep_i,
    input  logic                                         offer_live_i,
    input  logic                                         offer_up_i,
    input  logic                                         offer_edge_i,
           bn_link_if.rx                                 from_router,
    input  logic                                         ahead_valid_i,
    input  logic         [       VC_W-1:0]               ahead_vc_i,
    output vlink_entry_t                                 entry_o,
    output logic         [VLINK_PTR_W-1:0]               wptr_gray_o,
    input  logic         [VLINK_PTR_W-1:0]               rptr_gray_i,
    input  logic         [    NUM_VCS-1:0][CREDIT_W-1:0] credit_gray_i,
    output logic                                         empty_o,
    output logic                                         idle_o,
    output logic                                         quiet_o
);

  localparam int unsigned SLOT_W = $clog2(VLINK_FIFO_DEPTH);
  localparam int unsigned OWE_W = 6;

  typedef logic [VLINK_PTR_W-1:0] ptr_t;
  typedef logic [CREDIT_W-1:0] count_t;
  typedef logic signed [OWE_W-1:0] owe_t;

  function automatic logic [SLOT_W-1:0] ptr_slot(input ptr_t gray);
    ptr_t bin;
    bin[VLINK_PTR_W-1] = gray[VLINK_PTR_W-1];
    for (int i = VLINK_PTR_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin[SLOT_W-1:0];
  endfunction

  function automatic count_t count_gray_inc(input count_t gray);
    count_t bin;
    bin[CREDIT_W-1] = gray[CREDIT_W-1];
    for (int i = CREDIT_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    bin = bin + 1'b1;
    return bin ^ (bin >> 1);
  endfunction

  // Crossing FIFO in flops
  vlink_entry_t fifo_mem[VLINK_FIFO_DEPTH];
  ptr_t wptr;
  ptr_t wptr_gray;
  ptr_t rptr_sync;

  // Per-VC packet and credit state
  logic [NUM_VCS-1:0] open_packet;
  logic [NUM_VCS-1:0] discard;
  logic [NUM_VCS-1:0] drop;
  logic [NUM_VCS-1:0] returned;
  logic [NUM_VCS-1:0] arrival;
  logic [NUM_VCS-1:0] pulse;
  count_t delivered_gray[NUM_VCS];
  count_t credit_sync[NUM_VCS];
  count_t held[NUM_VCS];
  count_t held_next[NUM_VCS];
  count_t refund[NUM_VCS];
  count_t refund_next[NUM_VCS];
  logic [NUM_VCS-1:0] refund_nz;
  logic [NUM_VCS-1:0] held_short;
  logic [NUM_VCS-1:0] repay;
  owe_t owe[NUM_VCS];
  owe_t owe_next[NUM_VCS];
  logic [NUM_VCS-1:0] owe_positive;
  logic [NUM_VCS-1:0] owe_zero;

  // Claim a slot for the flit entering the router's output register
  // The write pointer advances a cycle before the entry is written, so it crosses the bond a
  // cycle sooner. The far end reads the entry at least 1 + p cycles after the pointer changes,
  // and the entry is stable for at least a full cycle by then. A flit is kept when the link is
  // up and its VC is not discarding, counting the flit now in the output register. A cost entry
  // claims its slot in the cycle it arrives and is written from cost_q.
  logic [NUM_VCS-1:0] discard_ahead;
  logic keep_ahead;
  logic entry_claim;
  logic store_q;
  logic keep_q;
  logic [SLOT_W-1:0] store_slot_q;
  cost_msg_t cost_q;
  vlink_entry_t entry_in;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_drop
    assign drop[v] = from_router.valid && (from_router.vc == v) && !keep_q;
    assign discard_ahead[v] = drop[v] ? !from_router.flit.tail : discard[v];
  end

  assign keep_ahead  = ahead_valid_i && up_i && !discard_ahead[ahead_vc_i];
  assign entry_claim = up_i && (keep_ahead || from_router.cost.valid);

  // Advance the write pointer
  always_ff @(posedge clk) begin
    if (!bond_rst_n_i || clear_i) begin
      wptr      <= '0;
      wptr_gray <= '0;
    end else if (entry_claim) begin
      wptr      <= wptr + 1'b1;
      wptr_gray <= (wptr + 1'b1) ^ ((wptr + 1'b1) >> 1);
    end
  end

  assign wptr_gray_o = wptr_gray;

  // Remember the claimed slot
  // A claimed slot is always written in the next cycle, also across a link-down, a clear or the
  // first edge of a reset, so the pointer never names an entry that was not stored.
  always_ff @(posedge clk) begin
    if (!bond_rst_n_i) begin
      store_q <= 1'b0;
      keep_q  <= 1'b0;
      cost_q  <= '0;
    end else begin
      store_q <= entry_claim;
      keep_q  <= keep_ahead;
      cost_q  <= (up_i && from_router.cost.valid) ? from_router.cost : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_claim) begin
      store_slot_q <= wptr[SLOT_W-1:0];
    end
  end

  // Store the entry from the output register
  // A flit that a router reset took from the output register leaves its claimed slot empty.
  always_comb begin
    entry_in            = '0;
    entry_in.flit_valid = keep_q && from_router.valid;
    entry_in.vc         = from_router.vc;
    entry_in.flit       = from_router.flit;
    entry_in.cost       = cost_q;
  end

  always_ff @(posedge clk) begin
    if (store_q) begin
      fifo_mem[store_slot_q] <= entry_in;
    end
  end

  // Present the entry the far receiver points at
  // The far read pointer is used as an address without synchronization. The entry it selects
  // was written at least one far cycle before the far end could see it.
  logic [SLOT_W-1:0] read_slot;

  assign read_slot = ptr_slot(rptr_gray_i);
  assign entry_o   = fifo_mem[read_slot];

  // Synchronize the far read pointer
  // The far end may advance twice within one local cycle while the phase drifts, so the
  // synchronizer's one-bit gray check is left off here and the sources are checked instead.
  bn_sync2 #(
      .WIDTH(VLINK_PTR_W)
  ) u_rptr_sync (
      .clk  (aon_clk),
      .rst_n(rst_n),
      .d    (rptr_gray_i),
      .q    (rptr_sync)
  );

  // Track packets and credits per VC
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic flit_here;

    assign flit_here = from_router.valid && (from_router.vc == v);

    bn_sync2 #(
        .WIDTH(CREDIT_W)
    ) u_credit_sync (
        .clk  (aon_clk),
        .rst_n(rst_n),
        .d    (credit_gray_i[v]),
        .q    (credit_sync[v])
    );

    // Take one returned credit a cycle; a second one seen in the same cycle waits
    assign returned[v] = credit_sync[v] != delivered_gray[v];
    assign arrival[v] = up_i && returned[v];

    // Pass a credit to the router when one is owed, without a register on the arrival path
    // With no far end the link acts as an empty receiver, so the router's credits stay home.
    // This path runs on into the router's allocator in the same cycle, so it starts only at
    // flops and never at the router's flit. The refund, owe and held tests are kept in flops of
    // their own, and the session, edge and reset copy terms come from lightly loaded flops
    // (offer_up_i, offer_edge_i, offer_live_i), so only the compare of the returned count and
    // two gates lie between the flops and the port. Registering the compare as well would add a
    // cycle to the vertical credit loop, because its input is the synchronizer's last stage.
    // Credits kept for a router that was powered off are repaid first, and they do not change
    // the owe count because the far end already backs them. The reset copy closes the credit in
    // the cycles the router is held in reset.
    assign pulse[v] = offer_live_i && (refund_nz[v]
        || (offer_up_i && (owe_positive[v] || (owe_zero[v] && returned[v])))
        || (offer_edge_i && held_short[v]));
    assign repay[v] = router_live_i && refund_nz[v];

    assign held_next[v] = held[v] + count_t'(pulse[v]) - count_t'(flit_here);

    // Hold the owe count at minus the router's credits while the link is down
    // The router keeps its credits across a link reset, so the first credits of a new session
    // back those before any more are passed on.
    always_comb begin
      if (!up_i) begin
        owe_next[v] = -owe_t'(held_next[v]) - owe_t'(refund[v]) + owe_t'(repay[v]);
      end else begin
        owe_next[v] = owe[v] + owe_t'(arrival[v]) + owe_t'(drop[v]) - owe_t'(pulse[v] && !repay[v]);
      end
    end

    // Keep the router's credits while its domain is reset after a power-off
    always_comb begin
      if (!router_live_i) begin
        refund_next[v] = refund[v] + held[v];
      end else if (repay[v]) begin
        refund_next[v] = refund[v] - 1'b1;
      end else begin
        refund_next[v] = refund[v];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        refund[v]    <= '0;
        refund_nz[v] <= 1'b0;
      end else begin
        refund[v]    <= refund_next[v];
        refund_nz[v] <= refund_next[v] != '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        delivered_gray[v] <= '0;
        held[v]           <= '0;
        held_short[v]     <= 1'b1;
        owe[v]            <= '0;
        owe_positive[v]   <= 1'b0;
        owe_zero[v]       <= 1'b1;
        open_packet[v]    <= 1'b0;
        discard[v]        <= 1'b0;
      end else begin
        held[v] <= router_live_i ? held_next[v] : '0;
        held_short[v] <= !router_live_i || (held_next[v] != count_t'(DEPTH_VERT));

        // Count credits returned by the far end
        if (clear_i) begin
          delivered_gray[v] <= '0;
        end else if (arrival[v]) begin
          delivered_gray[v] <= count_gray_inc(delivered_gray[v]);
        end

        owe[v]          <= owe_next[v];
        owe_positive[v] <= owe_next[v] > 0;
        owe_zero[v]     <= owe_next[v] == 0;

        // Follow packet boundaries
        if (!up_i) begin
          open_packet[v] <= 1'b0;
          discard[v]     <= flit_here ? !from_router.flit.tail : (discard[v] || open_packet[v]);
        end else if (drop[v]) begin
          discard[v] <= !from_router.flit.tail;
        end else if (flit_here) begin
          open_packet[v] <= !from_router.flit.tail;
        end
      end
    end
  end

  assign from_router.credit = pulse;
  assign from_router.ready  = tier_up_i;
  assign from_router.hold   = 1'b0;

  // Report idle
  logic credits_home;

  always_comb begin
    credits_home = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if ((held[v] != count_t'(DEPTH_VERT)) || (owe[v] != '0) || arrival[v] || discard[v]
          || refund_nz[v]) begin
        credits_home = 1'b0;
      end
    end
  end

  // A session held down by a sleeping end is idle once no credit is left to give the router
  // While the session is down nothing the router sent is in flight, and the first credits of the
  // next session back whatever count the router holds or the refund count keeps for it while its
  // domain is off. That count is home however small it is; a router that had no session since
  // its tier's reset holds none. Only a packet being dropped and a refund still being repaid to
  // a running router are work.
  logic down_home;

  always_comb begin
    down_home = asleep_i && !up_i;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (discard[v] || (router_live_i && refund_nz[v])) down_home = 1'b0;
    end
  end

  assign empty_o = wptr_gray == rptr_sync;
  assign idle_o  = (up_i && empty_o && credits_home) || down_home;

  // Report when a stopped clock would change nothing
  // On a running link no credit may wait or be owed. Facing the stack end, the router's credits
  // must all be home. Either way no packet may be in the middle of a discard.
  logic quiet_up;
  logic quiet_edge;
  logic quiet_asleep;

  always_comb begin
    quiet_up     = up_i && !clear_i && !store_q;
    quiet_edge   = !up_i && edge_i && !from_router.valid && !store_q;
    quiet_asleep = !up_i && asleep_i && !from_router.valid && !store_q;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (arrival[v] || !owe_zero[v] || discard[v] || refund_nz[v]) quiet_up = 1'b0;
      if ((held[v] != count_t'(DEPTH_VERT)) || discard[v] || refund_nz[v]) quiet_edge = 1'b0;
      if (discard[v] || refund_nz[v]) quiet_asleep = 1'b0;
    end
  end

  assign quiet_o = router_live_i && (quiet_up || quiet_edge || quiet_asleep);

endmodule
