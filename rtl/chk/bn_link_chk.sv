// Link protocol checks

module bn_link_chk
  import bn_pkg::*;
#(
    // Receiver slots per VC
    parameter int unsigned               DEPTH         = DEPTH_HORIZ,
    // VCs that may carry flits or credits on this link
    parameter logic        [NUM_VCS-1:0] VC_USED       = '1,
    // Check conservation against the occupancy input
    parameter bit                        HAS_OCCUPANCY = 1'b0
) (
    input logic                              clk,
    input logic                              rst_n,
    // Sender side of the link
    input logic                              valid,
    input logic  [   VC_W-1:0]               vc,
    input flit_t                             flit,
    // Receiver side of the link
    input logic  [NUM_VCS-1:0]               credit,
    // Receiver slots holding a flit or a credit not yet returned, per VC
    input logic  [NUM_VCS-1:0][CREDIT_W-1:0] occupancy
);

  // Sender credits as seen on the wires
  logic [NUM_VCS-1:0][CREDIT_W:0] held_q;
  logic [NUM_VCS-1:0]             open_q;
  logic [NUM_VCS-1:0]             sent;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      sent[v] = valid && (vc == VC_W'(v));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      open_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        held_q[v] <= held_q[v] + (CREDIT_W + 1)'(credit[v]) - (CREDIT_W + 1)'(sent[v]);
        if (sent[v]) begin
          open_q[v] <= !flit.tail;
        end
      end
    end
  end

  // Control known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, credit}))
  else $error("bn_link_chk %m: unknown valid or credit");

  a_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(
      {vc, flit.head, flit.tail, flit.poison}
  ))
  else $error("bn_link_chk %m: unknown flit control");

  // Poison only closes a packet
  a_poison_tail :
  assert property (@(posedge clk) disable iff (!rst_n) (valid && flit.poison) |-> flit.tail)
  else $error("bn_link_chk %m: poisoned flit is not a tail");

  a_vc_used :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> VC_USED[vc])
  else $error("bn_link_chk %m: flit on unused VC %0d", vc);

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    // A credit that arrives in the send cycle is accepted, so same-cycle use is not flagged.
    a_credit_before_send :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent[v] |-> ((held_q[v] != '0) || credit[v]))
    else $error("bn_link_chk %m: flit on VC %0d without a credit", v);

    a_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[v] <= (CREDIT_W + 1)'(DEPTH))
    else $error("bn_link_chk %m: VC %0d sender holds %0d credits", v, held_q[v]);

    if (!VC_USED[v]) begin : g_unused
      a_no_credit_unused_vc :
      assert property (@(posedge clk) disable iff (!rst_n) !credit[v])
      else $error("bn_link_chk %m: credit on unused VC %0d", v);
    end

    // Credits held, on the wire, and not yet freed by the receiver
    if (HAS_OCCUPANCY) begin : g_occupancy
      a_conserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          (32'(held_q[v]) + 32'(occupancy[v]) + 32'(credit[v])) <= DEPTH)
      else
        $error(
            "bn_link_chk %m: VC %0d credits %0d + occupancy %0d + returning %0d exceed %0d",
            v,
            held_q[v],
            occupancy[v],
            credit[v],
            DEPTH
        );
    end

    // Packets contiguous per VC
    a_no_head_inside :
    assert property (@(posedge clk) disable iff (!rst_n) (sent[v] && flit.head) |-> !open_q[v])
    else $error("bn_link_chk %m: head on VC %0d inside an open packet", v);

    a_no_orphan_body :
    assert property (@(posedge clk) disable iff (!rst_n) (sent[v] && !flit.head) |-> open_q[v])
    else $error("bn_link_chk %m: body flit on VC %0d without an open packet", v);
  end

  // Occupancy is optional
  logic unused;
  assign unused = ^{occupancy, flit.side, flit.payload};

endmodule
