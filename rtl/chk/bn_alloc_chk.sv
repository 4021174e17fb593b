// Allocator checks

module bn_alloc_chk
  import bn_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           req_valid_i,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           req_head_i,
    input port_e [NUM_PORTS-1:0][    NUM_VCS-1:0]           req_out_i,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           out_free_i,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           out_credit_i,
    input logic  [NUM_PORTS-1:0]                            in_grant_o,
    input logic  [NUM_PORTS-1:0][       VC_W-1:0]           in_grant_vc_o,
    input logic  [NUM_PORTS-1:0]                            out_grant_o,
    input port_e [NUM_PORTS-1:0]                            out_grant_in_o,
    input logic  [NUM_PORTS-1:0][       VC_W-1:0]           out_grant_vc_o,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           out_alloc_o,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           active_q,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0][VC_W-1:0] out_vc_q,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           sa_pick,
    input logic  [NUM_PORTS-1:0][  NUM_PORTS-1:0]           sa_out_pick,
    input logic  [NUM_PORTS-1:0][  NUM_PORTS-1:0]           va_grant_write,
    input logic  [NUM_PORTS-1:0][  NUM_PORTS-1:0]           va_grant_read,
    input logic  [NUM_PORTS-1:0][2*NUM_PORTS-1:0]           va_grant_rsp,
    input logic  [NUM_PORTS-1:0][2*NUM_PORTS-1:0]           va_req_rsp,
    input logic  [NUM_PORTS-1:0][2*NUM_PORTS-1:0]           rsp_mask_q,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           nonspec,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           va_win,
    input logic  [NUM_PORTS-1:0]                            sa_nonspec,
    input logic  [NUM_PORTS-1:0]                            sa_in_won,
    input port_e [NUM_PORTS-1:0][    NUM_VCS-1:0]           out_port_q,
    input logic  [NUM_PORTS-1:0][    NUM_VCS-1:0]           sa_in_mask_q,
    input logic  [NUM_PORTS-1:0][  NUM_PORTS-1:0]           sa_out_mask_q,
    input logic  [NUM_PORTS-1:0]                            in_waiting,
    input logic  [NUM_PORTS-1:0]                            out_wanted
);

  localparam int unsigned RSP_REQS = 2 * NUM_PORTS;
  localparam int unsigned WAIT_W = 4;

  // Outputs granted to each input
  logic [NUM_PORTS-1:0][3:0] grants_per_input;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      grants_per_input[i] = '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (out_grant_o[o] && (out_grant_in_o[o] == port_e'(i))) begin
          grants_per_input[i] = grants_per_input[i] + 1'b1;
        end
      end
    end
  end

  // Every arbiter that moves its priority has its clock enabled
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out_clock
    a_out_clock :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((sa_out_pick[o] != '0) || (va_grant_write[o] != '0) || (va_grant_read[o] != '0)
            || (va_grant_rsp[o] != '0)) |-> out_wanted[o])
    else $error("bn_alloc_chk %m: output %0d arbiters move with their clock stopped", o);
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_clock
    a_in_clock :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((sa_pick[i] != '0) || (va_win[i] != '0) || in_grant_o[i]) |-> in_waiting[i])
    else $error("bn_alloc_chk %m: input %0d arbiter or ownership moves with its clock stopped", i);
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    // One grant per input, matching the output side
    a_one_per_input :
    assert property (@(posedge clk) disable iff (!rst_n)
        grants_per_input[i] == (in_grant_o[i] ? 4'd1 : 4'd0))
    else $error("bn_alloc_chk %m: input %0d has %0d output grants", i, grants_per_input[i]);

    a_grant_has_flit :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_grant_o[i] |-> req_valid_i[i][in_grant_vc_o[i]])
    else $error("bn_alloc_chk %m: input %0d granted an empty VC", i);

    // Only a head may start a packet
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      a_body_owns_vc :
      assert property (@(posedge clk) disable iff (!rst_n)
          (req_valid_i[i][v] && !req_head_i[i][v]) |-> active_q[i][v])
      else $error("bn_alloc_chk %m: input %0d VC %0d body flit without an output VC", i, v);

      // An owned output VC is of the input VC's own kind, and a request VC keeps its number
      a_owned_class :
      assert property (@(posedge clk) disable iff (!rst_n)
          active_q[i][v] |-> ((v >= VC_RSP0) ? out_vc_q[i][v][1] : (out_vc_q[i][v] == VC_W'(v))))
      else $error("bn_alloc_chk %m: input %0d VC %0d owns output VC %0d", i, v, out_vc_q[i][v]);
    end
  end

  // Arbiter grants are one-hot or zero, which the AND-OR selects rely on
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_pick
    logic [NUM_PORTS-1:0] write_column;
    logic [NUM_PORTS-1:0] read_column;
    logic [NUM_PORTS-1:0] rsp0_column;
    logic [NUM_PORTS-1:0] rsp1_column;

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_column
      assign write_column[o] = va_grant_write[o][i];
      assign read_column[o]  = va_grant_read[o][i];
      assign rsp0_column[o]  = va_grant_rsp[o][2*i];
      assign rsp1_column[o]  = va_grant_rsp[o][2*i+1];
    end

    logic       switch_ok;
    logic [2:0] vc_ok;
    logic [3:0] column_ok;

    assign switch_ok    = $onehot0(sa_pick[i]) && $onehot0(sa_out_pick[i]);
    assign vc_ok[0]     = $onehot0(va_grant_write[i]);
    assign vc_ok[1]     = $onehot0(va_grant_read[i]);
    assign vc_ok[2]     = $onehot0(va_grant_rsp[i]);
    assign column_ok[0] = $onehot0(write_column);
    assign column_ok[1] = $onehot0(read_column);
    assign column_ok[2] = $onehot0(rsp0_column);
    assign column_ok[3] = $onehot0(rsp1_column);

    a_switch_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) switch_ok)
    else $error("bn_alloc_chk %m: switch arbiter %0d grants more than one", i);

    a_vc_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) &vc_ok)
    else $error("bn_alloc_chk %m: VC arbiter of output %0d grants more than one", i);

    // One output at most grants each input VC
    a_vc_column_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) &column_ok)
    else $error("bn_alloc_chk %m: input %0d VC granted by more than one output", i);
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    logic [VC_W-1:0] in_vc;
    logic            in_active;

    assign in_vc     = in_grant_vc_o[out_grant_in_o[o]];
    assign in_active = active_q[out_grant_in_o[o]][in_vc];

    // Grant only with credit
    a_grant_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_grant_o[o] |-> out_credit_i[o][out_grant_vc_o[o]])
    else $error("bn_alloc_chk %m: output %0d VC %0d granted without credit", o, out_grant_vc_o[o]);

    // A packet only takes a VC of its own kind
    a_vc_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_grant_o[o] |-> ((in_vc[1] == out_grant_vc_o[o][1])
        && (in_vc[1] || (in_vc == out_grant_vc_o[o]))))
    else $error("bn_alloc_chk %m: input VC %0d sent on output VC %0d", in_vc, out_grant_vc_o[o]);

    // A new packet gets its VC in the same cycle
    a_head_allocated :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out_grant_o[o] && !in_active) |-> out_alloc_o[o][out_grant_vc_o[o]])
    else $error("bn_alloc_chk %m: output %0d VC %0d used without allocation", o, out_grant_vc_o[o]);

    a_grant_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out_grant_o[o] && !in_active)
        |-> (req_out_i[out_grant_in_o[o]][in_vc] == port_e'(o)))
    else $error("bn_alloc_chk %m: head sent to output %0d it did not choose", o);

    // Allocate only free VCs with a credit
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      a_alloc_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_alloc_o[o][v] |-> (out_free_i[o][v] && out_credit_i[o][v]))
      else
        $error("bn_alloc_chk %m: output %0d VC %0d allocated while busy or without credit", o, v);
    end
  end

  // Response VC allocation wait
  // Each response VC arbiter advances past its winner in every cycle with a request, so a
  // response VC that keeps asking one output loses at most once to each requester ranked ahead
  // of it. Its run of lost cycles plus its rank therefore stays below the 14 requesters.
  for (genvar r = 0; r < RSP_REQS; r++) begin : g_rsp_wait
    logic [NUM_PORTS-1:0] asks;
    logic [NUM_PORTS-1:0] wins;
    logic [NUM_PORTS-1:0][WAIT_W-1:0] rank;
    logic [WAIT_W-1:0] wait_q;
    logic [PORT_W-1:0] wait_out_q;

    always_comb begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        asks[o] = va_req_rsp[o][r];
        wins[o] = va_grant_rsp[o][r];
        rank[o] = '0;
        for (int a = 0; a < RSP_REQS; a++) begin
          if ((a != r) && ((rsp_mask_q[o][a] && !rsp_mask_q[o][r])
              || ((rsp_mask_q[o][a] == rsp_mask_q[o][r]) && (a < r)))) begin
            rank[o] = rank[o] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_q <= '0;
        wait_out_q <= '0;
      end else if ((asks != '0) && (wins == '0)) begin
        if (!asks[wait_out_q] || (wait_q == '0)) begin
          wait_q <= WAIT_W'(1);
        end else if (wait_q != '1) begin
          wait_q <= wait_q + 1'b1;
        end
        wait_out_q <= req_out_i[r/2][2+r%2];
      end else begin
        wait_q <= '0;
      end
    end

    a_rsp_wait_ranked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wait_q != '0) |-> ((32'(wait_q) + 32'(rank[wait_out_q])) <= RSP_REQS - 1))
    else $error("bn_alloc_chk %m: response requester %0d waited %0d cycles", r, wait_q);

    a_rsp_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= RSP_REQS - 1)
    else $error("bn_alloc_chk %m: response requester %0d waited %0d cycles", r, wait_q);
  end

  // Switch allocation wait
  // An input VC that owns its output VC and holds a flit with a credit bids high until it moves.
  // While an input bids high and wins nothing, each loss moves its pick's output arbiter past a
  // winner ahead of it, and the pick changes only to a VC ahead of it, so the losing run plus
  // the pick's output rank plus six times its input rank stays within 24. Each win by another
  // VC of the input moves the input arbiter past it, so a bidding VC moves within 99 cycles.
  // The one exception is an output whose receiver goes down at a link reset, which takes back
  // its credits. A pick that loses its credit that way without moving stops bidding, and the
  // pick may fall to a VC behind it, so the run is counted again from that cycle. Each such
  // withdrawal during a VC's wait adds at most one run of 24 lost cycles to its bound.
  localparam int unsigned SA_IN_RANK_MAX = NUM_VCS - 1;
  localparam int unsigned SA_OUT_RANK_MAX = NUM_PORTS - 1;
  localparam int unsigned STREAK_MAX = SA_OUT_RANK_MAX * NUM_VCS;
  localparam int unsigned SWITCH_WAIT_MAX = (STREAK_MAX + 1) * SA_IN_RANK_MAX + STREAK_MAX;
  localparam int unsigned SA_W = 8;

  for (genvar k = 0; k < NUM_PORTS; k++) begin : g_sa_mask
    a_sa_masks_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((sa_in_mask_q[k] << 1) & ~sa_in_mask_q[k]) == '0
        && ((sa_out_mask_q[k] << 1) & ~sa_out_mask_q[k]) == '0)
    else $error("bn_alloc_chk %m: switch arbiter mask of port %0d is not a priority boundary", k);
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_sa_wait
    logic  [   VC_W-1:0] pick_vc;
    port_e               pick_out;
    logic  [   SA_W-1:0] pick_in_rank;
    logic  [   SA_W-1:0] pick_out_rank;
    logic  [   SA_W-1:0] streak_q;
    logic  [   SA_W-1:0] streak;
    logic  [NUM_VCS-1:0] moves;
    logic  [NUM_VCS-1:0] held_q;
    logic  [NUM_VCS-1:0] owned_credit;
    logic  [NUM_VCS-1:0] owned_credit_q;
    logic  [NUM_VCS-1:0] pick_q;
    logic                lost_q;
    logic                withdrawn;

    // Rank the pick among the input's VCs and the input at the pick's output
    always_comb begin
      pick_vc = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (sa_pick[i][v]) pick_vc = VC_W'(v);
      end
      pick_out = out_port_q[i][pick_vc];
      pick_in_rank = '0;
      pick_out_rank = '0;
      for (int a = 0; a < NUM_VCS; a++) begin
        if ((VC_W'(a) != pick_vc) && ((sa_in_mask_q[i][a] && !sa_in_mask_q[i][pick_vc])
            || ((sa_in_mask_q[i][a] == sa_in_mask_q[i][pick_vc]) && (VC_W'(a) < pick_vc)))) begin
          pick_in_rank = pick_in_rank + 1'b1;
        end
      end
      for (int a = 0; a < NUM_PORTS; a++) begin
        if ((a != i) && ((sa_out_mask_q[pick_out][a] && !sa_out_mask_q[pick_out][i])
            || ((sa_out_mask_q[pick_out][a] == sa_out_mask_q[pick_out][i]) && (a < i)))) begin
          pick_out_rank = pick_out_rank + 1'b1;
        end
      end
    end

    // Find a pick whose output took back its credit
    // Only the owner of an output VC spends its credits, so a credit that is gone while the owner
    // lost and still holds its flit was taken back by the output stage at a link reset.
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign moves[v] = in_grant_o[i] && in_grant_vc_o[i] == VC_W'(v);
      assign owned_credit[v] = active_q[i][v] && (32'(out_port_q[i][v]) < NUM_PORTS)
          && out_credit_i[out_port_q[i][v]][out_vc_q[i][v]];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owned_credit_q <= '0;
        pick_q <= '0;
        lost_q <= 1'b0;
      end else begin
        owned_credit_q <= owned_credit;
        pick_q <= sa_pick[i];
        lost_q <= sa_nonspec[i] && !sa_in_won[i];
      end
    end

    assign withdrawn = lost_q
        && ((pick_q & owned_credit_q & ~owned_credit & active_q[i] & req_valid_i[i]) != '0);

    // Count the cycles in a row that the input bids high and wins no output
    always_ff @(posedge clk) begin
      if (!rst_n || !sa_nonspec[i] || sa_in_won[i]) begin
        streak_q <= '0;
      end else if (streak != '1) begin
        streak_q <= streak + 1'b1;
      end
    end

    assign streak = withdrawn ? '0 : streak_q;

    always_ff @(posedge clk) begin
      if (!rst_n) held_q <= '0;
      else held_q <= (nonspec[i] | va_win[i]) & ~moves;
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_owned_port
      a_sa_owned_port :
      assert property (@(posedge clk) disable iff (!rst_n)
          active_q[i][v] |-> (32'(out_port_q[i][v]) < NUM_PORTS))
      else $error("bn_alloc_chk %m: input %0d VC %0d owns output %0d", i, v, out_port_q[i][v]);
    end

    a_sa_streak_ranked :
    assert property (@(posedge clk) disable iff (!rst_n)
        sa_nonspec[i] |->
        ((32'(streak) + 32'(pick_out_rank) + SA_OUT_RANK_MAX * 32'(pick_in_rank)) <= STREAK_MAX))
    else $error("bn_alloc_chk %m: input %0d lost switch allocation %0d cycles", i, streak);

    for (genvar c = 0; c < NUM_VCS; c++) begin : g_vc_wait
      logic [SA_W-1:0] rank;
      logic [SA_W-1:0] wait_q;
      logic [SA_W-1:0] other_wins_q;
      logic [SA_W-1:0] withdrawals_q;
      logic [SA_W-1:0] withdrawals;

      always_comb begin
        rank = '0;
        for (int a = 0; a < NUM_VCS; a++) begin
          if ((a != c) && ((sa_in_mask_q[i][a] && !sa_in_mask_q[i][c])
              || ((sa_in_mask_q[i][a] == sa_in_mask_q[i][c]) && (a < c)))) begin
            rank = rank + 1'b1;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || !nonspec[i][c] || moves[c]) begin
          wait_q <= '0;
          other_wins_q <= '0;
          withdrawals_q <= '0;
        end else begin
          if (wait_q != '1) wait_q <= wait_q + 1'b1;
          if (sa_in_won[i] && other_wins_q != '1) other_wins_q <= other_wins_q + 1'b1;
          withdrawals_q <= withdrawals;
        end
      end

      // Count the withdrawals during the wait, this cycle's included
      assign withdrawals = (withdrawn && (wait_q != '0) && (withdrawals_q != '1))
          ? withdrawals_q + 1'b1 : withdrawals_q;

      // A VC granted its output VC, or bidding high, keeps bidding until it moves
      // A sender restart may empty the VC and a link restart may take back the output's credits,
      // which the proofs rule out by resetting each end once at the start. In simulation the
      // check therefore holds while the flit is still offered and its output VC holds a credit.
      a_sa_held_bids :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_q[c] && req_valid_i[i][c] && out_credit_i[out_port_q[i][c]][out_vc_q[i][c]]
          |-> nonspec[i][c])
      else $error("bn_alloc_chk %m: input %0d VC %0d stopped bidding before it moved", i, c);

      a_sa_other_wins_ranked :
      assert property (@(posedge clk) disable iff (!rst_n)
          (wait_q != '0) |-> ((32'(other_wins_q) + 32'(rank)) <= SA_IN_RANK_MAX))
      else $error("bn_alloc_chk %m: input %0d VC %0d passed %0d times", i, c, other_wins_q);

      a_sa_wait_ranked :
      assert property (@(posedge clk) disable iff (!rst_n)
          (wait_q != '0) |-> (32'(wait_q) <= ((STREAK_MAX + 1) * 32'(other_wins_q)
          + STREAK_MAX * 32'(withdrawals) + 32'(streak))))
      else $error("bn_alloc_chk %m: input %0d VC %0d waited %0d cycles", i, c, wait_q);

      a_sa_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(wait_q) <= SWITCH_WAIT_MAX + STREAK_MAX * 32'(withdrawals))
      else
        $error(
            "bn_alloc_chk %m: input %0d VC %0d waited %0d cycles after %0d withdrawals",
            i,
            c,
            wait_q,
            withdrawals
        );
    end
  end

endmodule

bind bn_alloc bn_alloc_chk u_bn_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid_i(req_valid_i),
    .req_head_i(req_head_i),
    .req_out_i(req_out_i),
    .out_free_i(out_free_i),
    .out_credit_i(out_credit_i | out_credit_new_i),
    .in_grant_o(in_grant_o),
    .in_grant_vc_o(in_grant_vc_o),
    .out_grant_o(out_grant_o),
    .out_grant_in_o(out_grant_in_o),
    .out_grant_vc_o(out_grant_vc_o),
    .out_alloc_o(out_alloc_o),
    .active_q(active_q),
    .out_vc_q(out_vc_q),
    .sa_pick(sa_pick),
    .sa_out_pick(sa_out_pick),
    .va_grant_write(va_grant_write),
    .va_grant_read(va_grant_read),
    .va_grant_rsp(va_grant_rsp),
    .va_req_rsp(va_req_rsp),
    .rsp_mask_q({
      g_va[6].u_rsp.mask_q,
      g_va[5].u_rsp.mask_q,
      g_va[4].u_rsp.mask_q,
      g_va[3].u_rsp.mask_q,
      g_va[2].u_rsp.mask_q,
      g_va[1].u_rsp.mask_q,
      g_va[0].u_rsp.mask_q
    }),
    .nonspec(nonspec),
    .va_win(va_win),
    .sa_nonspec(sa_nonspec),
    .sa_in_won(sa_in_won),
    .out_port_q(out_port_q),
    .sa_in_mask_q({
      g_sa_in[6].u_rr.mask_q,
      g_sa_in[5].u_rr.mask_q,
      g_sa_in[4].u_rr.mask_q,
      g_sa_in[3].u_rr.mask_q,
      g_sa_in[2].u_rr.mask_q,
      g_sa_in[1].u_rr.mask_q,
      g_sa_in[0].u_rr.mask_q
    }),
    .sa_out_mask_q({
      g_sa_out[6].u_rr.mask_q,
      g_sa_out[5].u_rr.mask_q,
      g_sa_out[4].u_rr.mask_q,
      g_sa_out[3].u_rr.mask_q,
      g_sa_out[2].u_rr.mask_q,
      g_sa_out[1].u_rr.mask_q,
      g_sa_out[0].u_rr.mask_q
    }),
    .in_waiting(in_waiting),
    .out_wanted(out_wanted)
);
