// Initiator NI checks

module bn_ni_init_chk
  import bn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input node_t node_i,
    input route_mode_e mode_i,
    input logic recover_i,
    input logic inject_hold,
    input logic held_o,
    input logic idle_o,

    // AXI subordinate port
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  wlast,
    input logic                  w_burst_end,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,

    // Injection link
    input logic                tx_valid,
    input logic  [   VC_W-1:0] tx_vc,
    input flit_t               tx_flit,
    input logic  [NUM_VCS-1:0] tx_credit,

    // Ejection link
    input logic               rx_valid,
    input logic [   VC_W-1:0] rx_vc,
    input logic [NUM_VCS-1:0] rx_credit,
    input logic               tx_ready,
    input logic               rx_alive,

    // Slot tables
    input logic [ READ_SLOTS-1:0] read_busy,
    input logic [WRITE_SLOTS-1:0] write_busy,
    input logic [      TAG_W-1:0] read_alloc_slot,
    input logic [      TAG_W-1:0] write_alloc_slot,
    input logic                   read_release,
    input logic [      TAG_W-1:0] read_release_slot,
    input logic [   AXI_ID_W-1:0] read_release_id,
    input logic                   write_release,
    input logic [      TAG_W-1:0] write_release_slot,
    input logic [   AXI_ID_W-1:0] write_release_id
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  // Handshake events
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire = arvalid && arready;
  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign r_fire  = rvalid && rready;
  assign b_fire  = bvalid && bready;

  // No ready while in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(arready || awready || wready))
  else $error("bn_ni_init: AXI ready asserted in reset");

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(rvalid || bvalid))
  else $error("bn_ni_init: response valid in reset");

  // Responses hold until accepted
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("bn_ni_init: R changed before RREADY");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("bn_ni_init: B changed before BREADY");

  // Reference bookkeeping for order, slots and W
  int read_order[IDS][$];
  int read_len[IDS][$];
  int read_beat[IDS];
  int write_order[IDS][$];
  int writes_unanswered[IDS];
  int aw_waiting;
  int read_slots_used;
  int write_slots_used;
  logic read_release_oldest;
  logic write_release_oldest;
  logic r_burst_known;
  logic r_last_right;
  logic b_burst_known;

  always_comb begin
    read_release_oldest = 1'b1;
    write_release_oldest = 1'b1;
    r_burst_known = 1'b1;
    r_last_right = 1'b1;
    b_burst_known = 1'b1;
    if (read_release) begin
      read_release_oldest = (read_order[read_release_id].size() != 0) &&
          (read_order[read_release_id][0] == int'(read_release_slot));
    end
    if (write_release) begin
      write_release_oldest = (write_order[write_release_id].size() != 0) &&
          (write_order[write_release_id][0] == int'(write_release_slot));
    end
    if (r_fire) begin
      r_burst_known = read_len[rid].size() != 0;
      if (r_burst_known) begin
        r_last_right = rlast == (read_beat[rid] == read_len[rid][0]);
      end
    end
    if (b_fire) begin
      b_burst_known = writes_unanswered[bid] != 0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        read_order[i].delete();
        read_len[i].delete();
        write_order[i].delete();
        read_beat[i] <= 0;
        writes_unanswered[i] <= 0;
      end
      aw_waiting <= 0;
      read_slots_used <= 0;
      write_slots_used <= 0;
    end else begin
      if (ar_fire) begin
        read_order[arid].push_back(int'(read_alloc_slot));
        read_len[arid].push_back(int'(arlen));
      end
      if (aw_fire) begin
        write_order[awid].push_back(int'(write_alloc_slot));
      end
      for (int i = 0; i < IDS; i++) begin
        writes_unanswered[i] <= writes_unanswered[i] + int'(aw_fire && (int'(awid) == i)) -
            int'(b_fire && (int'(bid) == i));
      end
      if (read_release && read_order[read_release_id].size() != 0) begin
        void'(read_order[read_release_id].pop_front());
      end
      if (write_release && write_order[write_release_id].size() != 0) begin
        void'(write_order[write_release_id].pop_front());
      end
      if (r_fire && read_len[rid].size() != 0) begin
        if (rlast) begin
          void'(read_len[rid].pop_front());
          read_beat[rid] <= 0;
        end else begin
          read_beat[rid] <= read_beat[rid] + 1;
        end
      end
      aw_waiting <= aw_waiting + int'(aw_fire) - int'(w_fire && wlast);
      read_slots_used <= read_slots_used + int'(ar_fire) - int'(r_fire && rlast);
      write_slots_used <= write_slots_used + int'(aw_fire) - int'(b_fire);
    end
  end

  // Per-ID order: a slot is released only as the oldest of its ID
  a_read_release_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) read_release_oldest)
  else
    $error(
        "bn_ni_init: read slot %0d of ID %0d released out of order",
        read_release_slot,
        read_release_id
    );

  a_write_release_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) write_release_oldest)
  else
    $error(
        "bn_ni_init: write slot %0d of ID %0d released out of order",
        write_release_slot,
        write_release_id
    );

  a_r_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) r_burst_known)
  else $error("bn_ni_init: R beat for ID %0d with no read outstanding", rid);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_last_right)
  else $error("bn_ni_init: RLAST of ID %0d on the wrong beat", rid);

  a_b_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) b_burst_known)
  else $error("bn_ni_init: B for ID %0d with no write outstanding", bid);

  // W only after its AW
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> (aw_waiting > 0))
  else $error("bn_ni_init: W beat accepted before its AW");

  // WLAST where AWLEN puts it; the NI counts beats and does not rely on WLAST
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> (wlast == w_burst_end))
  else $error("bn_ni_init: WLAST disagrees with AWLEN");

  // Slot accounting
  a_read_slots :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(read_busy) == read_slots_used)
  else
    $error("bn_ni_init: %0d read slots busy, %0d expected", $countones(read_busy), read_slots_used);

  a_write_slots :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(write_busy) == write_slots_used)
  else
    $error(
        "bn_ni_init: %0d write slots busy, %0d expected", $countones(write_busy), write_slots_used
    );

  a_read_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_busy[read_alloc_slot])
  else $error("bn_ni_init: AR accepted into busy slot %0d", read_alloc_slot);

  a_write_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !write_busy[write_alloc_slot])
  else $error("bn_ni_init: AW accepted into busy slot %0d", write_alloc_slot);

  // Injection credits, starting from zero
  int tx_credits[2];
  logic tx_credit_ok;
  logic tx_credit_bound;

  always_comb begin
    tx_credit_ok = 1'b1;
    tx_credit_bound = 1'b1;
    for (int v = 0; v < 2; v++) begin
      if (tx_valid && (int'(tx_vc) == v) && (tx_credits[v] == 0)) begin
        tx_credit_ok = 1'b0;
      end
      if (tx_credits[v] > int'(DEPTH_LOCAL)) begin
        tx_credit_bound = 1'b0;
      end
    end
  end

  // A router that goes down takes its credits back
  always_ff @(posedge clk) begin
    if (!rst_n || !tx_ready) begin
      tx_credits <= '{0, 0};
    end else begin
      for (int v = 0; v < 2; v++) begin
        tx_credits[v] <= tx_credits[v] + int'(tx_credit[v]) - int'(tx_valid && (int'(tx_vc) == v));
      end
    end
  end

  a_tx_credit :
  assert property (@(posedge clk) disable iff (!rst_n) tx_credit_ok)
  else $error("bn_ni_init: flit on VC %0d without a credit", tx_vc);

  a_tx_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tx_credit_bound)
  else $error("bn_ni_init: router returned more than DEPTH_LOCAL credits");

  a_tx_request_vc :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> (tx_vc[1] == CLASS_REQ))
  else $error("bn_ni_init: flit injected on response VC %0d", tx_vc);

  // Packet framing on the injection link
  hdr_t tx_hdr;
  logic write_open_q;
  logic write_open;

  assign tx_hdr = hdr_t'(tx_flit.payload);

  always_comb begin
    write_open = write_open_q;
    if (tx_valid && (tx_vc == VC_REQ0)) begin
      write_open = !tx_flit.tail;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open_q <= 1'b0;
    end else begin
      write_open_q <= write_open;
    end
  end

  a_read_one_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (tx_vc == VC_REQ1) |-> tx_flit.head && tx_flit.tail &&
      (tx_hdr.ptype == PKT_RD_REQ) && !tx_hdr.ordered)
  else $error("bn_ni_init: malformed read request");

  a_write_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (tx_vc == VC_REQ0) && tx_flit.head |-> !write_open_q && !tx_flit.tail &&
      (tx_hdr.ptype == PKT_WR_REQ) && tx_hdr.ordered && (tx_hdr.len < AXI_LEN_W'(MAX_BEATS)))
  else $error("bn_ni_init: malformed write head");

  a_write_body :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (tx_vc == VC_REQ0) && !tx_flit.head |-> write_open_q)
  else $error("bn_ni_init: write data outside a packet");

  a_no_poison_out :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> !tx_flit.poison)
  else $error("bn_ni_init: poisoned flit injected");

  a_admissible :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_flit.head |-> tx_hdr.adm[tx_hdr.pick])
  else $error("bn_ni_init: fixed pick outside the admissible set");

  // Compare the stored first hop with the route in the current mode
  port_mask_t first_adm;
  port_e first_pick;

  bn_route u_first_route (
      .node   (node_i),
      .dst    (tx_hdr.dst),
      .in_port(PORT_LOCAL),
      .mode   (mode_i),
      .adm    (first_adm),
      .pick   (first_pick)
  );

  a_first_hop :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_flit.head |-> tx_hdr.adm == first_adm && tx_hdr.pick == first_pick)
  else $error("bn_ni_init: first hop differs from the route in the current mode");

  // No new packet starts while held
  a_hold_heads :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_flit.head |-> !$past(
      recover_i
  ))
  else $error("bn_ni_init: packet started during recovery");

  a_held_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) held_o |-> !write_open && !tx_valid)
  else $error("bn_ni_init: held with a flit or an open write packet");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle_o |-> !write_open && !tx_valid)
  else $error("bn_ni_init: idle with a flit or an open write packet");

  // Ejection credits: the router never holds more than the buffer depth
  int rx_credits[2];
  logic rx_credit_bound;
  logic rx_flit_covered;

  always_comb begin
    rx_credit_bound = 1'b1;
    rx_flit_covered = 1'b1;
    for (int v = 0; v < 2; v++) begin
      if (rx_credits[v] > int'(DEPTH_EJECT)) begin
        rx_credit_bound = 1'b0;
      end
      if (rx_valid && (int'(rx_vc) == v + 2) && (rx_credits[v] == 0)) begin
        rx_flit_covered = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_alive) begin
      rx_credits <= '{0, 0};
    end else begin
      for (int v = 0; v < 2; v++) begin
        rx_credits[v] <= rx_credits[v] + int'(rx_credit[v+2]) -
            int'(rx_valid && (int'(rx_vc) == v + 2));
      end
    end
  end

  a_rx_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rx_credit_bound)
  else $error("bn_ni_init: more than DEPTH_EJECT credits returned");

  a_rx_request_credits :
  assert property (@(posedge clk) disable iff (!rst_n) rx_credit[1:0] == '0)
  else $error("bn_ni_init: credit returned on a request VC");

  // Router side: a flit arrives only against a returned credit
  a_rx_flit_covered :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_covered)
  else $error("bn_ni_init: router sent on VC %0d without a credit", rx_vc);

  a_rx_response_vc :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> (rx_vc[1] == CLASS_RSP))
  else $error("bn_ni_init: request flit on the ejection port");

  // Fields not checked here
  logic unused;
  assign unused = ^{rdata, rresp, tx_flit.side, tx_hdr, inject_hold};

endmodule

bind bn_ni_init bn_ni_init_chk u_bn_ni_init_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .node_i            (node_i),
    .mode_i            (cfg_i.route_mode),
    .recover_i         (recover_i),
    .inject_hold       (cfg_i.inject_hold),
    .held_o            (held_o),
    .idle_o            (idle_o),
    .awvalid           (axi.awvalid),
    .awready           (axi.awready),
    .awid              (axi.awid),
    .wvalid            (axi.wvalid),
    .wready            (axi.wready),
    .wlast             (axi.wlast),
    .w_burst_end       (u_wr.w_end),
    .bvalid            (axi.bvalid),
    .bready            (axi.bready),
    .bid               (axi.bid),
    .bresp             (axi.bresp),
    .arvalid           (axi.arvalid),
    .arready           (axi.arready),
    .arid              (axi.arid),
    .arlen             (axi.arlen),
    .rvalid            (axi.rvalid),
    .rready            (axi.rready),
    .rid               (axi.rid),
    .rdata             (axi.rdata),
    .rresp             (axi.rresp),
    .rlast             (axi.rlast),
    .tx_valid          (to_router.valid),
    .tx_vc             (to_router.vc),
    .tx_flit           (to_router.flit),
    .tx_credit         (to_router.credit),
    .rx_valid          (from_router.valid),
    .rx_vc             (from_router.vc),
    .rx_credit         (from_router.credit),
    .tx_ready          (to_router.ready),
    .rx_alive          (from_router.alive),
    .read_busy         (u_rd.busy_q),
    .write_busy        (u_wr.busy_q),
    .read_alloc_slot   (u_rd.alloc_slot),
    .write_alloc_slot  (u_wr.alloc_slot),
    .read_release      (u_rd.pick_fire && u_rd.pick_last),
    .read_release_slot (u_rd.pick_slot),
    .read_release_id   (u_rd.id_q[u_rd.pick_slot]),
    .write_release     (u_wr.pick_fire),
    .write_release_slot(u_wr.pick_slot),
    .write_release_id  (u_wr.id_q[u_wr.pick_slot])
);
