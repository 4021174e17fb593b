// Formal harness around a vertical link pair

module bn_fv_vlink
  import bn_pkg::*;
  import bn_chk_pkg::*;
  import bn_fv_pkg::*;
#(
    parameter bit EAGER_ALL = 1'b0,
    parameter int unsigned BOUND = 9,
    // Tier B in step with tier A (0) or half a cycle after it (1)
    parameter int unsigned PHASE = 0,
    parameter bit DRIFT = 1'b0,
    parameter int unsigned FILL_MAX = 6,
    parameter bit FILL_ONLY = 1'b0,
    // Delay the bond by half a cycle each way, as a skewed bond bit can arrive
    parameter bit SKEW = 1'b0,
    // Add the invariants that make the credit and FIFO rules inductive (fixed phase, no skew)
    parameter bit INDUCT = 1'b0
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned RELEASE = 4;

  // Generate the two tier clocks, tier B at a phase offset that may drift
  logic clk_a;
  logic clk_b;
  logic [SIDES-1:0] clk;

  bn_fv_clocks u_clocks (
      .half (PHASE != 0),
      .drift(DRIFT),
      .clk_a(clk_a),
      .clk_b(clk_b)
  );

  assign clk = {clk_b, clk_a};

  // Pick the side and packet to follow, once
  logic chosen_side;
  logic [SIDES-1:0] chosen_done_q;
  logic [SIDES-1:0] mark_start;

  logic [63:0] chosen_free;

  bn_fv_anyconst u_chosen (.value(chosen_free));

  assign chosen_side = chosen_free[0];

  bn_link_if from_router[SIDES] ();
  bn_link_if to_router[SIDES] ();
  bond_fwd_t fwd[SIDES];
  bond_bwd_t bwd[SIDES];
  bond_fwd_t fwd_far[SIDES];
  bond_bwd_t bwd_far[SIDES];
  logic [SIDES-1:0] rst_n;
  logic [SIDES-1:0] enter;
  logic [SIDES-1:0][SEQ_W-1:0] enter_seq;
  logic [SIDES-1:0] leave;
  logic [SIDES-1:0][SEQ_W-1:0] leave_seq;
  logic [SIDES-1:0] start_rsp;
  logic [SIDES-1:0] ahead_valid;
  logic [SIDES-1:0][VC_W-1:0] ahead_vc;
  flit_t [SIDES-1:0] ahead_flit;
  logic [SIDES-1:0] chosen_rsp_q;

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    // Hold link and core reset for RELEASE cycles of this tier's clock
    logic [4:0] reset_count;

    initial reset_count = '0;

    always_ff @(posedge clk[s]) begin
      if (reset_count != 5'(RELEASE)) reset_count <= reset_count + 1;
    end

    assign rst_n[s] = (reset_count == 5'(RELEASE));

    always_ff @(posedge clk[s]) begin
      if (!rst_n[s]) chosen_done_q[s] <= 1'b0;
      else if (mark_start[s]) chosen_done_q[s] <= 1'b1;
    end

    bn_fv_src #(
        .PORT   (PORT_LOCAL),
        .VC_MASK(FILL_ONLY ? 4'b0000 : 4'b1111)
    ) u_src (
        .clk          (clk[s]),
        .rst_n        (rst_n[s]),
        .node_i       ('0),
        .live_i       (1'b1),
        .mode_i       (MODE_XYZ),
        .eager_rsp_i  (1'b1),
        .eager_all_i  (EAGER_ALL),
        .mark_enable_i(chosen_side == s && !chosen_done_q[s]),
        .mark_start_o (mark_start[s]),
        .valid_o      (ahead_valid[s]),
        .vc_o         (ahead_vc[s]),
        .flit_o       (ahead_flit[s]),
        .credit_i     (from_router[s].credit)
    );

    // Register the source's flit as the router's output register
    // The source stands for S2, so the link sees its valid and VC a cycle before the flit.
    always_ff @(posedge clk[s]) begin
      if (!rst_n[s]) begin
        from_router[s].valid <= 1'b0;
        from_router[s].vc    <= '0;
        from_router[s].flit  <= '0;
      end else begin
        from_router[s].valid <= ahead_valid[s];
        from_router[s].vc    <= ahead_vc[s];
        from_router[s].flit  <= ahead_flit[s];
      end
    end

    bn_fv_sink #(
        .DEPTH  (DEPTH_VERT),
        .VC_MASK(4'b1111)
    ) u_sink (
        .clk        (clk[s]),
        .rst_n      (rst_n[s]),
        .eager_rsp_i(1'b1),
        .eager_all_i(EAGER_ALL),
        .alive_i    (1'b1),
        .valid_i    (to_router[s].valid),
        .vc_i       (to_router[s].vc),
        .credit_o   (to_router[s].credit)
    );

    bn_fv_link_mon #(
        .DEPTH(DEPTH_VERT)
    ) u_in_mon (
        .clk         (clk[s]),
        .rst_n       (rst_n[s]),
        .valid_i     (from_router[s].valid),
        .vc_i        (from_router[s].vc),
        .flit_i      (from_router[s].flit),
        .credit_i    (from_router[s].credit),
        .chosen_o    (enter[s]),
        .chosen_seq_o(enter_seq[s])
    );

    // Judge the link toward the router under SKEW only in the step before each rising edge, where
    // the router samples it. The read pointer and the entry it selects cross the late bond within
    // the cycle, so the flit the receiver offers settles only half a cycle after the edge.
    logic settled;

    assign settled = !(SKEW && clk[s]);

    bn_fv_link_mon #(
        .DEPTH(DEPTH_VERT)
    ) u_out_mon (
        .clk         (clk[s]),
        .rst_n       (rst_n[s]),
        .valid_i     (to_router[s].valid && settled),
        .vc_i        (to_router[s].vc),
        .flit_i      (to_router[s].flit),
        .credit_i    (to_router[s].credit),
        .chosen_o    (leave[s]),
        .chosen_seq_o(leave_seq[s])
    );

    assign start_rsp[s] = mark_start[s] && ahead_vc[s][1];

    // Send a free cost entry in any cycle when only the FIFO occupancy is proved
    // Cost entries need no credit, so they can fill the FIFO in every pattern that flits can.
    cost_msg_t cost_next;
    cost_msg_t cost_q;

    logic [63:0] cost_free;

    bn_fv_anyseq u_cost (.value(cost_free));

    assign cost_next = ($bits(cost_msg_t))'(cost_free);

    always_ff @(posedge clk[s]) begin
      cost_q <= cost_next;
    end

    assign from_router[s].cost = FILL_ONLY ? cost_q : '0;
    assign from_router[s].wake = 1'b0;
    assign from_router[s].alive = rst_n[s];
    assign from_router[s].sleep = 1'b0;
    assign to_router[s].ready = rst_n[s];
    assign to_router[s].hold = 1'b0;

    // Carry the bond to the far tier, late by half a cycle under SKEW
    logic [255:0] fwd_late;
    logic [255:0] bwd_late;

    bn_fv_delay u_fwd_delay (
        .d(256'(fwd[s])),
        .q(fwd_late)
    );

    bn_fv_delay u_bwd_delay (
        .d(256'(bwd[s])),
        .q(bwd_late)
    );

    // Keep the FIFO entry on time under SKEW. The far read pointer that selects it is already half
    // a cycle late, and the pointer and the entry together must settle within one cycle of the
    // reading tier, so a late entry as well would read the entry of the old pointer.
    bond_fwd_t fwd_skewed;

    always_comb begin
      fwd_skewed = bond_fwd_t'(fwd_late[$bits(bond_fwd_t)-1:0]);
      fwd_skewed.entry = fwd[s].entry;
    end

    assign fwd_far[s] = SKEW ? fwd_skewed : fwd[s];
    assign bwd_far[s] = SKEW ? bond_bwd_t'(bwd_late[$bits(bond_bwd_t)-1:0]) : bwd[s];

    logic link_up;

    bn_vlink u_vlink (
        .clk                (clk[s]),
        .rst_n              (rst_n[s]),
        .rst_link_n         (rst_n[s]),
        .router_run_i       (1'b1),
        .router_on_i        (1'b1),
        .router_rst_n_next_i(1'b1),
        .router_drained_i   (1'b1),
        .sleep_i            (1'b0),
        .from_router        (from_router[s]),
        .ahead_valid_i      (ahead_valid[s]),
        .ahead_vc_i         (ahead_vc[s]),
        .to_router          (to_router[s]),
        .fwd_o              (fwd[s]),
        .bwd_i              (bwd_far[1-s]),
        .fwd_i              (fwd_far[1-s]),
        .bwd_o              (bwd[s]),
        .far_sleep_o        (),
        .far_hold_o         (),
        .link_up_o          (link_up),
        .edge_o             (),
        .idle_o             ()
    );

    // Follow the sender's view of its crossing FIFO through a copy of its pointer synchronizer
    vlink_ptr_t rptr_meta;
    vlink_ptr_t rptr_sync;
    vlink_ptr_t fill;

    always_ff @(posedge clk[s]) begin
      if (!rst_n[s]) begin
        rptr_meta <= '0;
        rptr_sync <= '0;
      end else begin
        rptr_meta <= bwd_far[1-s].rptr_gray;
        rptr_sync <= rptr_meta;
      end
    end

    assign fill = gray_to_bin(fwd[s].wptr_gray) - gray_to_bin(rptr_sync);

    always_comb begin
      if (rst_n[s] && link_up) begin
        fifo_fill : assert (fill <= vlink_ptr_t'(FILL_MAX));
      end
    end

    // Show that the largest occupancy is reached
    always_comb begin
      if (rst_n[s] && link_up) begin
        fifo_fill_reached : cover (fill == vlink_ptr_t'(FILL_MAX));
      end
    end

    // Bound the chosen response's crossing in cycles of the receiving tier
    // At a fixed phase every flit of the far tier lasts exactly one cycle here, so sampling the
    // far side's monitor sees each chosen flit once.
    always_ff @(posedge clk[s]) begin
      if (!rst_n[s]) chosen_rsp_q[s] <= 1'b0;
      else if (start_rsp[1-s]) chosen_rsp_q[s] <= 1'b1;
    end

    if (!DRIFT) begin : g_progress
      bn_fv_progress #(
          .BOUND(BOUND)
      ) u_progress (
          .clk        (clk[s]),
          .rst_n      (rst_n[s]),
          .check_i    ((EAGER_ALL || chosen_rsp_q[s]) && chosen_side != s),
          .enter_i    (enter[1-s] && chosen_side != s),
          .enter_seq_i(enter_seq[1-s]),
          .leave_i    (leave[s] && chosen_side != s),
          .leave_seq_i(leave_seq[s])
      );
    end
  end

  // Conserve credits and flits across the bond, per direction and VC
  // The terms are the router's credits, the credits owed to it by the sender, the credits on their
  // way back across the bond, the flits in the crossing FIFO, the credits the receiver has not
  // lent yet and the router input's occupied, unadvertised and returning slots. A slot claimed
  // for the flit in the output register counts as a FIFO flit before its entry is written, and
  // the router's credit for that flit is already spent.
  function automatic logic [CREDIT_W-1:0] count_to_gray(input logic [CREDIT_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  for (genvar s = 0; s < SIDES; s++) begin : g_pair
    localparam int unsigned FAR = 1 - s;

    logic both_out_of_reset;
    vlink_ptr_t wptr;
    vlink_ptr_t rptr;
    vlink_ptr_t occupancy;
    logic [VLINK_FIFO_DEPTH-1:0] in_fifo;
    logic store;
    logic keep;
    logic [2:0] store_slot;

    assign both_out_of_reset = rst_n[s] && rst_n[FAR];
    assign wptr = g_side[s].u_vlink.u_tx.wptr;
    assign rptr = g_side[FAR].u_vlink.u_rx.rptr;
    assign occupancy = wptr - rptr;
    assign store = g_side[s].u_vlink.u_tx.store_q;
    assign keep = g_side[s].u_vlink.u_tx.keep_q;
    assign store_slot = g_side[s].u_vlink.u_tx.store_slot_q;

    for (genvar k = 0; k < VLINK_FIFO_DEPTH; k++) begin : g_slot
      assign in_fifo[k] = 4'((3'(k) - rptr[2:0]) & 3'h7) < occupancy;
    end

    // Never overwrite an entry the far end has not read
    always_comb begin
      if (both_out_of_reset) begin
        fifo_no_overwrite : assert (occupancy <= vlink_ptr_t'(VLINK_FIFO_DEPTH));
      end
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic [CREDIT_W-1:0] fifo_flits;
      logic [CREDIT_W-1:0] lent_count;
      logic [CREDIT_W-1:0] delivered;
      logic [CREDIT_W-1:0] on_bond;
      logic [CREDIT_W-1:0] router_credits;
      logic signed [5:0] owed;
      logic [CREDIT_W-1:0] own;
      logic signed [CREDIT_W+1:0] lent;
      int input_slots;
      logic [CREDIT_W-1:0] written_q;
      logic [CREDIT_W-1:0] read_q;
      logic write;
      logic read;
      int total;

      always_comb begin
        fifo_flits = '0;
        for (int k = 0; k < VLINK_FIFO_DEPTH; k++) begin
          if (store && store_slot == 3'(k)) begin
            if (in_fifo[k] && keep && from_router[s].vc == VC_W'(v)) begin
              fifo_flits = fifo_flits + 1'b1;
            end
          end else if (in_fifo[k] && g_side[s].u_vlink.u_tx.fifo_mem[k].flit_valid
              && g_side[s].u_vlink.u_tx.fifo_mem[k].vc == VC_W'(v)) begin
            fifo_flits = fifo_flits + 1'b1;
          end
        end
      end

      assign lent_count = gray_to_bin(g_side[FAR].u_vlink.u_rx.credit_gray[v]);
      assign delivered = gray_to_bin(g_side[s].u_vlink.u_tx.delivered_gray[v]);
      assign on_bond = lent_count - delivered;
      assign router_credits = g_side[s].u_src.credit_q[v];
      assign owed = g_side[s].u_vlink.u_tx.owe[v];
      assign own = g_side[FAR].u_vlink.u_rx.own[v];
      assign lent = g_side[FAR].u_vlink.u_rx.lent[v];
      assign input_slots = int'(g_side[FAR].u_sink.held_q[v])
          + int'(g_side[FAR].u_sink.unadvertised_q[v]) + int'(g_side[FAR].u_sink.credit_o[v]);
      assign total = int'(router_credits) + int'(owed) + int'(on_bond) + int'(fifo_flits)
          + int'(own) - int'(lent) + input_slots;

      // Count the flits given a FIFO slot and read out of it
      assign write = g_side[s].u_vlink.u_tx.entry_claim && g_side[s].u_vlink.u_tx.keep_ahead
          && ahead_vc[s] == VC_W'(v);
      assign read = g_side[FAR].u_vlink.u_rx.bond_flit && to_router[FAR].vc == VC_W'(v);

      always_ff @(posedge clk[s]) begin
        if (!rst_n[s]) written_q <= '0;
        else if (write) written_q <= written_q + 1'b1;
      end

      always_ff @(posedge clk[FAR]) begin
        if (!rst_n[FAR]) read_q <= '0;
        else if (read) read_q <= read_q + 1'b1;
      end

      always_comb begin
        if (both_out_of_reset) begin
          credit_conserved_bond : assert (total == DEPTH_VERT);
          flits_conserved_bond : assert (CREDIT_W'(written_q - read_q) == fifo_flits);
          input_slots_own :
          assert (int'(own) + input_slots == DEPTH_VERT
                                    && g_side[FAR].u_sink.held_q[v] <= DEPTH_VERT
                                    && g_side[FAR].u_sink.unadvertised_q[v] <= DEPTH_VERT);
        end
      end

      // Carry the rules by induction
      if (INDUCT) begin : g_induct
        logic [CREDIT_W-1:0] credit_meta;
        logic [CREDIT_W-1:0] credit_sync;

        assign credit_meta = gray_to_bin(g_side[s].u_vlink.u_tx.g_vc[v].u_credit_sync.meta);
        assign credit_sync = gray_to_bin(g_side[s].u_vlink.u_tx.credit_sync[v]);

        always_comb begin
          if (both_out_of_reset) begin
            credit_chain_meta : assert (CREDIT_W'(lent_count - credit_meta) <= 1);
            credit_chain_sync : assert (CREDIT_W'(credit_meta - credit_sync) <= 1);
            credit_chain_arrival : assert (CREDIT_W'(credit_sync - delivered) <= 1);
            owed_flags :
            assert (g_side[s].u_vlink.u_tx.owe_positive[v] == (owed > 0)
                                 && g_side[s].u_vlink.u_tx.owe_zero[v] == (owed == 0));
            owed_range : assert (owed >= 0 && owed <= 1);
            router_mirror :
            assert (g_side[s].u_vlink.u_tx.held[v] == router_credits
                                   + CREDIT_W'(from_router[s].valid && from_router[s].vc == VC_W'(v)));
            lent_range : assert (lent >= 0 && lent <= $signed({2'b0, own}));
            no_refund : assert (g_side[s].u_vlink.u_tx.refund[v] == '0);
            no_discard : assert (!g_side[s].u_vlink.u_tx.discard[v]);
            no_cut : assert (!g_side[FAR].u_vlink.u_rx.cut[v]);
            tx_quiet_down :
            assert (g_side[s].u_vlink.link_up || (router_credits == '0
                                    && owed == 0 && delivered == '0));
            rx_quiet_down :
            assert (g_side[FAR].u_vlink.link_up || (lent == 0
                                    && lent_count == '0 && credit_meta == '0
                                    && credit_sync == '0));
          end
        end
      end
    end

    // Keep the pointers, their synchronizers and the link states in step
    if (INDUCT) begin : g_induct
      vlink_ptr_t wptr_meta;
      vlink_ptr_t wptr_sync;
      vlink_ptr_t rptr_meta;
      vlink_ptr_t rptr_sync;

      assign wptr_meta = gray_to_bin(g_side[FAR].u_vlink.u_rx.u_wptr_sync.meta);
      assign wptr_sync = gray_to_bin(g_side[FAR].u_vlink.u_rx.wptr_sync);
      assign rptr_meta = gray_to_bin(g_side[s].u_vlink.u_tx.u_rptr_sync.meta);
      assign rptr_sync = gray_to_bin(g_side[s].u_vlink.u_tx.rptr_sync);

      always_comb begin
        if (both_out_of_reset) begin
          wptr_gray_code : assert (g_side[s].u_vlink.u_tx.wptr_gray == count_to_gray(wptr));
          rptr_gray_code : assert (g_side[FAR].u_vlink.u_rx.rptr_gray == count_to_gray(rptr));
          wptr_chain_meta : assert (vlink_ptr_t'(wptr - wptr_meta) <= 1);
          wptr_chain_sync : assert (vlink_ptr_t'(wptr_meta - wptr_sync) <= 1);
          wptr_chain_read : assert (vlink_ptr_t'(wptr_sync - rptr) <= 1);
          rptr_chain_meta : assert (vlink_ptr_t'(rptr - rptr_meta) <= 1);
          rptr_chain_sync : assert (vlink_ptr_t'(rptr_meta - rptr_sync) <= 1);
          tx_empty_down :
          assert (g_side[s].u_vlink.link_up || (wptr == '0 && rptr_sync == '0 && rptr_meta == '0));
          rx_empty_down :
          assert (g_side[FAR].u_vlink.link_up || (rptr == '0 && wptr_sync == '0
                                  && wptr_meta == '0));
          up_far_alive :
          assert (g_side[s].u_vlink.u_ctrl.state != 2'd2
                                 || (g_side[FAR].u_vlink.u_ctrl.state != 2'd0
                                 && g_side[s].u_vlink.u_ctrl.u_alive_sync.meta
                                 && g_side[s].u_vlink.u_ctrl.far_alive));
          far_down_unseen :
          assert (g_side[FAR].u_vlink.u_ctrl.state != 2'd0
                                    || (!g_side[s].u_vlink.u_ctrl.u_alive_sync.meta
                                    && !g_side[s].u_vlink.u_ctrl.far_alive));
          state_legal : assert (g_side[s].u_vlink.u_ctrl.state != 2'd3);
          no_starve : assert (g_side[FAR].u_vlink.u_rx.starve_count == '0);
          no_far_sleep :
          assert (!g_side[s].u_vlink.far_sleep && !g_side[s].u_vlink.hold_q
                                 && !g_side[s].u_vlink.u_sleep_sync.meta);
          entry_kept : assert (from_router[s].valid == keep);
          claim_stored : assert (!keep || store);
          claim_slot : assert (!store || store_slot == 3'(wptr - 1'b1));
          claim_unseen : assert (!store || wptr_sync != wptr);
          bond_only : assert (!to_router[FAR].valid || g_side[FAR].u_vlink.u_rx.bond_flit);
        end
      end
    end
  end

  // Release both tiers from reset together, tier B up to half a cycle later
  if (INDUCT) begin : g_reset_induct
    // Tier A's edge comes first, so between the two edges tier A is one cycle ahead
    logic a_ahead;

    assign a_ahead = (PHASE != 0) && clk_a;

    always_comb begin
      clocks_in_phase : assert (clk_b == (clk_a ^ (PHASE != 0)));
      reset_in_step :
      assert (g_side[0].reset_count <= 5'(RELEASE)
                              && (g_side[0].reset_count == g_side[1].reset_count
                              + ((g_side[1].reset_count != 5'(RELEASE)) && a_ahead)));
      if (rst_n[0] && rst_n[1]) begin
        time_in_step :
        assert (g_bring_up[0].since_reset_q == g_bring_up[1].since_reset_q
                               + ((g_bring_up[1].since_reset_q != '1) && a_ahead));
      end
    end
  end

  // Follow each end through the bring-up after reset
  // The router input returns its whole depth after reset, one credit per VC a cycle, so the
  // link is primed 10 cycles after reset, leaves the down state after 12 and is up after 16.
  for (genvar s = 0; s < SIDES; s++) begin : g_bring_up
    localparam int unsigned FAR = 1 - s;

    logic [5:0] since_reset_q;
    logic [1:0] state;
    int unsigned unadvertised_expected;

    always_ff @(posedge clk[s]) begin
      if (!rst_n[s]) since_reset_q <= '0;
      else if (since_reset_q != '1) since_reset_q <= since_reset_q + 1'b1;
    end

    assign state = g_side[s].u_vlink.u_ctrl.state;
    assign unadvertised_expected = (since_reset_q >= 8) ? 0 : 8 - since_reset_q;

    if (INDUCT) begin : g_induct
      always_comb begin
        if (rst_n[s] && !g_side[s].u_vlink.u_rx.primed_o) begin
          input_advertises : assume (g_side[s].u_sink.give == '1);
        end
      end

      always_comb begin
        if (rst_n[s]) begin
          down_early :
          assert (state != 2'd0 || (since_reset_q <= 12
                               && g_side[s].u_vlink.u_ctrl.down_count == 4'(since_reset_q)
                               && g_side[s].u_vlink.u_ctrl.far_seen_low));
          ready_brief : assert (state != 2'd1 || (since_reset_q >= 13 && since_reset_q <= 15));
          up_late : assert (state == 2'd2 || since_reset_q <= 15);
          primed_early : assert (g_side[s].u_vlink.u_rx.primed_o || since_reset_q <= 10);
          primed_late : assert (!g_side[s].u_vlink.u_rx.primed_o || since_reset_q >= 10);
          alive_seen_late :
          assert ((since_reset_q > 12 || (!g_side[s].u_vlink.u_ctrl.u_alive_sync.meta
                                    && !g_side[s].u_vlink.u_ctrl.far_alive))
                                    && (since_reset_q < 14 || g_side[s].u_vlink.u_ctrl.u_alive_sync.meta)
                                    && (since_reset_q < 15 || g_side[s].u_vlink.u_ctrl.far_alive));
          edge_unseen :
          assert (g_side[s].u_vlink.u_ctrl.edge_count <= 8'(since_reset_q)
                                && (since_reset_q < 20 || (g_side[s].u_vlink.u_ctrl.edge_count == '0
                                && !g_side[s].u_vlink.u_ctrl.u_edge_sync.meta
                                && !g_side[s].u_vlink.u_ctrl.bond_zero)));
        end
      end

      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        always_comb begin
          if (rst_n[s] && !g_side[s].u_vlink.u_rx.primed_o) begin
            advertise_steady :
            assert (g_side[s].u_sink.unadvertised_q[v] == 4'(unadvertised_expected)
                                       && g_side[s].u_sink.held_q[v] == '0
                                       && g_side[s].u_sink.credit_o[v] == (since_reset_q >= 1
                                       && since_reset_q <= 8));
          end
        end
      end
    end
  end

endmodule
