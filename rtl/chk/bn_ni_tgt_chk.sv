// Target NI checks

module bn_ni_tgt_chk
  import bn_pkg::*;
  import bn_ni_tgt_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     run,
    input logic                     idle_o,
    // Slice port
    input logic                     awvalid,
    input logic                     awready,
    input logic    [  AXI_ID_W-1:0] awid,
    input logic    [AXI_ADDR_W-1:0] awaddr,
    input logic    [ AXI_LEN_W-1:0] awlen,
    input logic    [           2:0] awsize,
    input logic    [           1:0] awburst,
    input logic                     awlock,
    input logic    [           3:0] awcache,
    input logic    [           2:0] awprot,
    input logic    [           3:0] awqos,
    input logic                     wvalid,
    input logic                     wready,
    input logic    [AXI_DATA_W-1:0] wdata,
    input logic    [AXI_STRB_W-1:0] wstrb,
    input logic                     wlast,
    input logic                     bvalid,
    input logic                     bready,
    input logic                     arvalid,
    input logic                     arready,
    input logic    [  AXI_ID_W-1:0] arid,
    input logic    [AXI_ADDR_W-1:0] araddr,
    input logic    [ AXI_LEN_W-1:0] arlen,
    input logic    [           2:0] arsize,
    input logic    [           1:0] arburst,
    input logic                     arlock,
    input logic    [           3:0] arcache,
    input logic    [           2:0] arprot,
    input logic    [           3:0] arqos,
    input logic                     rvalid,
    input logic                     rready,
    input logic                     rlast,
    // Links
    input logic                     in_valid,
    input logic    [      VC_W-1:0] in_vc,
    input flit_t                    in_flit,
    input logic    [   NUM_VCS-1:0] in_credit,
    input logic                     in_ready,
    input logic                     out_valid,
    input logic    [      VC_W-1:0] out_vc,
    input flit_t                    out_flit,
    input logic    [   NUM_VCS-1:0] out_credit,
    input logic                     out_alive,
    // Internal state
    input logic                     wr_buf_full,
    input logic                     rd_buf_full,
    input logic                     wr_pop,
    input flit_t                    wr_flit,
    input logic                     rd_pop,
    input rd_req_t                  rd_req,
    input logic                     wctx_push,
    input logic                     wctx_full,
    input logic                     rctx_push,
    input logic                     rctx_full,
    input logic    [  CREDIT_W-1:0] out_credits_0,
    input logic    [  CREDIT_W-1:0] out_credits_1,
    input logic    [           1:0] spend,
    input logic    [           1:0] avail,
    input logic                     wr_in_data,
    input logic                     wr_last_beat,
    input logic                     grant_rd,
    input logic                     grant_wr,
    input logic                     rd_waiting,
    input logic                     wr_waiting
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  hdr_t wr_hdr;

  assign wr_hdr = hdr_t'(wr_flit.payload);

  // Closed ports while starting
  a_closed_at_start :
  assert property (!run |-> !bready && !rready && !in_ready && (in_credit == '0) && !out_valid
      && !out_alive)
  else $error("bn_ni_tgt: port open in the first cycle after reset");

  // Manager outputs hold until accepted
  a_aw_hold :
  assert property (awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen, awsize, awburst, awcache, awprot, awqos}
  ))
  else $error("bn_ni_tgt: AW changed before AWREADY");

  a_w_hold :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $error("bn_ni_tgt: W changed before WREADY");

  a_ar_hold :
  assert property (arvalid && !arready |=> arvalid && $stable(
      {araddr, arlen, arsize, arburst, arcache, arprot, arqos}
  ))
  else $error("bn_ni_tgt: AR changed before ARREADY");

  // One ID, no exclusives
  a_fixed_fields :
  assert property ((awid == '0) && (arid == '0) && !awlock && !arlock)
  else $error("bn_ni_tgt: nonzero ID or lock toward the slice");

  // Burst sizes the staging and the initiator allow
  a_aw_len :
  assert property (awvalid |-> (awlen < AXI_LEN_W'(MAX_BEATS)))
  else $error("bn_ni_tgt: AW burst of %0d beats", awlen + 1);

  a_ar_len :
  assert property (arvalid |-> (arlen < AXI_LEN_W'(MAX_BEATS)))
  else $error("bn_ni_tgt: AR burst of %0d beats", arlen + 1);

  // Request VCs only, never past the buffer depth
  a_in_vc :
  assert property (in_valid |-> vc_class(in_vc) == CLASS_REQ)
  else $error("bn_ni_tgt: flit on response VC %0d from the router", in_vc);

  a_in_no_overflow :
  assert property (in_valid && (in_vc == VC_REQ0) |-> !wr_buf_full)
  else $error("bn_ni_tgt: REQ0 flit without a credit");

  a_in_no_overflow_rd :
  assert property (in_valid && (in_vc == VC_REQ1) |-> !rd_buf_full)
  else $error("bn_ni_tgt: REQ1 flit without a credit");

  // Read requests are single flits
  a_read_single :
  assert property (rd_pop && !rd_req.poison |-> rd_req.head && rd_req.tail
      && (rd_req.ptype == PKT_RD_REQ))
  else $error("bn_ni_tgt: malformed read request flit");

  a_write_head_type :
  assert property (wr_pop && wr_flit.head |-> (wr_hdr.ptype == PKT_WR_REQ) && !wr_flit.tail)
  else $error("bn_ni_tgt: malformed write request head");

  // Data flits of a write end on the burst length unless a poisoned tail cuts them
  a_write_body :
  assert property (wr_pop && wr_in_data && !wr_flit.poison |-> !wr_flit.head
      && (wr_flit.tail == wr_last_beat))
  else
    $error(
        "bn_ni_tgt: write data flit head %0d tail %0d on last beat %0d",
        wr_flit.head,
        wr_flit.tail,
        wr_last_beat
    );

  // Context queues never overflow
  a_ctx_room :
  assert property (!(wctx_push && wctx_full) && !(rctx_push && rctx_full))
  else $error("bn_ni_tgt: context queue overflow");

  // Response VCs only, each flit on a credit
  a_out_vc :
  assert property (out_valid |-> vc_class(out_vc) == CLASS_RSP)
  else $error("bn_ni_tgt: response on request VC %0d", out_vc);

  a_spend_credit :
  assert property ((spend & ~avail) == '0)
  else $error("bn_ni_tgt: flit sent without a credit");

  a_credit_bound :
  assert property ((out_credits_0 <= CREDIT_W'(DEPTH_LOCAL)) && (out_credits_1 <= CREDIT_W'(
      DEPTH_LOCAL)))
  else $error("bn_ni_tgt: more credits than the router's buffer");

  // A new packet takes the VC with more credits
  a_vc_pick :
  assert property ((grant_rd || grant_wr) && (avail == 2'b11) && (out_credits_0 != out_credits_1)
      |-> spend[out_credits_1 > out_credits_0])
  else $error("bn_ni_tgt: packet started on the VC with fewer credits");

  // Read and write responses take turns when both wait
  logic write_owed;
  logic read_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_owed <= 1'b0;
      read_owed  <= 1'b0;
    end else begin
      if (grant_wr) begin
        write_owed <= 1'b0;
      end else if (grant_rd && wr_waiting) begin
        write_owed <= 1'b1;
      end
      if (grant_rd) begin
        read_owed <= 1'b0;
      end else if (grant_wr && rd_waiting) begin
        read_owed <= 1'b1;
      end
    end
  end

  a_turns :
  assert property (!(write_owed && grant_rd && wr_waiting) && !(read_owed && grant_wr && rd_waiting))
  else $error("bn_ni_tgt: one response kind passed the other twice");

  a_out_no_poison :
  assert property (out_valid |-> !out_flit.poison)
  else $error("bn_ni_tgt: poisoned response");

  // Packets stay whole on their VC, and a read burst pauses only for credits
  logic [1:0] packet_open;
  logic [1:0] flit_on;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      flit_on[v] = out_valid && (out_vc[0] == 1'(v));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= '0;
    end else begin
      for (int v = 0; v < 2; v++) begin
        if (flit_on[v]) begin
          packet_open[v] <= !out_flit.tail;
        end
      end
    end
  end

  for (genvar v = 0; v < 2; v++) begin : g_rsp_vc
    a_out_framing :
    assert property (flit_on[v] |-> (out_flit.head == !packet_open[v]))
    else $error("bn_ni_tgt: response flit out of packet order on VC %0d", v + 2);

    a_out_pause :
    assert property (packet_open[v] && !flit_on[v] |-> !$past(avail[v]))
    else $error("bn_ni_tgt: read burst on VC %0d paused with a credit in hand", v + 2);
  end

  // Only a one-flit packet may pass a burst that waits for credits
  a_out_interleave :
  assert property (out_valid && (packet_open != '0) && !packet_open[out_vc[0]] |-> out_flit.head
      && out_flit.tail)
  else $error("bn_ni_tgt: burst interleaved with another burst");

  // Write bursts end on their own length, whichever of AW and W comes first
  logic [AXI_LEN_W-1:0] aw_lens    [$];
  logic [AXI_LEN_W-1:0] w_lens     [$];
  logic [AXI_LEN_W-1:0] w_beat;
  logic                 w_mismatch;

  always_comb begin
    w_mismatch = (aw_lens.size() != 0) && (w_lens.size() != 0) && (aw_lens[0] != w_lens[0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_beat <= '0;
    end else begin
      // Retire the pair compared this cycle before adding new entries
      if ((aw_lens.size() != 0) && (w_lens.size() != 0)) begin
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (awvalid && awready) begin
        aw_lens.push_back(awlen);
      end
      if (wvalid && wready) begin
        if (wlast) begin
          w_lens.push_back(w_beat);
          w_beat <= '0;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
    end
  end

  a_wlast :
  assert property (!w_mismatch)
  else $error("bn_ni_tgt: W burst of %0d beats for AW of %0d", w_lens[0] + 1, aw_lens[0] + 1);

  // The slice ends read bursts on their length
  logic [AXI_LEN_W-1:0] ar_lens       [$];
  logic [AXI_LEN_W-1:0] r_beat;
  logic                 r_expect_last;

  always_comb begin
    r_expect_last = (ar_lens.size() != 0) && (r_beat == ar_lens[0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_lens.delete();
      r_beat <= '0;
    end else begin
      if (arvalid && arready) begin
        ar_lens.push_back(arlen);
      end
      if (rvalid && rready) begin
        if (rlast) begin
          r_beat <= '0;
          if (ar_lens.size() != 0) begin
            void'(ar_lens.pop_front());
          end
        end else begin
          r_beat <= r_beat + 1'b1;
        end
      end
    end
  end

  a_rlast :
  assert property (rvalid && rready |-> rlast == r_expect_last)
  else $error("bn_ni_tgt: slice RLAST %0d on beat %0d", rlast, r_beat);

  // Idle means nothing toward the slice or the router
  a_idle_quiet :
  assert property (idle_o |-> !awvalid && !wvalid && !arvalid && !out_valid)
  else $error("bn_ni_tgt: idle while driving a request or a flit");

  // Latency covers
  c_aw_after_w :
  cover property (wvalid && !awready ##1 awvalid && awready);
  c_ar_stall :
  cover property (arvalid && !arready);
  c_both_vcs :
  cover property (out_valid && (out_vc == VC_RSP0) ##[1:20] out_valid && (out_vc == VC_RSP1));
  c_write_slip :
  cover property (out_valid && out_flit.head && out_flit.tail && (packet_open != '0));
  c_poison :
  cover property (wr_pop && wr_flit.poison);

  // Unused in the checks
  logic unused;
  assign unused = ^{bvalid, wr_hdr, out_credit, in_flit, out_flit, wr_flit, rd_req};

endmodule

bind bn_ni_tgt bn_ni_tgt_chk u_bn_ni_tgt_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .run          (run),
    .idle_o       (idle_o),
    .awvalid      (axi.awvalid),
    .awready      (axi.awready),
    .awid         (axi.awid),
    .awaddr       (axi.awaddr),
    .awlen        (axi.awlen),
    .awsize       (axi.awsize),
    .awburst      (axi.awburst),
    .awlock       (axi.awlock),
    .awcache      (axi.awcache),
    .awprot       (axi.awprot),
    .awqos        (axi.awqos),
    .wvalid       (axi.wvalid),
    .wready       (axi.wready),
    .wdata        (axi.wdata),
    .wstrb        (axi.wstrb),
    .wlast        (axi.wlast),
    .bvalid       (axi.bvalid),
    .bready       (axi.bready),
    .arvalid      (axi.arvalid),
    .arready      (axi.arready),
    .arid         (axi.arid),
    .araddr       (axi.araddr),
    .arlen        (axi.arlen),
    .arsize       (axi.arsize),
    .arburst      (axi.arburst),
    .arlock       (axi.arlock),
    .arcache      (axi.arcache),
    .arprot       (axi.arprot),
    .arqos        (axi.arqos),
    .rvalid       (axi.rvalid),
    .rready       (axi.rready),
    .rlast        (axi.rlast),
    .in_valid     (from_router.valid),
    .in_vc        (from_router.vc),
    .in_flit      (from_router.flit),
    .in_credit    (from_router.credit),
    .in_ready     (from_router.ready),
    .out_valid    (to_router.valid),
    .out_vc       (to_router.vc),
    .out_flit     (to_router.flit),
    .out_credit   (to_router.credit),
    .out_alive    (to_router.alive),
    .wr_buf_full  (u_eject.wr_full),
    .rd_buf_full  (u_eject.rd_full),
    .wr_pop       (wr_pop),
    .wr_flit      (wr_flit),
    .rd_pop       (rd_pop),
    .rd_req       (rd_req),
    .wctx_push    (wctx_push),
    .wctx_full    (wctx_full),
    .rctx_push    (rctx_push),
    .rctx_full    (rctx_full),
    .out_credits_0(u_rsp.credits[0]),
    .out_credits_1(u_rsp.credits[1]),
    .spend        (u_rsp.spend),
    .avail        (u_rsp.avail),
    .wr_in_data   (u_req.wr_state == bn_ni_tgt_pkg::WR_DATA),
    .wr_last_beat (u_req.w_last),
    .grant_rd     (u_rsp.grant_rd),
    .grant_wr     (u_rsp.grant_wr),
    .rd_waiting   (u_rsp.rd_ready && !u_rsp.busy),
    .wr_waiting   (u_rsp.wr_ready && !u_rsp.busy)
);
