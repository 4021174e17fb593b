// Input credit conservation check

module bn_credit_chk
  import bn_pkg::*;
#(
    parameter int unsigned DEPTH = DEPTH_HORIZ
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_VCS-1:0]                credit,
    input logic [NUM_VCS-1:0]                write,
    input logic [NUM_VCS-1:0]                restart,
    input logic [NUM_VCS-1:0][CREDIT_W-1:0] count,
    input logic [NUM_VCS-1:0][CREDIT_W-1:0] owed,
    input logic [NUM_VCS-1:0]                credit_reg
);

  localparam int unsigned LEDGER_W = 6;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic signed [LEDGER_W-1:0] ledger_q;
    logic                       restarted_q;
    int                         total;

    // Keep the sender's credits from the link: credits returned minus flits received
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ledger_q    <= '0;
        restarted_q <= 1'b0;
      end else begin
        ledger_q <= ledger_q + LEDGER_W'(credit[v]) - LEDGER_W'(write[v]);
        if (restart[v]) restarted_q <= 1'b1;
      end
    end

    assign total = int'(ledger_q) + int'(count[v]) + int'(owed[v]) + int'(credit_reg[v]);

    // Sender credits, credits on their way and occupied and owed slots add up to the depth.
    // A restart takes the sender's credits away without a flit, so the check stops there.
    a_credit_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        !restarted_q && !restart[v] |-> total == int'(DEPTH))
    else $error("bn_inport: VC %0d holds %0d credits and slots against a depth of %0d", v, total,
                DEPTH);
  end

endmodule
