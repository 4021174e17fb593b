// Formal progress bound for the chosen packet

module bn_fv_progress
  import bn_pkg::*;
  import bn_fv_pkg::*;
#(
    parameter int unsigned BOUND = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             check_i,
    input logic             enter_i,
    input logic [SEQ_W-1:0] enter_seq_i,
    input logic             leave_i,
    input logic [SEQ_W-1:0] leave_seq_i
);

  localparam int unsigned WAIT_W = $clog2(BOUND + 2);

  logic [MAX_FLITS-1:0]             inside_q;
  logic [MAX_FLITS-1:0][WAIT_W-1:0] wait_q;

  for (genvar s = 0; s < MAX_FLITS; s++) begin : g_seq
    logic enter;
    logic leave;

    assign enter = enter_i && enter_seq_i == s;
    assign leave = leave_i && leave_seq_i == s;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inside_q[s] <= 1'b0;
        wait_q[s]   <= '0;
      end else begin
        if (enter) begin
          inside_q[s] <= 1'b1;
          wait_q[s]   <= '0;
        end else if (leave) begin
          inside_q[s] <= 1'b0;
        end else if (inside_q[s] && wait_q[s] <= WAIT_W'(BOUND)) begin
          wait_q[s] <= wait_q[s] + 1;
        end
      end
    end

    // Leave only after entering, and within the bound
    always_comb begin
      if (rst_n && leave) begin
        chosen_left_once : assert (inside_q[s]);
      end
      if (rst_n && check_i && inside_q[s]) begin
        chosen_progress : assert (wait_q[s] < WAIT_W'(BOUND));
      end
    end
  end

  // Show that a followed flit gets through
  always_comb begin
    if (rst_n) begin
      chosen_leaves : cover (check_i && leave_i);
    end
  end

endmodule
