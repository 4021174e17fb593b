// Formal harness around the allocator

module bn_fv_alloc
  import bn_pkg::*;
#(
    // Hold the chosen input's granted VCs ready, as the input port and output stage keep them
    parameter bit SWITCH_BOUND = 1'b0
);

  localparam int unsigned RSP_REQS = 2 * NUM_PORTS;
  localparam int unsigned WAIT_W = 4;

  // Generate the clock and a reset of two cycles
  logic clk;
  logic [1:0] reset_count;
  logic rst_n;

  initial reset_count = '0;

  bn_fv_clock u_clock (.clk(clk));

  always_ff @(posedge clk) begin
    if (reset_count != 2'd2) reset_count <= reset_count + 1'b1;
  end

  assign rst_n = reset_count == 2'd2;

  // Draw every request and every output state freely in every step
  logic [3:0][63:0] free;

  for (genvar k = 0; k < 4; k++) begin : g_free
    bn_fv_anyseq u_free (.value(free[k]));
  end

  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] req_valid;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] req_head;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] req_tail;
  port_e [NUM_PORTS-1:0][NUM_VCS-1:0] req_out;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_free;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_credit;

  assign req_valid  = free[0][27:0];
  assign req_head   = free[0][55:28];
  assign req_tail   = free[1][27:0];
  assign out_free   = free[1][55:28];
  assign out_credit = free[2][27:0];
  assign req_out    = {free[3][41:0], free[2][63:22]};

  logic  [NUM_PORTS-1:0]              in_grant;
  logic  [NUM_PORTS-1:0][   VC_W-1:0] in_grant_vc;
  logic  [NUM_PORTS-1:0]              out_grant;
  port_e [NUM_PORTS-1:0]              out_grant_in;
  logic  [NUM_PORTS-1:0][   VC_W-1:0] out_grant_vc;
  logic  [NUM_PORTS-1:0]              out_grant_tail;
  logic  [NUM_PORTS-1:0][NUM_VCS-1:0] out_alloc;

  bn_alloc u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid_i     (req_valid),
      .req_head_i      (req_head),
      .req_tail_i      (req_tail),
      .req_out_i       (req_out),
      .out_free_i      (out_free),
      .out_credit_i    (out_credit),
      .out_credit_new_i('0),
      .in_grant_o      (in_grant),
      .in_grant_vc_o   (in_grant_vc),
      .out_grant_o     (out_grant),
      .out_grant_in_o  (out_grant_in),
      .out_grant_vc_o  (out_grant_vc),
      .out_grant_tail_o(out_grant_tail),
      .out_alloc_o     (out_alloc),
      .in_owed_i       ('0),
      .in_credit_o     ()
  );

  function automatic logic onehot0(input logic [31:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  // Choose one response VC of one input, and one output it may ask, to follow
  logic [63:0] chosen_free;
  logic [PORT_W-1:0] chosen_in;
  logic [VC_W-1:0] chosen_vc;
  logic [$clog2(RSP_REQS)-1:0] chosen_index;
  logic [PORT_W-1:0] chosen_out;

  bn_fv_anyconst u_chosen (.value(chosen_free));

  assign chosen_in    = chosen_free[2:0];
  assign chosen_vc    = {1'b1, chosen_free[3]};
  assign chosen_index = {chosen_in, chosen_free[3]};
  assign chosen_out   = chosen_free[6:4];

  // Rank of the chosen VC in the chosen output's response VC arbiter: the requesters that beat it
  logic [NUM_PORTS-1:0][RSP_REQS-1:0] masks;
  logic [RSP_REQS-1:0] mask;
  logic [WAIT_W-1:0] rank;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_mask
    assign masks[o] = u_alloc.g_va[o].u_rsp.mask_q;
  end

  assign mask = masks[chosen_out];

  always_comb begin
    rank = '0;
    for (int a = 0; a < RSP_REQS; a++) begin
      if ((a != chosen_index) && ((mask[a] && !mask[chosen_index])
          || ((mask[a] == mask[chosen_index]) && (a < chosen_index)))) begin
        rank = rank + 1'b1;
      end
    end
  end

  // Count the cycles in a row that the chosen VC asks the chosen output for a VC and loses
  logic asks;
  logic wins;
  logic [WAIT_W-1:0] wait_q;

  assign asks = u_alloc.va_req_rsp[chosen_out][chosen_index];
  assign wins = u_alloc.va_grant_rsp[chosen_out][chosen_index];

  always_ff @(posedge clk) begin
    if (!rst_n || !asks || wins) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Per-input and per-output checks
  logic [NUM_PORTS-1:0] one_grant_per_input;
  logic [NUM_PORTS-1:0] grant_has_flit;
  logic [NUM_PORTS-1:0] input_pick_onehot;
  logic [NUM_PORTS-1:0] output_pick_onehot;
  logic [NUM_PORTS-1:0] vc_grant_onehot;
  logic [NUM_PORTS-1:0] vc_column_onehot;
  logic [NUM_PORTS-1:0] grant_credit;
  logic [NUM_PORTS-1:0] grant_class;
  logic [NUM_PORTS-1:0] alloc_class;
  logic [NUM_PORTS-1:0] owned_class;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [3:0] count;
      logic [NUM_PORTS-1:0] write_column;
      logic [NUM_PORTS-1:0] read_column;
      logic [NUM_PORTS-1:0] rsp0_column;
      logic [NUM_PORTS-1:0] rsp1_column;
      count = '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (out_grant[o] && (out_grant_in[o] == port_e'(i))) count = count + 1'b1;
        write_column[o] = u_alloc.va_grant_write[o][i];
        read_column[o]  = u_alloc.va_grant_read[o][i];
        rsp0_column[o]  = u_alloc.va_grant_rsp[o][2*i];
        rsp1_column[o]  = u_alloc.va_grant_rsp[o][2*i+1];
      end
      one_grant_per_input[i] = count == (in_grant[i] ? 4'd1 : 4'd0);
      grant_has_flit[i] = !in_grant[i] || req_valid[i][in_grant_vc[i]];
      input_pick_onehot[i] = onehot0(u_alloc.sa_pick[i]);
      vc_column_onehot[i] = onehot0(write_column) && onehot0(read_column) && onehot0(rsp0_column) &&
          onehot0(rsp1_column);

      // An owned output VC is of the input VC's own kind, and a request VC keeps its number
      owned_class[i] = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (u_alloc.active_q[i][v]) begin
          owned_class[i] = owned_class[i] && ((v >= VC_RSP0) ? u_alloc.out_vc_q[i][v][1]
              : (u_alloc.out_vc_q[i][v] == VC_W'(v)));
        end
      end
    end

    for (int o = 0; o < NUM_PORTS; o++) begin
      logic [VC_W-1:0] in_vc;
      in_vc = in_grant_vc[out_grant_in[o]];
      output_pick_onehot[o] = onehot0(u_alloc.sa_out_pick[o]);
      vc_grant_onehot[o] = onehot0(u_alloc.va_grant_write[o]) &&
          onehot0(u_alloc.va_grant_read[o]) && onehot0(u_alloc.va_grant_rsp[o]);
      grant_credit[o] = !out_grant[o] || out_credit[o][out_grant_vc[o]];
      grant_class[o] = !out_grant[o] || ((in_vc[1] == out_grant_vc[o][1])
          && (in_vc[1] || (in_vc == out_grant_vc[o])));

      // A request VC is allocated only to its own input VC number, a response VC to a response
      alloc_class[o] = (!out_alloc[o][VC_REQ0] || (u_alloc.va_grant_write[o] != '0))
          && (!out_alloc[o][VC_REQ1] || (u_alloc.va_grant_read[o] != '0))
          && (!(out_alloc[o][VC_RSP0] || out_alloc[o][VC_RSP1])
              || (u_alloc.va_grant_rsp[o] != '0))
          && onehot0(out_alloc[o][VC_RSP1:VC_RSP0]) &&
          ((out_alloc[o] & ~(out_free[o] & out_credit[o])) == '0);
    end
  end

  // Follow the chosen input through switch allocation
  // An input VC that owns its output VC and holds a flit with a credit bids at the high level.
  // Its input port keeps the flit until it is read, and no other input VC spends the credit of
  // an owned output VC, so such a VC keeps bidding until it moves.
  localparam int unsigned SA_IN_RANK_MAX = NUM_VCS - 1;
  localparam int unsigned SA_OUT_RANK_MAX = NUM_PORTS - 1;
  localparam int unsigned STREAK_MAX = SA_OUT_RANK_MAX * NUM_VCS;
  localparam int unsigned SWITCH_WAIT_MAX = (STREAK_MAX + 1) * SA_IN_RANK_MAX + STREAK_MAX;
  localparam int unsigned SA_W = 8;

  logic [NUM_VCS-1:0] chosen_bids;
  logic [NUM_VCS-1:0] chosen_moves;
  logic [NUM_VCS-1:0] chosen_held;
  logic [NUM_VCS-1:0] chosen_held_q;
  logic [NUM_VCS-1:0] chosen_pick;
  logic chosen_in_won;
  logic chosen_high;

  assign chosen_bids    = u_alloc.nonspec[chosen_in];
  assign chosen_pick    = u_alloc.sa_pick[chosen_in];
  assign chosen_in_won  = u_alloc.sa_in_won[chosen_in];
  assign chosen_high    = u_alloc.sa_nonspec[chosen_in];

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chosen_vc
    assign chosen_moves[v] = in_grant[chosen_in] && in_grant_vc[chosen_in] == VC_W'(v);
    assign chosen_held[v]  = (chosen_bids[v] || u_alloc.va_win[chosen_in][v]) && !chosen_moves[v];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) chosen_held_q <= '0;
    else chosen_held_q <= chosen_held;
  end

  // Rank the input's pick among its VCs and the input at the pick's output
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] in_masks;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] out_masks;
  logic [NUM_VCS-1:0] in_mask;
  logic [NUM_PORTS-1:0] out_mask;
  logic [VC_W-1:0] pick_vc;
  logic [PORT_W-1:0] pick_out;
  logic [SA_W-1:0] pick_in_rank;
  logic [SA_W-1:0] chosen_in_rank;
  logic [SA_W-1:0] pick_out_rank;

  for (genvar k = 0; k < NUM_PORTS; k++) begin : g_sa_mask
    assign in_masks[k]  = u_alloc.g_sa_in[k].u_rr.mask_q;
    assign out_masks[k] = u_alloc.g_sa_out[k].u_rr.mask_q;
  end

  assign in_mask = in_masks[chosen_in];

  always_comb begin
    pick_vc = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (chosen_pick[v]) pick_vc = VC_W'(v);
    end
  end

  assign pick_out = u_alloc.out_port_q[chosen_in][pick_vc];
  assign out_mask = out_masks[pick_out];

  always_comb begin
    pick_in_rank   = '0;
    chosen_in_rank = '0;
    pick_out_rank  = '0;
    for (int a = 0; a < NUM_VCS; a++) begin
      if ((a != pick_vc) && ((in_mask[a] && !in_mask[pick_vc])
          || ((in_mask[a] == in_mask[pick_vc]) && (a < pick_vc)))) begin
        pick_in_rank = pick_in_rank + 1'b1;
      end
      if ((a != chosen_vc) && ((in_mask[a] && !in_mask[chosen_vc])
          || ((in_mask[a] == in_mask[chosen_vc]) && (a < chosen_vc)))) begin
        chosen_in_rank = chosen_in_rank + 1'b1;
      end
    end
    for (int a = 0; a < NUM_PORTS; a++) begin
      if ((a != chosen_in) && ((out_mask[a] && !out_mask[chosen_in])
          || ((out_mask[a] == out_mask[chosen_in]) && (a < chosen_in)))) begin
        pick_out_rank = pick_out_rank + 1'b1;
      end
    end
  end

  // Count the cycles in a row that the input bids high and wins no output
  logic [SA_W-1:0] streak_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !chosen_high || chosen_in_won) begin
      streak_q <= '0;
    end else if (streak_q != '1) begin
      streak_q <= streak_q + 1'b1;
    end
  end

  // Count the cycles the chosen VC bids high without moving, and the input's wins meanwhile
  logic [SA_W-1:0] switch_wait_q;
  logic [SA_W-1:0] other_wins_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !chosen_bids[chosen_vc] || chosen_moves[chosen_vc]) begin
      switch_wait_q <= '0;
      other_wins_q  <= '0;
    end else begin
      if (switch_wait_q != '1) switch_wait_q <= switch_wait_q + 1'b1;
      if (chosen_in_won && other_wins_q != '1) other_wins_q <= other_wins_q + 1'b1;
    end
  end

  function automatic logic upper_closed(input logic [31:0] mask, input int unsigned width);
    logic [31:0] span;
    span = (32'(1) << width) - 1;
    return (((mask << 1) & ~mask) & span) == '0;
  endfunction

  logic [NUM_PORTS-1:0] masks_closed;

  always_comb begin
    for (int k = 0; k < NUM_PORTS; k++) begin
      masks_closed[k] = upper_closed(32'(in_masks[k]), NUM_VCS)
          && upper_closed(32'(out_masks[k]), NUM_PORTS);
    end
  end

  logic streak_ranked;
  logic switch_wait_ranked;
  logic other_wins_ranked;

  assign streak_ranked = !chosen_high
      || (32'(streak_q) + 32'(pick_out_rank) + SA_OUT_RANK_MAX * 32'(pick_in_rank) <= STREAK_MAX);
  assign other_wins_ranked = (switch_wait_q == '0)
      || (32'(other_wins_q) + 32'(chosen_in_rank) <= SA_IN_RANK_MAX);
  assign switch_wait_ranked = (switch_wait_q == '0)
      || (32'(switch_wait_q) <= (STREAK_MAX + 1) * 32'(other_wins_q) + 32'(streak_q));

  logic owned_ports_valid;

  always_comb begin
    owned_ports_valid = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (u_alloc.active_q[chosen_in][v] && (u_alloc.out_port_q[chosen_in][v] >= NUM_PORTS)) begin
        owned_ports_valid = 1'b0;
      end
    end
  end

  if (SWITCH_BOUND) begin : g_switch_bound
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      always_comb begin
        assume (req_out[chosen_in][v] < NUM_PORTS);
        if (rst_n && chosen_held_q[v]) begin
          assume (req_valid[chosen_in][v]);
          assume (out_credit[u_alloc.out_port_q[chosen_in][v]][u_alloc.out_vc_q[chosen_in][v]]);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        alloc_sa_masks_closed : assert (&masks_closed);
        alloc_sa_owned_port : assert (owned_ports_valid);
        alloc_sa_streak_ranked : assert (streak_ranked);
        alloc_sa_other_wins_ranked : assert (other_wins_ranked);
        alloc_sa_wait_ranked : assert (switch_wait_ranked);
        alloc_sa_wait_bound : assert (32'(switch_wait_q) <= SWITCH_WAIT_MAX);
        alloc_sa_granted_bids : assert (!chosen_held_q[chosen_vc] || chosen_bids[chosen_vc]);
        alloc_cover_sa_won_late : cover (chosen_moves[chosen_vc] && (switch_wait_q >= 8));
      end
    end
  end

  logic wait_ranked;

  assign wait_ranked = (wait_q == '0) || (32'(wait_q) + 32'(rank) <= RSP_REQS - 1);

  always_comb begin
    assume (chosen_in < NUM_PORTS);
    assume (chosen_out < NUM_PORTS);

    if (rst_n) begin
      alloc_one_grant_per_input : assert (&one_grant_per_input);
      alloc_grant_has_flit : assert (&grant_has_flit);
      alloc_input_onehot : assert (&input_pick_onehot);
      alloc_output_onehot : assert (&output_pick_onehot);
      alloc_vc_onehot : assert (&vc_grant_onehot);
      alloc_vc_column_onehot : assert (&vc_column_onehot);
      alloc_grant_credit : assert (&grant_credit);
      alloc_class_isolation : assert (&grant_class);
      alloc_vc_class : assert (&alloc_class);
      alloc_owned_class : assert (&owned_class);
      alloc_rsp_wait_ranked : assert (wait_ranked);
      alloc_rsp_wait_bound : assert (wait_q <= RSP_REQS - 1);

      alloc_cover_rsp_won_late : cover (wins && (wait_q >= 3));
      alloc_cover_rsp_moved :
      cover (in_grant[chosen_in] && (in_grant_vc[chosen_in] == chosen_vc)
          && u_alloc.active_q[chosen_in][chosen_vc]);
    end
  end

endmodule
