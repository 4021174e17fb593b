// Formal harness around the target NI response packetizer

module bn_fv_ni_tgt
  import bn_pkg::*;
  import bn_ni_tgt_pkg::*;
();

  localparam int unsigned LEDGER_W = 5;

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

  // Free slice answers, contexts, sleep requests and credits, held for a whole cycle
  logic [3:0][63:0] free;

  for (genvar k = 0; k < 4; k++) begin : g_free
    bn_fv_anyseq u_free (.value(free[k]));
  end

  logic hold;
  logic bvalid;
  logic [1:0] bresp;
  logic rvalid;
  logic [1:0] rresp;
  logic rlast;
  logic rctx_empty;
  logic wctx_empty;
  ctx_t rctx_head;
  ctx_t wctx_head;
  logic [NUM_VCS-1:0] credit;

  always_ff @(posedge clk) begin
    hold       <= free[0][0];
    bvalid     <= free[0][1];
    bresp      <= free[0][3:2];
    rvalid     <= free[0][4];
    rresp      <= free[0][6:5];
    rlast      <= free[0][7];
    rctx_empty <= free[0][8];
    wctx_empty <= free[0][9];
    credit     <= free[0][15:12];
    rctx_head  <= ctx_t'({free[2], free[1]});
    wctx_head  <= ctx_t'({free[3], free[1]});
  end

  bn_link_if to_router ();

  assign to_router.ready  = rst_n;
  assign to_router.credit = credit;
  assign to_router.hold   = 1'b0;

  /* verilator lint_off PINCONNECTEMPTY */
  bn_ni_tgt_rsp u_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (rst_n),
      .hold_i    (hold),
      .node_i    ('0),
      .wctx_head (wctx_head),
      .wctx_empty(wctx_empty),
      .wctx_pop  (),
      .rctx_head (rctx_head),
      .rctx_empty(rctx_empty),
      .rctx_pop  (),
      .bvalid    (bvalid),
      .bready    (),
      .bresp     (bresp),
      .rvalid    (rvalid),
      .rready    (),
      .rdata     ('0),
      .rresp     (rresp),
      .rlast     (rlast),
      .to_router (to_router),
      .idle_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Keep each response VC's credits and open packet as the router input sees them
  logic [1:0][LEDGER_W-1:0] ledger_q;
  logic [1:0] open_q;
  logic [1:0] sent;
  logic [1:0] open_after;
  logic [1:0] holds_credit;
  logic [1:0] wanted_q;

  for (genvar v = 0; v < 2; v++) begin : g_vc
    assign sent[v] = to_router.valid && (to_router.vc == VC_W'(VC_RSP0 + v));
    assign open_after[v] = sent[v] ? !to_router.flit.tail : open_q[v];

    // A credit is held when the ledger less a flit on the link, or a new credit, is left
    assign holds_credit[v] = $signed(
        ledger_q[v]
    ) - $signed(
        LEDGER_W'(sent[v])
    ) + $signed(
        LEDGER_W'(credit[VC_RSP0+v])
    ) > 0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ledger_q[v] <= '0;
        open_q[v]   <= 1'b0;
        wanted_q[v] <= 1'b0;
      end else begin
        ledger_q[v] <= ledger_q[v] + LEDGER_W'(credit[VC_RSP0+v]) - LEDGER_W'(sent[v]);
        open_q[v]   <= open_after[v];
        wanted_q[v] <= open_after[v] && holds_credit[v];
      end
    end

    // The router input returns a credit only for a slot it holds free
    always_comb begin
      if (!rst_n) begin
        assume (!credit[VC_RSP0+v]);
      end else begin
        credit_held : assume (!credit[VC_RSP0+v] || $signed(ledger_q[v]) < DEPTH_LOCAL);
      end
    end

    // Properties
    always_comb begin
      if (rst_n) begin
        ni_tgt_credit_spend : assert (!sent[v] || $signed(ledger_q[v]) > 0);
        ni_tgt_packet_head : assert (!sent[v] || open_q[v] || to_router.flit.head);
        ni_tgt_packet_body : assert (!sent[v] || !open_q[v] || !to_router.flit.head);

        // An open packet sends its next flit in the cycle after every cycle it holds a credit
        ni_tgt_eager : assert (!wanted_q[v] || sent[v]);

        // Invariants that carry the induction
        ni_tgt_ledger_range :
        assert ($signed(ledger_q[v]) >= 0 && $signed(ledger_q[v]) <= DEPTH_LOCAL);
        ni_tgt_credits_match : assert (32'(u_rsp.credits[v]) == 32'(ledger_q[v]) - 32'(sent[v]));
        ni_tgt_open_busy : assert (open_after[v] == (u_rsp.busy && (u_rsp.cur_vc == 1'(v))));

        ni_tgt_cover_eager :
        cover (wanted_q[v] && sent[v] && !to_router.flit.head && !to_router.flit.tail);
      end
    end
  end

  // No other VC carries a response
  always_comb begin
    if (rst_n) begin
      ni_tgt_rsp_vcs :
      assert (!to_router.valid || to_router.vc == VC_RSP0 || to_router.vc == VC_RSP1);
    end
  end

endmodule
