// Formal harness around one input port

module bn_fv_inport
  import bn_pkg::*;
#(
    parameter int unsigned DEPTH      = DEPTH_HORIZ,
    parameter bit          SPLIT      = 1'b0,
    parameter bit          CREDIT_REG = 1'b1,
    // Add the rules the neighbors assume: the vertical credit return after reset, the S2 read
    parameter bit          CHECK_RETURN = 1'b0,
    parameter bit          CHECK_READ = 1'b0
);

  localparam int unsigned HALVES = SPLIT ? 2 : 1;
  localparam int unsigned HALF_VCS = NUM_VCS / HALVES;
  localparam int unsigned ARRAY_DEPTH = HALF_VCS * DEPTH;
  localparam int unsigned ADDR_W = $clog2(ARRAY_DEPTH);
  localparam int unsigned COUNT_W = CREDIT_W + 1;

  // Payload bit that marks the followed flit (hdr.tag[0] on a head)
  localparam int unsigned MARK_BIT = 25;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [COUNT_W-1:0] count_t;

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

  // Free inputs
  logic [7:0][63:0] free;
  logic [63:0] fixed;

  for (genvar k = 0; k < 8; k++) begin : g_free
    bn_fv_anyseq u_free (.value(free[k]));
  end

  bn_fv_anyconst u_fixed (.value(fixed));

  logic        [  NUM_VCS-1:0]                            advertise;
  logic        [  NUM_VCS-1:0]                            repay;
  logic        [  NUM_VCS-1:0]                            restart;
  node_t                                                  node;
  route_mode_e                                            mode;
  sel_mode_e                                              sel;
  logic        [   HALVES-1:0]                            link_valid;
  logic        [   HALVES-1:0][   VC_W-1:0]               link_vc;
  flit_t       [   HALVES-1:0]                            link_flit;
  logic        [   HALVES-1:0]                            mark_wish;
  logic        [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] out_count;
  logic        [          1:0][ RANK_W-1:0]               rank;
  rank_t       [NUM_NODES-1:0]                            rank_table;
  port_mask_t                                             asleep;
  logic                                                   grant;
  logic        [     VC_W-1:0]                            grant_vc;

  assign advertise = free[0][3:0];
  assign repay     = free[0][7:4];
  assign restart   = free[0][11:8];
  assign grant     = free[0][12];
  assign grant_vc  = free[0][14:13];
  assign out_count = {free[2][47:0], free[1]};
  assign node      = node_t'(fixed[5:0]);
  assign mode      = route_mode_e'(fixed[7:6]);
  assign sel       = sel_mode_e'(fixed[8]);
  assign rank      = free[0][22+:2*RANK_W];
  assign asleep    = free[0][40:34];

  // Give the even and the odd destinations a free rank each
  for (genvar d = 0; d < NUM_NODES; d++) begin : g_rank
    assign rank_table[d] = rank[d%2];
  end

  // Choose the VC whose flit is followed
  logic [VC_W-1:0] chosen_vc;

  assign chosen_vc = fixed[10:9];

  // Sender model per VC: credits held, open packet, flits stored in the port
  count_t [NUM_VCS-1:0] sender_q;
  count_t [NUM_VCS-1:0] stored_q;
  count_t [NUM_VCS-1:0] debt_q;
  logic [NUM_VCS-1:0] write_open_q;
  logic [NUM_VCS-1:0] read_open_q;

  // Links: a head exactly when no packet is open on the VC, the mark on the chosen flit only
  logic mark_done_q;
  logic [HALVES-1:0] mark_send;

  for (genvar h = 0; h < HALVES; h++) begin : g_link
    flit_t raw;

    assign raw = {free[4+2*h][FLIT_W-64-1:0], free[3+2*h]};
    assign link_valid[h] = free[0][16+h];
    assign link_vc[h] = SPLIT ? {1'(h), free[0][18+h]} : free[0][19:18];
    assign mark_wish[h] = free[0][20+h];
    assign mark_send[h]  = link_valid[h] && (link_vc[h] == chosen_vc) && !mark_done_q
        && mark_wish[h];

    always_comb begin
      link_flit[h]                   = raw;
      link_flit[h].head              = !write_open_q[link_vc[h]];
      link_flit[h].payload[MARK_BIT] = mark_send[h];
    end
  end

  logic  [NUM_VCS-1:0] credit;
  logic                flit_valid;
  flit_t               flit;

  /* verilator lint_off PINCONNECTEMPTY */
  bn_inport #(
      .DEPTH     (DEPTH),
      .SPLIT     (SPLIT),
      .CREDIT_REG(CREDIT_REG)
  ) u_inport (
      .clk         (clk),
      .rst_n       (rst_n),
      .advertise_i (advertise),
      .repay_i     (repay),
      .restart_i   (restart),
      .node_i      (node),
      .mode_i      (mode),
      .sel_i       (sel),
      .link_valid_i(link_valid),
      .link_vc_i   (link_vc),
      .link_flit_i (link_flit),
      .credit_o    (credit),
      .out_count_i (out_count),
      .rank_i      (rank_table),
      .asleep_i    (asleep),
      .req_valid_o (),
      .req_head_o  (),
      .req_tail_o  (),
      .req_out_o   (),
      .grant_i     (grant),
      .grant_vc_i  (grant_vc),
      .flit_valid_o(flit_valid),
      .flit_o      (flit),
      .wake_o      (),
      .idle_o      (),
      .owed_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Writes and reads per VC as the environment sees them
  logic [NUM_VCS-1:0] write;
  logic [NUM_VCS-1:0] read;
  logic [NUM_VCS-1:0] write_tail;
  logic               write_mark;

  always_comb begin
    write = '0;
    write_tail = '0;
    for (int h = 0; h < HALVES; h++) begin
      if (link_valid[h]) begin
        write[link_vc[h]] = 1'b1;
        write_tail[link_vc[h]] = link_flit[h].tail;
      end
    end
    write_mark = mark_send != '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      read[v] = grant && (grant_vc == VC_W'(v));
    end
  end

  // Credits and restarts as the sender sees them
  // The vertical form drives only its owed flags, and the router adds the slot that S1 frees. It
  // ignores restart, because the vertical link lends the slots to the far sender itself.
  logic [NUM_VCS-1:0] credit_seen;
  logic [NUM_VCS-1:0] restart_seen;

  assign credit_seen  = CREDIT_REG ? credit : ({NUM_VCS{rst_n}} & (credit | read));
  assign restart_seen = CREDIT_REG ? restart : '0;

  // Mark the cycles after the first one out of reset, when the owed flags have settled
  logic settled_q;

  always_ff @(posedge clk) begin
    settled_q <= rst_n;
  end

  // Environment rules
  // A sender sends only with a credit, goes down only with the port empty and between packets,
  // and a down sender gets no credit. The allocator grants only a VC with a flit.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      if (link_valid[h]) begin
        assume (sender_q[link_vc[h]] != '0);
        assume (!restart_seen[link_vc[h]]);
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (restart_seen[v]) begin
        assume ((stored_q[v] == '0) && !write_open_q[v] && !read_open_q[v]);
        assume (!advertise[v] && !repay[v]);
      end
    end
    if (grant) assume (u_inport.req_valid_o[grant_vc]);
    if (!rst_n) assume (link_valid == '0);
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (!rst_n || restart_seen[v]) begin
        sender_q[v] <= '0;
        debt_q[v]   <= count_t'(DEPTH);
      end else begin
        sender_q[v] <= sender_q[v] + count_t'(credit_seen[v]) - count_t'(write[v]);
        debt_q[v]   <= debt_q[v] + count_t'(read[v]) - count_t'(credit_seen[v]);
      end

      if (!rst_n) begin
        stored_q[v] <= '0;
        write_open_q[v] <= 1'b0;
        read_open_q[v] <= 1'b0;
      end else begin
        stored_q[v] <= stored_q[v] + count_t'(write[v]) - count_t'(read[v]);
        if (write[v]) write_open_q[v] <= !write_tail[v];
        if (read[v]) read_open_q[v] <= !u_inport.req_tail_o[v];
      end
    end
  end

  // Follow the marked flit: the flits of its VC ahead of it, then its exit at S2
  logic   tracked_q;
  count_t ahead_q;
  count_t ahead_at_mark_q;
  logic   mark_head_q;
  logic   mark_tail_q;
  logic   exit_valid_q;
  logic   exit_mark_q;
  logic   exit_head_q;
  logic   exit_tail_q;
  flit_t  mark_flit;
  flit_t  mark_flit_q;

  always_comb begin
    mark_flit = link_flit[0];
    for (int h = 0; h < HALVES; h++) begin
      if (mark_send[h]) mark_flit = link_flit[h];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_done_q <= 1'b0;
      tracked_q <= 1'b0;
      ahead_q <= '0;
    end else if (write_mark) begin
      mark_done_q <= 1'b1;
      tracked_q <= 1'b1;
      ahead_q <= stored_q[chosen_vc] - count_t'(read[chosen_vc]);
      ahead_at_mark_q <= stored_q[chosen_vc] - count_t'(read[chosen_vc]);
      mark_head_q <= !write_open_q[chosen_vc];
      mark_tail_q <= write_tail[chosen_vc];
      mark_flit_q <= mark_flit;
    end else if (tracked_q && read[chosen_vc]) begin
      if (ahead_q == '0) tracked_q <= 1'b0;
      else ahead_q <= ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exit_valid_q <= 1'b0;
    end else begin
      exit_valid_q <= grant;
    end
    exit_mark_q <= tracked_q && read[chosen_vc] && (ahead_q == '0);
    exit_head_q <= u_inport.req_head_o[grant_vc];
    exit_tail_q <= u_inport.req_tail_o[grant_vc];
  end

  // Slot of a VC at a distance from its read pointer
  function automatic addr_t vc_base(input int unsigned vc);
    return addr_t'((vc % HALF_VCS) * DEPTH);
  endfunction

  function automatic int unsigned half_of(input int unsigned vc);
    return SPLIT ? vc / HALF_VCS : 0;
  endfunction

  // Per-VC invariants
  logic [NUM_VCS-1:0] slots_conserved;
  logic [NUM_VCS-1:0] credits_match_reads;
  logic [NUM_VCS-1:0] stored_match;
  logic [NUM_VCS-1:0] pointers_in_range;
  logic [NUM_VCS-1:0] pointers_apart;
  logic [NUM_VCS-1:0] empty_between_packets;
  logic [NUM_VCS-1:0] owed_flag;
  logic [NUM_VCS-1:0] flags_registered;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    localparam addr_t BASE = vc_base(v);
    localparam addr_t LAST = BASE + addr_t'(DEPTH - 1);

    count_t in_flight;
    count_t count;
    count_t owed;
    count_t distance;
    addr_t  wr_ptr;
    addr_t  rd_ptr;

    assign count = count_t'(u_inport.count_q[v]);
    assign owed = count_t'(u_inport.owed_q[v]);
    assign in_flight = CREDIT_REG ? count_t'(u_inport.credit_q[v]) : '0;
    assign wr_ptr = u_inport.wr_ptr_q[v];
    assign rd_ptr = u_inport.rd_ptr_q[v];
    assign distance  = (wr_ptr >= rd_ptr) ? count_t'(wr_ptr - rd_ptr)
        : count_t'(wr_ptr + addr_t'(DEPTH) - rd_ptr);

    assign slots_conserved[v] = (32'(sender_q[v]) + 32'(count) + 32'(owed) + 32'(in_flight)
        == DEPTH) && (sender_q[v] <= count_t'(DEPTH)) && (owed <= count_t'(DEPTH));
    assign credits_match_reads[v] = (32'(debt_q[v]) == 32'(owed) + 32'(in_flight))
        && (!credit_seen[v] || (debt_q[v] != '0) || read[v]);
    assign stored_match[v] = stored_q[v] == count;
    assign pointers_in_range[v] = (wr_ptr >= BASE) && (wr_ptr <= LAST) && (rd_ptr >= BASE)
        && (rd_ptr <= LAST);
    assign pointers_apart[v] = (count <= count_t'(DEPTH))
        && (distance == ((count == count_t'(DEPTH)) ? '0 : count));
    assign owed_flag[v] = CREDIT_REG || !settled_q || (credit[v] == (owed != '0));
    assign empty_between_packets[v] = (count != '0) || (read_open_q[v] == write_open_q[v]);
    assign flags_registered[v] = (u_inport.held_q[v] == (count != '0))
        && (u_inport.owed_nz_q[v] == (owed != '0));
  end

  // Per-slot invariants
  logic [HALVES-1:0][ARRAY_DEPTH-1:0] mark_only_tracked;
  logic [HALVES-1:0][ARRAY_DEPTH-1:0] tracked_in_slot;
  logic [HALVES-1:0][ARRAY_DEPTH-1:0] tracked_whole;
  logic [HALVES-1:0][ARRAY_DEPTH-1:0] flags_match;
  logic [HALVES-1:0][ARRAY_DEPTH-1:0] packets_whole;
  logic [HALVES-1:0][ARRAY_DEPTH-1:0] front_matches;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar s = 0; s < ARRAY_DEPTH; s++) begin : g_slot
      localparam int unsigned V = h * HALF_VCS + s / DEPTH;
      localparam int unsigned REL = s % DEPTH;
      localparam addr_t NEXT = addr_t'((s / DEPTH) * DEPTH + (REL + 1) % DEPTH);

      flit_t  stored;
      count_t rd_rel;
      count_t offset;
      count_t count;
      logic   occupied;
      logic   is_tracked;
      logic   head;
      logic   tail;

      // A vertical input holds its newest flit in the landing flops for one cycle
      if (CREDIT_REG) begin : g_array
        assign stored = u_inport.g_ram[h].u_ram.g_flops.mem[s];
      end else begin : g_landed
        assign stored = (u_inport.g_ram[h].g_land.land_valid_q
            && (u_inport.g_ram[h].g_land.land_addr_q == addr_t'(s)))
            ? u_inport.g_ram[h].g_land.land_flit_q : u_inport.g_ram[h].u_ram.g_flops.mem[s];
      end
      assign head = u_inport.slot_head_q[h][s];
      assign tail = u_inport.slot_tail_q[h][s];
      assign count = count_t'(u_inport.count_q[V]);
      assign rd_rel = count_t'(u_inport.rd_ptr_q[V] - vc_base(V));
      assign offset     = (count_t'(REL) >= rd_rel) ? count_t'(REL) - rd_rel
          : count_t'(REL) + count_t'(DEPTH) - rd_rel;
      assign occupied = offset < count;
      assign is_tracked = tracked_q && (chosen_vc == VC_W'(V)) && (offset == ahead_q);

      assign mark_only_tracked[h][s] = !occupied || !stored.payload[MARK_BIT] || is_tracked;
      assign tracked_in_slot[h][s] = !is_tracked || (occupied && stored.payload[MARK_BIT]
          && (stored.head == mark_head_q) && (stored.tail == mark_tail_q));
      assign tracked_whole[h][s] = !is_tracked || (stored == mark_flit_q);
      assign flags_match[h][s] = !occupied || ((stored.head == head) && (stored.tail == tail));
      assign packets_whole[h][s] = !occupied
          || ((offset != '0) || (head == !read_open_q[V]))
          && ((offset + 1'b1 != count) || (tail == !write_open_q[V]))
          && ((offset + 1'b1 == count) || (tail == u_inport.slot_head_q[h][NEXT]));
      assign front_matches[h][s] = !occupied || (offset != '0)
          || ((u_inport.front_head_q[V] == head) && (u_inport.front_tail_q[V] == tail));
    end
  end

  // Note each read while the sender is advertised to, so its credit is due in the next cycle
  logic [NUM_VCS-1:0] read_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) read_due_q <= '0;
    else read_due_q <= u_inport.vc_read & advertise & ~restart;
  end

  // Follow each VC from reset while no flit has arrived on it
  count_t since_reset_q;
  logic [NUM_VCS-1:0] unused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset_q <= '0;
      unused_q <= '1;
    end else begin
      if (since_reset_q != count_t'(DEPTH)) since_reset_q <= since_reset_q + 1'b1;
      unused_q <= unused_q & ~write;
    end
  end

  // Vertical credit return
  // The link lends on across the bond whatever the input returns, so every owed slot must leave
  // at once, and the whole depth in the first DEPTH cycles after reset.
  logic [NUM_VCS-1:0] returns_owed;
  logic [NUM_VCS-1:0] returns_depth;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_return
    count_t owed;

    assign owed = count_t'(u_inport.owed_q[v]);
    assign returns_owed[v] = credit_seen[v] == ((owed != '0) || read[v]);
    assign returns_depth[v] = !unused_q[v] || ((32'(owed) + 32'(since_reset_q) == DEPTH)
        && (sender_q[v] == since_reset_q) && (credit_seen[v] == (since_reset_q < count_t'(DEPTH))));
  end

  // S2 read: the flit that leaves is the one granted, route fields of a head rewritten
  flit_t exit_expected;
  hdr_t  exit_hdr;

  always_comb begin
    exit_expected = mark_flit_q;
    exit_hdr = hdr_t'(mark_flit_q.payload);
    exit_hdr.adm = hdr_t'(flit.payload).adm;
    exit_hdr.pick = hdr_t'(flit.payload).pick;
    if (mark_flit_q.head) exit_expected.payload = exit_hdr;
  end

  // Reads and writes of one half never meet on a slot, and the array clock runs after each read
  logic [HALVES-1:0] slot_apart;
  logic [HALVES-1:0] clock_after_read;

  for (genvar h = 0; h < HALVES; h++) begin : g_array
    assign slot_apart[h] = !(u_inport.link_write[h] && u_inport.rd_en[h]
        && (u_inport.lt_addr[h] == u_inport.rd_addr));
    assign clock_after_read[h] = !u_inport.g_ram[h].rd_en_q || u_inport.g_ram[h].u_cg.en;
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      inport_read_credit : assert (!CREDIT_REG || (read_due_q & ~u_inport.credit_q) == '0);
      inport_slots_conserved : assert (&slots_conserved);
      inport_credits_match_reads : assert (&credits_match_reads);
      inport_stored_match : assert (&stored_match);
      inport_pointers_in_range : assert (&pointers_in_range);
      inport_pointers_apart : assert (&pointers_apart);
      inport_empty_between_packets : assert (&empty_between_packets);
      inport_owed_flag : assert (&owed_flag);
      inport_flags_registered : assert (&flags_registered);
      inport_mark_only_tracked : assert (&mark_only_tracked);
      inport_tracked_in_slot : assert (&tracked_in_slot);
      inport_flags_match : assert (&flags_match);
      inport_packets_whole : assert (&packets_whole);
      inport_front_matches : assert (&front_matches);
      inport_tracked_ahead : assert (!tracked_q || (ahead_q < stored_q[chosen_vc]));
      inport_mark_once : assert (!tracked_q || mark_done_q);

      // Every grant leaves at S2 with its own head flag, the marked flit exactly once in order
      inport_exit : assert (flit_valid == exit_valid_q);
      inport_exit_mark : assert (!flit_valid || (flit.payload[MARK_BIT] == exit_mark_q));
      inport_exit_head : assert (!flit_valid || (flit.head == exit_head_q));
      inport_exit_tracked :
      assert (!flit_valid || !exit_mark_q
          || ((flit.head == mark_head_q) && (flit.tail == mark_tail_q)));
      inport_read_order :
      assert (!grant || (u_inport.req_head_o[grant_vc] == !read_open_q[grant_vc]));

      if (CHECK_RETURN && !CREDIT_REG) begin
        inport_return_owed : assert (&returns_owed);
        inport_return_depth : assert (&returns_depth);
      end

      if (CHECK_READ) begin
        inport_tracked_whole : assert (&tracked_whole);
        inport_exit_tail : assert (!flit_valid || (flit.tail == exit_tail_q));
        inport_exit_flit : assert (!flit_valid || !exit_mark_q || (flit == exit_expected));
        inport_slot_apart : assert (&slot_apart);
        inport_clock_after_read : assert (&clock_after_read);
      end

      inport_cover_exit_behind : cover (flit_valid && exit_mark_q && (ahead_at_mark_q >= 2));
      inport_cover_full : cover (u_inport.count_q[chosen_vc] == CREDIT_W'(DEPTH));
      inport_cover_restart :
      cover ((!CREDIT_REG || restart[chosen_vc]) && mark_done_q && !tracked_q);
    end
  end

endmodule
