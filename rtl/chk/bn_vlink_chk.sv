// Vertical link checks

module bn_vlink_chk
  import bn_pkg::*;
  import bn_chk_pkg::*;
#(
    parameter int unsigned SLOT_W = $clog2(VLINK_FIFO_DEPTH)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        rst_link_n,
    input logic                                        link_up,
    input logic                                        clear,
    input logic                                        alive,
    input logic                                        entry_write,
    input logic        [VLINK_PTR_W-1:0]               wptr,
    input logic        [VLINK_PTR_W-1:0]               wptr_gray,
    input logic        [VLINK_PTR_W-1:0]               rptr_sync,
    input logic                                        entry_read,
    input logic        [VLINK_PTR_W-1:0]               rptr,
    input logic        [VLINK_PTR_W-1:0]               rptr_gray,
    input logic        [VLINK_PTR_W-1:0]               wptr_sync,
    input logic        [    NUM_VCS-1:0][CREDIT_W-1:0] credit_gray,
    input logic        [   CREDIT_W-1:0]               held         [NUM_VCS],
    input logic        [   CREDIT_W-1:0]               own          [NUM_VCS],
    input logic        [    NUM_VCS-1:0]               rx_open,
    input logic        [    NUM_VCS-1:0]               rx_cut,
    input logic        [    NUM_VCS-1:0]               rx_lend,
    input logic        [    NUM_VCS-1:0]               rx_due,
    input logic                                        hold_lend,
    input logic                                        tx_valid,
    input logic                                        tx_keep,
    input logic                                        tx_store,
    input logic        [     SLOT_W-1:0]               tx_store_slot,
    input logic        [       VC_W-1:0]               tx_vc,
    input logic                                        rx_valid,
    input logic                                        rx_bond,
    input logic        [       VC_W-1:0]               rx_vc,
    input logic                                        rx_head,
    input logic                                        rx_tail,
    input logic                                        rx_poison,
    input logic                                        far_sleep,
    input logic                                        hold,
    input logic signed [            5:0]               owe          [NUM_VCS],
    input logic        [    NUM_VCS-1:0]               owe_positive,
    input logic        [    NUM_VCS-1:0]               owe_zero,
    input logic        [            1:0]               link_state,
    input logic                                        link_en,
    input logic        [    NUM_VCS-1:0]               tx_credit,
    input logic                                        session_up,
    input logic                                        router_live,
    input logic                                        far_edge,
    input logic        [    NUM_VCS-1:0]               refund_nz,
    input logic                                        offer_live,
    input logic                                        offer_edge
);

  // Occupancy as each end sees it
  vlink_ptr_t tx_fill;
  vlink_ptr_t rx_fill;

  assign tx_fill = wptr - gray_to_bin(rptr_sync);
  assign rx_fill = gray_to_bin(wptr_sync) - rptr;

  // Sender FIFO
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_up |-> tx_fill <= vlink_ptr_t'(VLINK_FIFO_DEPTH))
  else $error("bn_vlink: crossing FIFO holds %0d entries", tx_fill);

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_up && entry_write |-> tx_fill < vlink_ptr_t'(VLINK_FIFO_DEPTH))
  else $error("bn_vlink: write into a full crossing FIFO");

  a_write_up :
  assert property (@(posedge clk) disable iff (!rst_n) entry_write |-> link_up)
  else $error("bn_vlink: FIFO written while the link is down");

  // Receiver reads only written entries
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_read |-> (rx_fill != '0) && (rx_fill <= vlink_ptr_t'(VLINK_FIFO_DEPTH)))
  else $error("bn_vlink: read of an unwritten entry (fill %0d)", rx_fill);

  a_read_up :
  assert property (@(posedge clk) disable iff (!rst_n) entry_read |-> link_up)
  else $error("bn_vlink: FIFO read while the link is down");

  // Gray codes step one bit at a time, or restart at zero
  a_wptr_gray :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(
      wptr_gray ^ $past(wptr_gray)
  ) <= 1) || (wptr_gray == '0))
  else $error("bn_vlink: write pointer changed %h to %h", $past(wptr_gray), wptr_gray);

  a_rptr_gray :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(
      rptr_gray ^ $past(rptr_gray)
  ) <= 1) || (rptr_gray == '0))
  else $error("bn_vlink: read pointer changed %h to %h", $past(rptr_gray), rptr_gray);

  a_gray_binary :
  assert property (@(posedge clk) disable iff (!rst_n) (gray_to_bin(
      wptr_gray
  ) == wptr) && (gray_to_bin(
      rptr_gray
  ) == rptr))
  else $error("bn_vlink: gray and binary pointers disagree");

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    a_credit_gray :
    assert property (@(posedge clk) disable iff (!rst_n) ($countones(
        credit_gray[v] ^ $past(credit_gray[v])
    ) <= 1) || (credit_gray[v] == '0))
    else
      $error(
          "bn_vlink: credit count %0d changed %h to %h", v, $past(credit_gray[v]), credit_gray[v]
      );

    // Counters stay within the input depth
    a_held_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held[v] <= CREDIT_W'(DEPTH_VERT))
    else $error("bn_vlink: router holds %0d credits on VC %0d", held[v], v);

    a_own_bound :
    assert property (@(posedge clk) disable iff (!rst_n) own[v] <= CREDIT_W'(DEPTH_VERT))
    else $error("bn_vlink: %0d free input slots on VC %0d", own[v], v);

    // The flopped sign of the owe count follows the count
    a_owe_sign :
    assert property (@(posedge clk) disable iff (!rst_n)
        owe_positive[v] == (owe[v] > 0) && owe_zero[v] == (owe[v] == 0))
    else $error("bn_vlink: owe count %0d on VC %0d and its sign flags disagree", owe[v], v);
  end

  a_link_state :
  assert property (@(posedge clk) disable iff (!rst_n) link_state != 2'd3)
  else $error("bn_vlink: link state machine in an unused state");

  // The router sends only with a credit, and the link writes the router input only into a
  // slot the input has credited
  a_router_credit :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> held[tx_vc] != '0)
  else $error("bn_vlink: router sent on VC %0d without a credit", tx_vc);

  // A flit that claimed a FIFO slot reaches the output register in the next cycle
  a_claim_flit :
  assert property (@(posedge clk) disable iff (!rst_n) tx_keep |-> tx_valid)
  else $error("bn_vlink: FIFO slot claimed for a flit that did not arrive");

  // A claimed slot is written in the next cycle, into the slot just below the write pointer
  // The occupancy counts the slot from its claim, so this ties the count to the stored entries.
  a_claim_stored :
  assert property (@(posedge clk) disable iff (!rst_n) tx_keep |-> tx_store)
  else $error("bn_vlink: flit kept without a claimed FIFO slot");

  a_claim_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_store |-> tx_store_slot == SLOT_W'(wptr - 1'b1))
  else
    $error(
        "bn_vlink: claimed slot %0d is not the one below write pointer %0d", tx_store_slot, wptr
    );

  a_input_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> own[rx_vc] != '0)
  else $error("bn_vlink: router input written on VC %0d without a slot", rx_vc);

  // Packets stay contiguous per VC into the router
  a_head_closed :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_head |-> !rx_open[rx_vc])
  else $error("bn_vlink: head on VC %0d inside an open packet", rx_vc);

  a_body_open :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_head |-> rx_open[rx_vc])
  else $error("bn_vlink: body flit on VC %0d outside a packet", rx_vc);

  a_poison_tail :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_poison |-> rx_tail && !rx_head)
  else $error("bn_vlink: poisoned flit that is not a tail");

  // A poisoned tail made here closes only a packet cut by a session end, and a cut VC lends
  // nothing. Poisoned tails from the bond were made by an earlier hop and pass as plain tails.
  a_poison_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_bond && rx_poison |-> rx_cut[rx_vc])
  else $error("bn_vlink: poisoned tail on VC %0d that was not cut", rx_vc);

  a_lend_cut :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_lend & rx_cut) == '0)
  else $error("bn_vlink: credit lent on a VC still waiting for its poisoned tail");

  // Cover the unusual cases
  c_poison_up :
  cover property (@(posedge clk) disable iff (!rst_n) link_up && rx_valid && rx_poison);

  c_poison_down :
  cover property (@(posedge clk) disable iff (!rst_n) !link_up && rx_valid && rx_poison);

  c_poison_bond :
  cover property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_bond && rx_poison);

  c_hold_lend :
  cover property (@(posedge clk) disable iff (!rst_n) hold_lend);

  c_fifo_deep :
  cover property (@(posedge clk) disable iff (!rst_n) link_up && tx_fill >= vlink_ptr_t'(5));

  // Alive and the session fall at the edge after the link reset, and the session counters clear
  // only while alive is low
  a_alive_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_link_n |=> !alive && !link_up)
  else $error("bn_vlink: alive or the session up in a cycle after the link reset");

  a_clear_down :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !alive && !link_up)
  else $error("bn_vlink: session cleared while alive");

  // Hold answers the far sleep, and nothing crosses toward a far router that it holds
  a_hold_rises_on_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) !hold ##1 hold |-> $past(far_sleep))
  else $error("bn_vlink: hold raised without a far sleep");

  a_hold_falls_on_wake :
  assert property (@(posedge clk) disable iff (!rst_n) hold ##1 !hold |-> !$past(far_sleep))
  else $error("bn_vlink: hold lowered while the far router still asks to sleep");

  a_nothing_while_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !entry_write)
  else $error("bn_vlink: flit or cost entry written toward a far router that is held");

  a_no_lend_to_sleeper :
  assert property (@(posedge clk) disable iff (!rst_n) far_sleep |-> (rx_lend & ~rx_due) == '0)
  else $error("bn_vlink: slot lent to a far router that asks to sleep and sent nothing for it");

  // The data path clock runs for every transfer toward the router
  a_clocked_toward_router :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid || (tx_credit != '0) |-> link_en)
  else $error("bn_vlink: flit or credit passed to the router with the data path clock stopped");

  // The copies of the session flag and the credit terms equal what they stand for
  a_offer_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      (session_up == link_up) && (offer_edge == (!link_up && far_edge))
      && (({NUM_VCS{offer_live}} & refund_nz) == ({NUM_VCS{router_live}} & refund_nz)))
  else $error("bn_vlink: a copy of the session flag or a credit term differs from its source");

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold);

endmodule

bind bn_vlink bn_vlink_chk u_bn_vlink_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rst_link_n   (rst_link_n),
    .link_up      (link_up),
    .clear        (clear),
    .alive        (alive),
    .entry_write  (u_tx.entry_claim),
    .wptr         (u_tx.wptr),
    .wptr_gray    (u_tx.wptr_gray),
    .rptr_sync    (u_tx.rptr_sync),
    .entry_read   (u_rx.entry_read),
    .rptr         (u_rx.rptr),
    .rptr_gray    (u_rx.rptr_gray),
    .wptr_sync    (u_rx.wptr_sync),
    .credit_gray  (bwd_o.credit_gray),
    .held         (u_tx.held),
    .own          (u_rx.own),
    .rx_open      (u_rx.open_packet),
    .rx_cut       (u_rx.cut),
    .rx_lend      (u_rx.lend),
    .rx_due       (u_rx.due_nz),
    .hold_lend    (u_rx.hold_lend),
    .tx_valid     (from_router.valid),
    .tx_vc        (from_router.vc),
    .tx_keep      (u_tx.keep_q),
    .tx_store     (u_tx.store_q),
    .tx_store_slot(u_tx.store_slot_q),
    .rx_valid     (to_router.valid),
    .rx_bond      (u_rx.bond_flit),
    .rx_vc        (to_router.vc),
    .rx_head      (to_router.flit.head),
    .rx_tail      (to_router.flit.tail),
    .rx_poison    (to_router.flit.poison),
    .far_sleep    (far_sleep),
    .hold         (hold_q),
    .owe          (u_tx.owe),
    .owe_positive (u_tx.owe_positive),
    .owe_zero     (u_tx.owe_zero),
    .link_state   (u_ctrl.state),
    .link_en      (link_en),
    .tx_credit    (from_router.credit),
    .session_up   (session_up),
    .router_live  (router_live),
    .far_edge     (far_edge),
    .refund_nz    (u_tx.refund_nz),
    .offer_live   (offer_live),
    .offer_edge   (offer_edge)
);
