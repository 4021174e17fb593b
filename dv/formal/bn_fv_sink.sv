// Formal receiver on a router output

module bn_fv_sink
  import bn_pkg::*;
#(
    parameter int unsigned DEPTH = DEPTH_HORIZ,
    parameter logic [NUM_VCS-1:0] VC_MASK = '1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               eager_rsp_i,
    input  logic               eager_all_i,
    input  logic               alive_i,
    input  logic               valid_i,
    input  logic [   VC_W-1:0] vc_i,
    output logic [NUM_VCS-1:0] credit_o
);

  localparam int unsigned COUNT_W = 4;

  // Free choices, held for a whole cycle
  logic [NUM_VCS-1:0] drain_next;
  logic [NUM_VCS-1:0] give_next;
  logic [NUM_VCS-1:0] drain;
  logic [NUM_VCS-1:0] give;

  logic [63:0] choice_free;

  bn_fv_anyseq u_choice (.value(choice_free));

  assign {drain_next, give_next} = (2 * NUM_VCS)'(choice_free);

  always_ff @(posedge clk) begin
    drain <= drain_next;
    give  <= give_next;
  end

  logic [NUM_VCS-1:0][COUNT_W-1:0] held_q;
  logic [NUM_VCS-1:0][COUNT_W-1:0] unadvertised_q;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic take;
    logic free;
    logic lend;

    assign take = valid_i && vc_i == v;
    assign free = drain[v] && held_q[v] != 0;
    assign lend = give[v] && unadvertised_q[v] != 0 && alive_i;

    // Drain and return credits at once on eager classes
    always_comb begin
      if (eager_all_i || (eager_rsp_i && v[1])) begin
        assume (drain[v]);
        assume (give[v]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[v]         <= '0;
        unadvertised_q[v] <= VC_MASK[v] ? COUNT_W'(DEPTH) : '0;
        credit_o[v]       <= 1'b0;
      end else begin
        held_q[v]         <= held_q[v] + COUNT_W'(take) - COUNT_W'(free);
        unadvertised_q[v] <= unadvertised_q[v] + COUNT_W'(free) - COUNT_W'(lend);
        credit_o[v]       <= lend;
      end
    end
  end

endmodule
