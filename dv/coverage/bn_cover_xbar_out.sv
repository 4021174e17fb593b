// Output credit cover points

module bn_cover_xbar_out
  import bn_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]               sent,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]               credit,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] count
);

  // Mark a VC that spent its last credit, until a credit returns
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] empty_q;
  logic                              recovered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      empty_q <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (credit[o][v]) begin
            empty_q[o][v] <= 1'b0;
          end else if (sent[o][v] && (count[o][v] == CREDIT_W'(1))) begin
            empty_q[o][v] <= 1'b1;
          end
        end
      end
    end
  end

  assign recovered = (empty_q & credit) != '0;

  cp_lk_01 :
  cover property (@(posedge clk) disable iff (!rst_n) recovered);

endmodule
