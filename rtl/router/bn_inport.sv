// Router input port

module bn_inport
  import bn_pkg::*;
#(
    parameter  int unsigned DEPTH       = DEPTH_HORIZ,
    parameter  bit          SPLIT       = 1'b0,
    parameter  bit          CREDIT_REG  = 1'b1,
    localparam int unsigned HALVES      = SPLIT ? 2 : 1,
    localparam int unsigned HALF_VCS    = NUM_VCS / HALVES,
    localparam int unsigned ARRAY_DEPTH = HALF_VCS * DEPTH,
    localparam int unsigned ADDR_W      = $clog2(ARRAY_DEPTH)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic        [  NUM_VCS-1:0]                            advertise_i,
    input  logic        [  NUM_VCS-1:0]                            repay_i,
    input  logic        [  NUM_VCS-1:0]                            restart_i,
    input  node_t                                                  node_i,
    input  route_mode_e                                            mode_i,
    input  sel_mode_e                                              sel_i,
    input  logic        [   HALVES-1:0]                            link_valid_i,
    input  logic        [   HALVES-1:0][   VC_W-1:0]               link_vc_i,
    input  flit_t       [   HALVES-1:0]                            link_flit_i,
    output logic        [  NUM_VCS-1:0]                            credit_o,
    input  logic        [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] out_count_i,
    input  rank_t       [NUM_NODES-1:0]                            rank_i,
    input  port_mask_t                                             asleep_i,
    output logic        [  NUM_VCS-1:0]                            req_valid_o,
    output logic        [  NUM_VCS-1:0]                            req_head_o,
    output logic        [  NUM_VCS-1:0]                            req_tail_o,
    output port_e       [  NUM_VCS-1:0]                            req_out_o,
    input  logic                                                   grant_i,
    input  logic        [     VC_W-1:0]                            grant_vc_i,
    output logic                                                   flit_valid_o,
    output flit_t                                                  flit_o,
    output port_mask_t                                             wake_o,
    output logic                                                   idle_o,
    output logic        [  NUM_VCS-1:0]                            owed_o
);

  localparam int unsigned SCORE_W = CREDIT_W + 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [SCORE_W-1:0] score_t;

  // Storage layout
  function automatic logic half_of(input logic [VC_W-1:0] vc);
    return SPLIT && vc[VC_W-1];
  endfunction

  function automatic addr_t vc_base(input int unsigned vc);
    return addr_t'((vc % HALF_VCS) * DEPTH);
  endfunction

  function automatic addr_t ptr_step(input int unsigned vc, input addr_t ptr);
    return (ptr == vc_base(vc) + addr_t'(DEPTH - 1)) ? vc_base(vc) : ptr + addr_t'(1);
  endfunction

  // Per-VC pointers and occupancy
  addr_t      [NUM_VCS-1:0]                  wr_ptr_q;
  addr_t      [NUM_VCS-1:0]                  rd_ptr_q;
  logic       [NUM_VCS-1:0][   CREDIT_W-1:0] count_q;
  logic       [NUM_VCS-1:0]                  held_q;
  logic       [NUM_VCS-1:0][   CREDIT_W-1:0] owed_q;
  logic       [NUM_VCS-1:0]                  owed_nz_q;
  logic       [NUM_VCS-1:0]                  credit_q;
  logic       [NUM_VCS-1:0]                  credit_link;

  // Front flit of each VC
  logic       [NUM_VCS-1:0]                  front_head_q;
  logic       [NUM_VCS-1:0]                  front_tail_q;
  port_e      [NUM_VCS-1:0]                  front_out_q;

  // Per-slot packet fields
  logic       [ HALVES-1:0][ARRAY_DEPTH-1:0] slot_head_q;
  logic       [ HALVES-1:0][ARRAY_DEPTH-1:0] slot_tail_q;
  port_e      [ HALVES-1:0][ARRAY_DEPTH-1:0] slot_out_q;
  port_mask_t [ HALVES-1:0][ARRAY_DEPTH-1:0] slot_adm_q;
  port_e      [ HALVES-1:0][ARRAY_DEPTH-1:0] slot_pick_q;

  // A flit that arrives in reset is dropped by the reset of the pointers and counts
  logic       [ HALVES-1:0]                  link_write;

  assign link_write = link_valid_i;

  // Link writes per VC
  logic [NUM_VCS-1:0] vc_write;
  logic [NUM_VCS-1:0] vc_read;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_write[v] = 1'b0;
      for (int h = 0; h < HALVES; h++) begin
        vc_write[v] = vc_write[v] | (link_write[h] && (link_vc_i[h] == VC_W'(v)));
      end
      vc_read[v] = grant_i && (grant_vc_i == VC_W'(v));
    end
  end

  // Clock enables from the port's own flops
  // A flit can arrive only on a slot that is neither held nor owed, and a grant goes only to a
  // VC that holds a flit, so these flags cover every write and read of the cycle.
  logic [NUM_VCS-1:0] vc_lent;
  logic [ HALVES-1:0] half_lent;
  logic [ HALVES-1:0] half_held;

  always_comb begin
    half_lent = '0;
    half_held = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      vc_lent[v] = ({1'b0, count_q[v]} + {1'b0, owed_q[v]}) < (CREDIT_W + 1)'(DEPTH);
      half_lent[half_of(VC_W'(v))] = half_lent[half_of(VC_W'(v))] | vc_lent[v];
      half_held[half_of(VC_W'(v))] = half_held[half_of(VC_W'(v))] | held_q[v];
    end
  end

  // LT: select the output of an arriving head
  hdr_t  [HALVES-1:0] lt_hdr;
  port_e [HALVES-1:0] lt_choice;
  addr_t [HALVES-1:0] lt_addr;
  logic  [HALVES-1:0] lt_head;

  for (genvar h = 0; h < HALVES; h++) begin : g_lt
    logic   [          2:0] cand_valid;
    port_e  [          2:0] cand_port;
    score_t [          2:0] cand_score;
    logic   [          2:0] beats_pick;
    logic   [          2:0] best;
    score_t                 pick_score;
    logic                   rsp_kind;
    score_t [NUM_PORTS-1:0] score;

    assign lt_hdr[h]     = hdr_t'(link_flit_i[h].payload);
    assign lt_addr[h]    = wr_ptr_q[link_vc_i[h]];
    assign lt_head[h]    = link_write[h] && link_flit_i[h].head;
    assign rsp_kind      = link_vc_i[h][1];

    // Free credits of the packet's kind per output
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rsp_kind) begin
          score[p] = score_t'(out_count_i[p][VC_RSP0]) + score_t'(out_count_i[p][VC_RSP1]);
        end else begin
          score[p] = score_t'(out_count_i[p][VC_REQ1]);
        end
      end
    end

    // One minimal candidate per dimension
    assign cand_valid[0] = lt_hdr[h].adm[PORT_EAST] | lt_hdr[h].adm[PORT_WEST];
    assign cand_port[0]  = lt_hdr[h].adm[PORT_EAST] ? PORT_EAST : PORT_WEST;
    assign cand_valid[1] = lt_hdr[h].adm[PORT_NORTH] | lt_hdr[h].adm[PORT_SOUTH];
    assign cand_port[1]  = lt_hdr[h].adm[PORT_NORTH] ? PORT_NORTH : PORT_SOUTH;
    assign cand_valid[2] = lt_hdr[h].adm[PORT_UP] | lt_hdr[h].adm[PORT_DOWN];
    assign cand_port[2]  = lt_hdr[h].adm[PORT_UP] ? PORT_UP : PORT_DOWN;
    assign pick_score    = score[lt_hdr[h].pick];

    // Compare all pairs at once to keep the path short
    always_comb begin
      for (int d = 0; d < 3; d++) begin
        cand_score[d] = score[cand_port[d]];
        beats_pick[d] = cand_valid[d] && (cand_port[d] != lt_hdr[h].pick)
            && (cand_score[d] > pick_score);
      end
      for (int d = 0; d < 3; d++) begin
        best[d] = beats_pick[d];
        for (int e = 0; e < 3; e++) begin
          if (e < d) begin
            best[d] = best[d] && !(beats_pick[e] && (cand_score[e] >= cand_score[d]));
          end else if (e > d) begin
            best[d] = best[d] && !(beats_pick[e] && (cand_score[e] > cand_score[d]));
          end
        end
      end
    end

    // Look up the rank of the destination
    // An axis with no minimal direction, or whose neighbor sleeps, loses to any real cost.
    rank_t       stored;
    logic  [2:0] live;
    rank_t       rank;

    assign stored = rank_i[lt_hdr[h].dst];

    always_comb begin
      for (int a = 0; a < 3; a++) begin
        if (axis_coord(lt_hdr[h].dst, a) > axis_coord(node_i, a)) begin
          live[a] = !asleep_i[2*a+1];
        end else if (axis_coord(lt_hdr[h].dst, a) < axis_coord(node_i, a)) begin
          live[a] = !asleep_i[2*a+2];
        end else begin
          live[a] = 1'b0;
        end
      end
    end

    assign rank.xy = (live[0] && live[1]) ? stored.xy : {live[1] && !live[0], live[0] && !live[1]};
    assign rank.xz = (live[0] && live[2]) ? stored.xz : {live[2] && !live[0], live[0] && !live[2]};
    assign rank.yz = (live[1] && live[2]) ? stored.yz : {live[2] && !live[1], live[1] && !live[2]};

    // Cost selection: keep the admissible axes that no other admissible axis beats
    logic [2:0] beaten;
    logic [2:0] unbeaten;
    logic       pick_unbeaten;
    port_e      cost_choice;

    assign beaten[0] = (cand_valid[1] && (rank.xy == 2'b10)) || (cand_valid[2] && (rank.xz == 2'b10));
    assign beaten[1] = (cand_valid[0] && (rank.xy == 2'b01)) || (cand_valid[2] && (rank.yz == 2'b10));
    assign beaten[2] = (cand_valid[0] && (rank.xz == 2'b01)) || (cand_valid[1] && (rank.yz == 2'b01));
    assign unbeaten = cand_valid & ~beaten;

    // Take the fixed pick when it survives, else the lowest-numbered survivor
    always_comb begin
      pick_unbeaten = 1'b0;
      for (int d = 0; d < 3; d++) begin
        if (unbeaten[d] && (cand_port[d] == lt_hdr[h].pick)) pick_unbeaten = 1'b1;
      end
      cost_choice = lt_hdr[h].pick;
      if (!pick_unbeaten) begin
        for (int d = 2; d >= 0; d--) begin
          if (unbeaten[d]) cost_choice = cand_port[d];
        end
      end
    end

    // Ordered packets and XYZ take the fixed pick
    always_comb begin
      lt_choice[h] = lt_hdr[h].pick;
      if (!lt_hdr[h].ordered && (mode_i != MODE_XYZ)) begin
        if (sel_i == SEL_COST) begin
          lt_choice[h] = cost_choice;
        end else begin
          for (int d = 0; d < 3; d++) begin
            if (best[d]) lt_choice[h] = cand_port[d];
          end
        end
      end
    end
  end

  // Lookahead registers
  logic [HALVES-1:0] la_valid_q;
  addr_t [HALVES-1:0] la_addr_q;
  node_t [HALVES-1:0] la_dst_q;
  port_e [HALVES-1:0] la_out_q;
  port_mask_t wake_q;

  // LT: packet fields of the slot, clocked while a slot of the half is lent
  for (genvar h = 0; h < HALVES; h++) begin : g_slot
    logic                    slot_clk;
    logic  [ARRAY_DEPTH-1:0] head_r;
    logic  [ARRAY_DEPTH-1:0] tail_r;
    port_e [ARRAY_DEPTH-1:0] out_r;

    assign slot_head_q[h] = head_r;
    assign slot_tail_q[h] = tail_r;
    assign slot_out_q[h]  = out_r;

    bn_clk_gate u_slot_cg (
        .clk    (clk),
        .en     (half_lent[h]),
        .test_en(1'b0),
        .gclk   (slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      if (link_write[h]) begin
        head_r[lt_addr[h]] <= link_flit_i[h].head;
        tail_r[lt_addr[h]] <= link_flit_i[h].tail;
      end
      if (lt_head[h]) begin
        out_r[lt_addr[h]] <= lt_choice[h];
      end
    end
  end

  // S1: lookahead route for the next router

  logic la_clk;

  bn_clk_gate u_la_cg (
      .clk    (clk),
      .en     (!rst_n || (half_lent != '0) || (la_valid_q != '0)),
      .test_en(1'b0),
      .gclk   (la_clk)
  );

  // Decode the wake toward each chosen output at LT, so the wake leaves a flop
  port_mask_t wake_next;

  always_comb begin
    wake_next = '0;
    for (int h = 0; h < HALVES; h++) begin
      if (lt_head[h]) wake_next[lt_choice[h]] = 1'b1;
    end
  end

  always_ff @(posedge la_clk) begin
    if (!rst_n) begin
      la_valid_q <= '0;
      wake_q     <= '0;
    end else begin
      la_valid_q <= lt_head;
      wake_q     <= wake_next;
    end
  end

  always_ff @(posedge la_clk) begin
    for (int h = 0; h < HALVES; h++) begin
      if (lt_head[h]) begin
        la_addr_q[h] <= lt_addr[h];
        la_dst_q[h]  <= lt_hdr[h].dst;
        la_out_q[h]  <= lt_choice[h];
      end
    end
  end

  // S1: route fields of the slot, clocked while a route is stored
  logic route_clk;

  bn_clk_gate u_route_cg (
      .clk    (clk),
      .en     (la_valid_q != '0),
      .test_en(1'b0),
      .gclk   (route_clk)
  );

  for (genvar h = 0; h < HALVES; h++) begin : g_la
    port_mask_t next_adm;
    port_e      next_pick;

    bn_route u_route (
        .node   (node_step(node_i, la_out_q[h])),
        .dst    (la_dst_q[h]),
        .in_port(port_opposite(la_out_q[h])),
        .mode   (mode_i),
        .adm    (next_adm),
        .pick   (next_pick)
    );

    always_ff @(posedge route_clk) begin
      if (la_valid_q[h]) begin
        slot_adm_q[h][la_addr_q[h]]  <= next_adm;
        slot_pick_q[h][la_addr_q[h]] <= next_pick;
      end
    end
  end

  // Wake toward the chosen next hop
  assign wake_o = wake_q;

  // Per-VC registers that a grant moves
  typedef struct packed {
    addr_t               rd_ptr;
    logic [CREDIT_W-1:0] count;
    logic                held;
    logic [CREDIT_W-1:0] owed;
    logic                owed_nz;
  } vc_state_t;

  typedef struct packed {
    logic  head;
    logic  tail;
    port_e out;
  } front_t;

  // Per-VC pointers, counts and front flit
  // The grant arrives late in the cycle, so each VC works out its next state both without a read
  // (kept) and with one (less), from its own flops and the link, and the grant only selects.
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic      vc_clk;
    addr_t     wr_ptr_r;
    vc_state_t state_q;
    vc_state_t kept;
    vc_state_t less;
    vc_state_t kept_reset;
    vc_state_t less_reset;
    vc_state_t state_next;
    front_t    front_q;
    front_t    front_kept;
    front_t    front_less;
    front_t    front_next;

    assign wr_ptr_q[v]     = wr_ptr_r;
    assign rd_ptr_q[v]     = state_q.rd_ptr;
    assign count_q[v]      = state_q.count;
    assign held_q[v]       = state_q.held;
    assign owed_q[v]       = state_q.owed;
    assign owed_nz_q[v]    = state_q.owed_nz;
    assign front_head_q[v] = front_q.head;
    assign front_tail_q[v] = front_q.tail;
    assign front_out_q[v]  = front_q.out;

    // Clock the VC while a slot is lent, a flit is held, a credit is owed or on its way
    // A sender that was seen down has all its credits owed, so its VC stops until it is seen up
    // again. The first credit after that leaves one cycle later than the sender's flags allow.
    logic due_owed;
    logic sender_up_q;

    if (CREDIT_REG) begin : g_sender
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          sender_up_q <= 1'b1;
        end else begin
          sender_up_q <= advertise_i[v] || repay_i[v];
        end
      end
    end else begin : g_link_sender
      assign sender_up_q = 1'b1;
    end

    bn_clk_gate u_cg (
        .clk(clk),
        .en     (!rst_n || vc_lent[v] || held_q[v] || (sender_up_q && owed_nz_q[v]) || credit_q[v]
            || due_owed),
        .test_en(1'b0),
        .gclk(vc_clk)
    );

    // Advance the write pointer
    always_ff @(posedge vc_clk) begin
      if (!rst_n) begin
        wr_ptr_r <= vc_base(v);
      end else if (vc_write[v]) begin
        wr_ptr_r <= ptr_step(v, wr_ptr_q[v]);
      end
    end

    // Step the read pointer and count the held flits
    // The held flag is the count's nonzero test in a flop of its own, so the request leaves a
    // flop.
    assign kept.rd_ptr = rd_ptr_q[v];
    assign less.rd_ptr = ptr_step(v, rd_ptr_q[v]);
    assign kept.count  = count_q[v] + CREDIT_W'(vc_write[v]);
    assign less.count  = count_q[v] + CREDIT_W'(vc_write[v]) - CREDIT_W'(1);
    assign kept.held   = vc_write[v] || held_q[v];
    assign less.held   = vc_write[v] || (count_q[v] > CREDIT_W'(1));

    logic restart;

    if (CREDIT_REG) begin : g_credit_reg
      // Return one credit a cycle while the sender may take it
      // A sender that is down has lost its credits, so every slot is owed again. The input is
      // empty by then, because the sender went down only with all its credits home.
      // A sender that asks to sleep still gets the credits of flits it sent here (due), so a
      // drain that was aborted can finish its packets. Slots it was never lent wait until it is
      // awake, because it may commit with the output toward this input not counted as up.
      // The due count is bn_due_count written out, so that the grant selects between settled
      // values. A read adds one owed slot, which a send in the same cycle takes again.
      logic                may_send;
      logic                send_kept;
      logic [CREDIT_W-1:0] due_q;
      logic [CREDIT_W-1:0] due_kept;
      logic [CREDIT_W-1:0] due_less;
      logic                credit_r;
      logic [  CREDIT_W:0] return_kept;
      logic [  CREDIT_W:0] return_less;
      logic [  CREDIT_W:0] return_next;

      assign restart      = restart_i[v];
      assign due_owed     = due_q != '0;
      assign may_send     = advertise_i[v] || (repay_i[v] && due_owed);
      assign send_kept    = may_send && owed_nz_q[v];

      assign kept.owed    = owed_q[v] - CREDIT_W'(send_kept);
      assign less.owed    = owed_q[v] + CREDIT_W'(!may_send);
      assign kept.owed_nz = (owed_q[v] > CREDIT_W'(1)) || (owed_nz_q[v] && !may_send);
      assign less.owed_nz = owed_nz_q[v] || !may_send;

      // Count the due flits and send the credit, cleared in reset and on a restart
      assign due_kept     = due_q + CREDIT_W'(vc_write[v]) - CREDIT_W'(send_kept && due_owed);
      assign due_less     = due_q + CREDIT_W'(vc_write[v]) - CREDIT_W'(may_send && due_owed);

      always_comb begin
        return_kept = {due_kept, send_kept};
        return_less = {due_less, may_send};
        if (!rst_n || restart) begin
          return_kept = '0;
          return_less = '0;
        end
      end

      bn_late_mux #(
          .WIDTH(CREDIT_W + 1)
      ) u_return_select (
          .sel_early(grant_vc_i == VC_W'(v)),
          .sel_late (grant_i),
          .in0      (return_kept),
          .in1      (return_less),
          .out      (return_next)
      );

      always_ff @(posedge vc_clk) begin
        {due_q, credit_r} <= return_next;
      end

      assign credit_q[v]    = credit_r;
      assign credit_link[v] = credit_r;
      assign credit_o[v]    = credit_r;
    end else begin : g_credit_owed
      // Return a credit for every slot at once, as the vertical link does its own lending
      // The port drives only the registered owed flag, and the router adds the read strobe from
      // the allocator, so the credit leaves S1 without passing logic of this unit. The flag is
      // set in reset, because every slot is owed then, and the router masks it until reset ends.
      // A read frees a slot that goes back in the same cycle, so only a cycle without one
      // takes an owed slot.
      assign restart        = 1'b0;
      assign due_owed       = 1'b0;
      assign kept.owed      = owed_q[v] - CREDIT_W'(owed_nz_q[v]);
      assign less.owed      = owed_q[v];
      assign kept.owed_nz   = owed_q[v] > CREDIT_W'(1);
      assign less.owed_nz   = owed_nz_q[v];

      assign credit_q[v]    = 1'b0;
      assign credit_link[v] = owed_nz_q[v] || vc_read[v];
      assign credit_o[v]    = owed_nz_q[v];

      // Sender state is the link's business here
      logic unused_flags;
      assign unused_flags = advertise_i[v] ^ repay_i[v] ^ restart_i[v];
    end

    // Keep the front flit's fields in flops
    // S1 then starts from registers instead of a slot mux on the read pointer. An arriving flit
    // becomes the front when the VC is empty or its last flit leaves in the same cycle.
    localparam logic HALF = half_of(VC_W'(v));

    addr_t next_ptr;
    logic  arrive_kept;
    logic  arrive_less;
    logic  step_less;

    assign next_ptr    = ptr_step(v, rd_ptr_q[v]);
    assign arrive_kept = vc_write[v] && !held_q[v];
    assign arrive_less = vc_write[v] && (count_q[v] == CREDIT_W'(1));
    assign step_less   = count_q[v] > CREDIT_W'(1);

    // Choose the front without and with a read
    always_comb begin
      front_kept = front_q;
      if (arrive_kept) begin
        front_kept = '{link_flit_i[HALF].head, link_flit_i[HALF].tail, lt_choice[HALF]};
      end

      front_less = front_q;
      if (step_less) begin
        front_less = '{
            slot_head_q[HALF][next_ptr],
            slot_tail_q[HALF][next_ptr],
            slot_out_q[HALF][next_ptr]
        };
      end else if (arrive_less) begin
        front_less = '{link_flit_i[HALF].head, link_flit_i[HALF].tail, lt_choice[HALF]};
      end
    end

    // Apply the resets to both next states, so the grant stays the last select
    always_comb begin
      kept_reset = kept;
      less_reset = less;
      if (!rst_n) begin
        kept_reset.rd_ptr = vc_base(v);
        kept_reset.count  = '0;
        kept_reset.held   = 1'b0;
        less_reset.rd_ptr = vc_base(v);
        less_reset.count  = '0;
        less_reset.held   = 1'b0;
      end
      if (!rst_n || restart) begin
        kept_reset.owed    = CREDIT_W'(DEPTH);
        kept_reset.owed_nz = 1'b1;
        less_reset.owed    = CREDIT_W'(DEPTH);
        less_reset.owed_nz = 1'b1;
      end
    end

    // Select with the grant right before the flops
    bn_late_mux #(
        .WIDTH($bits(front_t) + $bits(vc_state_t))
    ) u_select (
        .sel_early(grant_vc_i == VC_W'(v)),
        .sel_late (grant_i),
        .in0      ({front_kept, kept_reset}),
        .in1      ({front_less, less_reset}),
        .out      ({front_next, state_next})
    );

    always_ff @(posedge vc_clk) begin
      state_q <= state_next;
      front_q <= front_next;
    end

    // Front flit toward the allocator
    assign req_valid_o[v] = held_q[v];
    assign req_head_o[v]  = front_head_q[v];
    assign req_tail_o[v]  = front_tail_q[v];
    assign req_out_o[v]   = front_out_q[v];
  end

  // Storage arrays
  // A vertical input lands each link flit in flops and writes it into the array in the next
  // cycle. Its link flit settles late in the cycle, which leaves no room for the hold delay that
  // the macro write pins need, while flop inputs need little. A read of the landed slot in that
  // cycle takes a copy of the landing flops instead of the array.
  localparam bit LAND = !CREDIT_REG;

  logic  [HALVES-1:0] rd_en;
  addr_t              rd_addr;
  flit_t [HALVES-1:0] rd_data;
  logic  [HALVES-1:0] land_hit;
  flit_t [HALVES-1:0] land_copy;

  assign rd_addr = rd_ptr_q[grant_vc_i];

  for (genvar h = 0; h < HALVES; h++) begin : g_ram
    logic  ram_clk;
    logic  rd_en_q;
    logic  array_wr_en;
    addr_t array_wr_addr;
    flit_t array_wr_data;
    logic  array_arrive;

    assign rd_en[h] = grant_i && (half_of(grant_vc_i) == 1'(h));

    // Keep the array clocked for one cycle after a read, so a macro's read-valid flag can clear
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_en_q <= 1'b0;
      end else begin
        rd_en_q <= rd_en[h];
      end
    end

    if (LAND) begin : g_land
      logic  land_clk;
      logic  copy_clk;
      logic  land_valid_q;
      addr_t land_addr_q;
      flit_t land_flit_q;
      flit_t copy_flit_q;

      // Land the arriving flit
      bn_clk_gate u_land_cg (
          .clk    (clk),
          .en     (!rst_n || link_write[h] || land_valid_q),
          .test_en(1'b0),
          .gclk   (land_clk)
      );

      always_ff @(posedge land_clk) begin
        if (!rst_n) begin
          land_valid_q <= 1'b0;
        end else begin
          land_valid_q <= link_write[h];
        end
      end

      always_ff @(posedge land_clk) begin
        land_addr_q <= lt_addr[h];
        land_flit_q <= link_flit_i[h];
      end

      // Copy the landed flit for a read in the cycle it is written
      bn_clk_gate u_copy_cg (
          .clk    (clk),
          .en     (land_valid_q),
          .test_en(1'b0),
          .gclk   (copy_clk)
      );

      always_ff @(posedge copy_clk) begin
        copy_flit_q <= land_flit_q;
      end

      assign land_hit[h]   = land_valid_q && (rd_addr == land_addr_q);
      assign land_copy[h]  = copy_flit_q;
      assign array_wr_en   = land_valid_q;
      assign array_wr_addr = land_addr_q;
      assign array_wr_data = land_flit_q;
      assign array_arrive  = land_valid_q;
    end else begin : g_direct
      assign land_hit[h]   = 1'b0;
      assign land_copy[h]  = '0;
      assign array_wr_en   = link_write[h];
      assign array_wr_addr = lt_addr[h];
      assign array_wr_data = link_flit_i[h];
      assign array_arrive  = link_write[h];
    end

    // Clock the array while the half holds a flit, after a read, and on a write
    // A direct write comes from the link in its own cycle, the one enable from outside the port.
    // Opening the array whenever a slot is lent would also clock the macro wrapper's read copy
    // and the Local port's flop arrays in almost every cycle at low load.
    bn_clk_gate u_cg (
        .clk    (clk),
        .en     (array_arrive || half_held[h] || rd_en_q),
        .test_en(1'b0),
        .gclk   (ram_clk)
    );

    bn_ram_1r1w #(
        .WIDTH(FLIT_W),
        .DEPTH(ARRAY_DEPTH)
    ) u_ram (
        .clk    (ram_clk),
        .rst_n  (rst_n),
        .wr_en  (array_wr_en),
        .wr_addr(array_wr_addr),
        .wr_data(array_wr_data),
        .rd_en  (rd_en[h] && !land_hit[h]),
        .rd_addr(rd_addr),
        .rd_data(rd_data[h])
    );
  end

  // S2 stage registers
  logic  s2_valid_q;
  logic  s2_half_q;
  addr_t s2_addr_q;
  logic  s2_head_q;
  logic  s2_clk;

  bn_clk_gate u_s2_cg (
      .clk    (clk),
      .en     (!rst_n || (half_held != '0) || s2_valid_q),
      .test_en(1'b0),
      .gclk   (s2_clk)
  );

  always_ff @(posedge s2_clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= grant_i;
    end
  end

  always_ff @(posedge s2_clk) begin
    if (grant_i) begin
      s2_half_q <= half_of(grant_vc_i);
      s2_addr_q <= rd_addr;
      s2_head_q <= front_head_q[grant_vc_i];
    end
  end

  // S2: rewrite the route fields of a head
  hdr_t s2_hdr;

  // Take a flit read in the cycle it was landed from the copy
  logic s2_land_q;

  if (LAND) begin : g_s2_land
    always_ff @(posedge s2_clk) begin
      if (grant_i) begin
        s2_land_q <= land_hit[half_of(grant_vc_i)];
      end
    end
  end else begin : g_s2_array
    assign s2_land_q = 1'b0;
  end

  always_comb begin
    flit_o = s2_land_q ? land_copy[s2_half_q] : rd_data[s2_half_q];
    s2_hdr = hdr_t'(flit_o.payload);
    if (s2_head_q) begin
      s2_hdr.adm     = slot_adm_q[s2_half_q][s2_addr_q];
      s2_hdr.pick    = slot_pick_q[s2_half_q][s2_addr_q];
      flit_o.payload = s2_hdr;
    end
  end

  assign flit_valid_o = s2_valid_q;

  // The credit as the sender sees it and the read strobes are read by the bound checkers only
  logic unused_checked;
  assign unused_checked = ^{credit_link, vc_read};

  // Port idle apart from owed credits
  // The router masks the owed flags of a VC whose sender is down, because those slots wait for
  // it to come back, so restart_i does not pass through to idle_o.
  assign idle_o = !s2_valid_q && (la_valid_q == '0) && (credit_q == '0) && (held_q == '0);

  assign owed_o = owed_nz_q;

endmodule
