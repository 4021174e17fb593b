// Input port checks

module bn_inport_chk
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
    input logic                                 clk,
    input logic                                 rst_n,
    input logic  [NUM_VCS-1:0]                  vc_write,
    input logic  [NUM_VCS-1:0]                  vc_read,
    input logic  [NUM_VCS-1:0][   CREDIT_W-1:0] count_q,
    input logic  [NUM_VCS-1:0]                  held_q,
    input logic  [NUM_VCS-1:0][   CREDIT_W-1:0] owed_q,
    input logic  [NUM_VCS-1:0]                  owed_nz_q,
    input logic  [NUM_VCS-1:0]                  credit_q,
    input logic  [NUM_VCS-1:0]                  credit_o,
    input logic  [NUM_VCS-1:0]                  advertise_i,
    input logic  [NUM_VCS-1:0]                  restart_i,
    input logic  [NUM_VCS-1:0]                  front_head_q,
    input logic  [NUM_VCS-1:0]                  front_tail_q,
    input logic  [ HALVES-1:0][ARRAY_DEPTH-1:0] slot_head_q,
    input logic  [ HALVES-1:0][ARRAY_DEPTH-1:0] slot_tail_q,
    input logic  [NUM_VCS-1:0][     ADDR_W-1:0] wr_ptr_q,
    input logic  [NUM_VCS-1:0][     ADDR_W-1:0] rd_ptr_q,
    input logic  [NUM_VCS-1:0]                  req_valid_o,
    input logic  [NUM_VCS-1:0]                  req_head_o,
    input logic  [NUM_VCS-1:0]                  req_tail_o,
    input logic                                 grant_i,
    input logic  [   VC_W-1:0]                  grant_vc_i,
    input logic  [ HALVES-1:0]                  link_valid_i,
    input logic  [ HALVES-1:0][       VC_W-1:0] link_vc_i,
    input flit_t [ HALVES-1:0]                  link_flit_i
);

  // Mark the cycles after the first one out of reset
  logic settled_q;

  always_ff @(posedge clk) begin
    settled_q <= rst_n;
  end

  // Only the vertical form reads its credit output
  logic unused_credit;
  assign unused_credit = CREDIT_REG && ^{credit_o, settled_q};

  // Read-side and write-side packet state per VC
  logic [NUM_VCS-1:0] read_open_q;
  logic [NUM_VCS-1:0] write_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_q  <= '0;
      write_open_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (vc_read[v]) begin
          read_open_q[v] <= !req_tail_o[v];
        end
      end
      for (int h = 0; h < HALVES; h++) begin
        if (link_valid_i[h]) begin
          write_open_q[link_vc_i[h]] <= !link_flit_i[h].tail;
        end
      end
    end
  end

  // Grant only to a VC with a flit
  a_grant_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(grant_i))
  else $error("bn_inport_chk %m: unknown grant");

  a_grant_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) grant_i |-> req_valid_o[grant_vc_i])
  else $error("bn_inport_chk %m: grant to empty VC %0d", grant_vc_i);

  // Each half of the Local port carries only its own class
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    if (SPLIT) begin : g_split
      a_half_class :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_valid_i[h] |-> (link_vc_i[h][VC_W-1] == 1'(h)))
      else $error("bn_inport_chk %m: half %0d got VC %0d", h, link_vc_i[h]);
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    // Never overflow or underflow
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        vc_write[v] |-> ((32'(count_q[v]) + 32'(owed_q[v])) < DEPTH))
    else
      $error("bn_inport_chk %m: VC %0d written with %0d held, %0d owed", v, count_q[v], owed_q[v]);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) vc_read[v] |-> (count_q[v] != '0))
    else $error("bn_inport_chk %m: VC %0d read while empty", v);

    a_count_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(count_q[v]) + 32'(owed_q[v])) <= DEPTH)
    else $error("bn_inport_chk %m: VC %0d count %0d owed %0d", v, count_q[v], owed_q[v]);

    // Pointers agree with the count
    a_pointer_distance :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((32'(wr_ptr_q[v]) + DEPTH - 32'(rd_ptr_q[v])) % DEPTH) == (32'(count_q[v]) % DEPTH))
    else
      $error(
          "bn_inport_chk %m: VC %0d pointers %0d/%0d disagree with count %0d",
          v,
          wr_ptr_q[v],
          rd_ptr_q[v],
          count_q[v]
      );

    // Keep both pointers inside the VC's own slots
    // The offsets are unsigned, so a pointer below the VC's base also lands past its depth.
    localparam int unsigned BASE = (v % HALF_VCS) * DEPTH;

    a_pointer_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((32'(wr_ptr_q[v]) - BASE) < DEPTH) && ((32'(rd_ptr_q[v]) - BASE) < DEPTH))
    else $error("bn_inport_chk %m: VC %0d pointer outside its slots", v);

    // Count every slot once: occupied, owed or on its way back
    a_slot_total :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(count_q[v]) + 32'(owed_q[v]) + (CREDIT_REG ? 32'(credit_q[v]) : 0)) <= DEPTH)
    else $error("bn_inport_chk %m: VC %0d holds more slots than its depth", v);

    // The vertical form's credit output flags owed slots from the second cycle after reset
    if (!CREDIT_REG) begin : g_owed_flag
      a_owed_flag :
      assert property (@(posedge clk) disable iff (!rst_n)
          settled_q |-> (credit_o[v] == (owed_q[v] != '0)))
      else $error("bn_inport_chk %m: VC %0d owed flag disagrees with %0d owed", v, owed_q[v]);
    end

    // Keep the registered flags equal to the counts they stand for
    a_held_flag :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[v] == (count_q[v] != '0))
    else $error("bn_inport_chk %m: VC %0d held flag disagrees with count %0d", v, count_q[v]);

    a_owed_nz_flag :
    assert property (@(posedge clk) disable iff (!rst_n) owed_nz_q[v] == (owed_q[v] != '0))
    else $error("bn_inport_chk %m: VC %0d owed flag disagrees with %0d owed", v, owed_q[v]);

    // An empty VC lies between packets on both sides
    a_empty_between_packets :
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[v] == '0) |-> (read_open_q[v] == write_open_q[v]))
    else $error("bn_inport_chk %m: VC %0d empty inside a packet", v);

    // Flits leave packet by packet
    a_read_head_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        vc_read[v] |-> (req_head_o[v] == !read_open_q[v]))
    else $error("bn_inport_chk %m: VC %0d read breaks packet order", v);
  end

  // Stored flags form whole packets and the front registers copy the oldest slot
  for (genvar h = 0; h < HALVES; h++) begin : g_slot_half
    for (genvar s = 0; s < ARRAY_DEPTH; s++) begin : g_slot
      localparam int unsigned V = h * HALF_VCS + s / DEPTH;
      localparam int unsigned REL = s % DEPTH;
      localparam int unsigned NEXT = (s / DEPTH) * DEPTH + (REL + 1) % DEPTH;

      int unsigned rd_rel;
      int unsigned offset;
      logic        occupied;

      assign rd_rel   = 32'(rd_ptr_q[V]) - (s / DEPTH) * DEPTH;
      assign offset   = (REL >= rd_rel) ? REL - rd_rel : REL + DEPTH - rd_rel;
      assign occupied = offset < 32'(count_q[V]);

      a_oldest_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          (occupied && (offset == 0)) |-> (slot_head_q[h][s] == !read_open_q[V]))
      else $error("bn_inport_chk %m: VC %0d oldest slot %0d breaks its packet", V, s);

      a_front_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          (occupied && (offset == 0)) |->
          ((front_head_q[V] == slot_head_q[h][s]) && (front_tail_q[V] == slot_tail_q[h][s])))
      else $error("bn_inport_chk %m: VC %0d front flags differ from slot %0d", V, s);

      a_newest_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          (occupied && (offset + 1 == 32'(count_q[V]))) |->
          (slot_tail_q[h][s] == !write_open_q[V]))
      else $error("bn_inport_chk %m: VC %0d newest slot %0d breaks its packet", V, s);

      a_slot_chain :
      assert property (@(posedge clk) disable iff (!rst_n)
          (occupied && (offset + 1 != 32'(count_q[V]))) |->
          (slot_tail_q[h][s] == slot_head_q[h][NEXT]))
      else $error("bn_inport_chk %m: VC %0d slots %0d and %0d break a packet", V, s, NEXT);
    end
  end

  // Return a read's credit in the next cycle while the sender is advertised to
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_read_credit
    a_read_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        CREDIT_REG && vc_read[v] && advertise_i[v] && !restart_i[v] |=> credit_q[v]);
  end

endmodule

bind bn_inport bn_inport_chk #(
    .DEPTH     (DEPTH),
    .SPLIT     (SPLIT),
    .CREDIT_REG(CREDIT_REG)
) u_bn_inport_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .vc_write    (vc_write),
    .vc_read     (vc_read),
    .count_q     (count_q),
    .held_q      (held_q),
    .owed_q      (owed_q),
    .owed_nz_q   (owed_nz_q),
    .credit_q    (credit_q),
    .credit_o    (credit_o),
    .advertise_i (advertise_i),
    .restart_i   (restart_i),
    .front_head_q(front_head_q),
    .front_tail_q(front_tail_q),
    .slot_head_q (slot_head_q),
    .slot_tail_q (slot_tail_q),
    .wr_ptr_q    (wr_ptr_q),
    .rd_ptr_q    (rd_ptr_q),
    .req_valid_o (req_valid_o),
    .req_head_o  (req_head_o),
    .req_tail_o  (req_tail_o),
    .grant_i     (grant_i),
    .grant_vc_i  (grant_vc_i),
    .link_valid_i(link_write),
    .link_vc_i   (link_vc_i),
    .link_flit_i (link_flit_i)
);
