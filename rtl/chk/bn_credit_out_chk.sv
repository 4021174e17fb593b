// Output credit count check

module bn_credit_out_chk
  import bn_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic  [NUM_PORTS-1:0]                            ready,
    input logic  [NUM_PORTS-1:0][NUM_VCS-1:0]               credit,
    input logic  [NUM_PORTS-1:0]                            out_valid,
    input logic  [NUM_PORTS-1:0][   VC_W-1:0]               out_vc,
    input logic  [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] count,
    input logic  [NUM_PORTS-1:0]                            s2_valid,
    input logic  [NUM_PORTS-1:0][   VC_W-1:0]               s2_vc,
    input logic  [NUM_PORTS-1:0]                            reg_valid,
    input logic  [NUM_PORTS-1:0][   VC_W-1:0]               reg_vc
);

  localparam int unsigned LEDGER_W = 6;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    logic seen_ready_q;
    logic dropped_q;

    // Stop at the first time the receiver goes down, which takes the credits back
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seen_ready_q <= 1'b0;
        dropped_q    <= 1'b0;
      end else begin
        if (ready[o]) seen_ready_q <= 1'b1;
        if (seen_ready_q && !ready[o]) dropped_q <= 1'b1;
      end
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic signed [LEDGER_W-1:0] ledger_q;
      int                         held;

      // Keep the credits returned minus the flits sent on the link
      always_ff @(posedge clk) begin
        if (!rst_n || !ready[o]) begin
          ledger_q <= '0;
        end else begin
          ledger_q <= ledger_q + LEDGER_W'(credit[o][v])
              - LEDGER_W'(out_valid[o] && out_vc[o] == VC_W'(v));
        end
      end

      assign held = int'(count[o][v]) + int'(s2_valid[o] && s2_vc[o] == VC_W'(v))
          + int'(reg_valid[o] && reg_vc[o] == VC_W'(v));

      // The counter and the flits granted but not yet on the link make up the link's credits
      a_credit_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          ready[o] && !dropped_q |-> held == int'(ledger_q))
      else $error("bn_xbar_out: output %0d VC %0d counts %0d credits, the link gave %0d", o, v,
                  held, ledger_q);
    end
  end

endmodule
