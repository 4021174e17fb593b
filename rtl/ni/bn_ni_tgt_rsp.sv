// Target NI response packetizer

module bn_ni_tgt_rsp
  import bn_pkg::*;
  import bn_ni_tgt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          run,
    input  logic                          hold_i,
    input  node_t                         node_i,
    input  ctx_t                          wctx_head,
    input  logic                          wctx_empty,
    output logic                          wctx_pop,
    input  ctx_t                          rctx_head,
    input  logic                          rctx_empty,
    output logic                          rctx_pop,
    input  logic                          bvalid,
    output logic                          bready,
    input  logic         [           1:0] bresp,
    input  logic                          rvalid,
    output logic                          rready,
    input  logic         [AXI_DATA_W-1:0] rdata,
    input  logic         [           1:0] rresp,
    input  logic                          rlast,
           bn_link_if.tx                  to_router,
    output logic                          idle_o
);

  localparam int unsigned SLOT_W = $clog2(STAGE_SLOTS);
  localparam int unsigned STAGE_DEPTH = STAGE_SLOTS * MAX_BEATS;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned BRSP_COUNT_W = $clog2(BRSP_DEPTH + 1);

  // Write completions
  logic                     b_fire;
  logic                     brsp_pop;
  logic                     brsp_empty;
  logic                     brsp_full;
  brsp_t                    brsp_head;
  brsp_t                    brsp_in;
  logic  [BRSP_COUNT_W-1:0] brsp_count;

  assign bready       = run && !brsp_full && !wctx_empty;
  assign b_fire       = bvalid && bready;
  assign wctx_pop     = b_fire;
  assign brsp_in.ctx  = wctx_head;
  assign brsp_in.resp = bresp;

  bn_ni_tgt_fifo #(
      .WIDTH($bits(brsp_t)),
      .DEPTH(BRSP_DEPTH)
  ) u_brsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (b_fire),
      .push_data(brsp_in),
      .pop      (brsp_pop),
      .head     (brsp_head),
      .empty    (brsp_empty),
      .full     (brsp_full),
      .count    (brsp_count)
  );

  // Read staging, one burst per slot
  logic [STAGE_SLOTS-1:0] slot_full;
  logic [     SLOT_W-1:0] fill_slot;
  logic [     BEAT_W-1:0] fill_beat;
  logic [     SLOT_W-1:0] drain_slot;
  logic                   r_fire;

  assign rready = run && !slot_full[fill_slot];
  assign r_fire = rvalid && rready;

  // Injection engine state
  logic                    busy;
  logic                    cur_vc;
  logic [      BEAT_W-1:0] drain_beat;
  logic [      BEAT_W-1:0] drain_len;
  logic                    drain_step;
  logic                    drain_last;
  logic [STAGE_ADDR_W-1:0] drain_addr;
  logic [     STAGE_W-1:0] stage_rd_data;

  assign drain_last = (drain_beat == drain_len);
  assign drain_addr = {drain_slot, drain_beat};

  bn_ram_1r1w #(
      .WIDTH(STAGE_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk    (clk),
      .wr_en  (r_fire),
      .wr_addr({fill_slot, fill_beat}),
      .wr_data({rresp, rdata}),
      .rd_en  (drain_step),
      .rd_addr(drain_addr),
      .rd_data(stage_rd_data)
  );

  // Slot fill and drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_full  <= '0;
      fill_slot  <= '0;
      fill_beat  <= '0;
      drain_slot <= '0;
    end else begin
      if (r_fire) begin
        fill_beat <= fill_beat + 1'b1;
        if (rlast) begin
          fill_beat <= '0;
          fill_slot <= fill_slot + 1'b1;
        end
      end
      if (drain_step && drain_last) begin
        drain_slot <= drain_slot + 1'b1;
      end
      for (int s = 0; s < STAGE_SLOTS; s++) begin
        if (r_fire && rlast && (fill_slot == SLOT_W'(s))) begin
          slot_full[s] <= 1'b1;
        end else if (drain_step && drain_last && (drain_slot == SLOT_W'(s))) begin
          slot_full[s] <= 1'b0;
        end
      end
    end
  end

  // Output credits, taken the cycle they arrive
  logic [CREDIT_W-1:0] credits[2];
  logic [         1:0] avail;
  logic [         1:0] spend;

  for (genvar v = 0; v < 2; v++) begin : g_credit
    assign avail[v] = to_router.ready && ((credits[v] != '0) || to_router.credit[2+v]);

    always_ff @(posedge clk) begin
      if (!rst_n || !to_router.ready) begin
        credits[v] <= '0;
      end else begin
        credits[v] <= credits[v] + CREDIT_W'(to_router.credit[2+v]) - CREDIT_W'(spend[v]);
      end
    end
  end

  // Pick a VC for a new packet: the one with more credits, alternating on a tie
  logic tie_next;
  logic pick_vc;

  always_comb begin
    if (avail[0] && avail[1]) begin
      if (credits[0] == credits[1]) begin
        pick_vc = tie_next;
      end else begin
        pick_vc = (credits[1] > credits[0]);
      end
    end else begin
      pick_vc = avail[1];
    end
  end

  // Arbitrate between a staged read burst and a write completion
  logic rd_ready;
  logic wr_ready;
  logic prefer_write;
  logic grant_rd;
  logic grant_wr;
  logic slip_wr;
  logic head_vc;

  assign rd_ready = slot_full[drain_slot] && !rctx_empty;
  assign wr_ready = !brsp_empty;
  assign drain_step = busy && avail[cur_vc];

  // A write completion is one flit, so it may go on the other VC while a read burst waits for
  // credits on its own.
  assign slip_wr = !hold_i && busy && !avail[cur_vc] && avail[!cur_vc] && wr_ready;

  // Start no new packet while the router asks to sleep
  assign grant_rd = !hold_i && !busy && (avail != '0) && rd_ready && (!wr_ready || !prefer_write);
  assign grant_wr = (!hold_i && !busy && (avail != '0) && wr_ready && (!rd_ready || prefer_write))
      || slip_wr;
  assign head_vc = busy ? !cur_vc : pick_vc;
  assign rctx_pop = grant_rd;
  assign brsp_pop = grant_wr;

  always_comb begin
    spend = '0;
    if (grant_rd || grant_wr) begin
      spend[head_vc] = 1'b1;
    end else if (drain_step) begin
      spend[cur_vc] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      cur_vc       <= 1'b0;
      drain_beat   <= '0;
      drain_len    <= '0;
      prefer_write <= 1'b0;
      tie_next     <= 1'b0;
    end else begin
      if (grant_rd || grant_wr) begin
        prefer_write <= grant_rd;
        if (!busy && avail[0] && avail[1] && (credits[0] == credits[1])) begin
          tie_next <= !tie_next;
        end
      end
      if (grant_rd) begin
        busy       <= 1'b1;
        cur_vc     <= pick_vc;
        drain_beat <= '0;
        drain_len  <= BEAT_W'(rctx_head.len);
      end
      if (drain_step) begin
        drain_beat <= drain_beat + 1'b1;
        if (drain_last) begin
          busy <= 1'b0;
        end
      end
    end
  end

  // Output stage; data flits come straight from the staging read port
  logic                   out_valid;
  logic                   out_vc;
  logic                   out_head;
  logic                   out_tail;
  logic                   out_from_stage;
  logic [FLIT_DATA_W-1:0] out_payload;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid      <= 1'b0;
      out_vc         <= 1'b0;
      out_head       <= 1'b0;
      out_tail       <= 1'b0;
      out_from_stage <= 1'b0;
    end else begin
      out_valid <= grant_rd || grant_wr || drain_step;
      if (grant_rd || grant_wr) begin
        out_vc         <= head_vc;
        out_head       <= 1'b1;
        out_tail       <= grant_wr;
        out_from_stage <= 1'b0;
      end else if (drain_step) begin
        out_vc         <= cur_vc;
        out_head       <= 1'b0;
        out_tail       <= drain_last;
        out_from_stage <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_rd) begin
      out_payload <= FLIT_DATA_W'(rsp_header(rctx_head, node_i, PKT_RD_RSP, RESP_OKAY));
    end else if (grant_wr) begin
      out_payload <= FLIT_DATA_W'(rsp_header(brsp_head.ctx, node_i, PKT_WR_RSP, brsp_head.resp));
    end
  end

  // Link toward the router
  assign to_router.valid = out_valid;
  assign to_router.vc = out_vc ? VC_RSP1 : VC_RSP0;
  assign to_router.flit.head = out_head;
  assign to_router.flit.tail = out_tail;
  assign to_router.flit.poison = 1'b0;
  assign to_router.flit.side = out_from_stage ?
      FLIT_SIDE_W'(stage_rd_data[STAGE_W-1:AXI_DATA_W]) : '0;
  assign to_router.flit.payload = out_from_stage ? stage_rd_data[AXI_DATA_W-1:0] : out_payload;
  assign to_router.cost = '0;
  // Wake the router as soon as the slice answers
  assign to_router.wake = bvalid || rvalid;
  assign to_router.alive = run;
  assign to_router.sleep = 1'b0;

  assign idle_o = !busy && !out_valid && (slot_full == '0) && (fill_beat == '0) && brsp_empty
      && (!to_router.ready || ((credits[0] == CREDIT_W'(DEPTH_LOCAL))
      && (credits[1] == CREDIT_W'(DEPTH_LOCAL))));

  // Unused here
  logic unused;
  assign unused = ^{brsp_count, to_router.credit[1:0]};

endmodule
