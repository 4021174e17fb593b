// Input port cover points

module bn_cover_inport
  import bn_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    write,
    input logic        [   VC_W-1:0]               write_vc,
    input logic                                    write_head,
    input logic        [NUM_VCS-1:0][CREDIT_W-1:0] count,
    input logic                                    select,
    input logic                                    ordered,
    input route_mode_e                             mode,
    input port_e                                   pick,
    input port_e                                   choice,
    input logic        [        2:0]               candidate,
    input port_e       [        2:0]               candidate_port,
    input logic        [        2:0][  CREDIT_W:0] candidate_score,
    input logic        [ CREDIT_W:0]               pick_score
);

  logic [NUM_VCS-1:0] occupied;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      occupied[v] = count[v] != '0;
    end
  end

  // Head written behind the tail of the packet before it
  cp_lk_02 :
  cover property (@(posedge clk) disable iff (!rst_n) write && write_head && occupied[write_vc]);

  // Adaptive choice other than the pick, and a tie left to the pick
  logic adaptive;
  logic tie;

  assign adaptive = select && !ordered && (mode != MODE_XYZ);

  always_comb begin
    tie = 1'b0;
    for (int d = 0; d < 3; d++) begin
      if (candidate[d] && (candidate_port[d] != pick) && (candidate_score[d] == pick_score)) begin
        tie = 1'b1;
      end
    end
  end

  cp_rt_01 :
  cover property (@(posedge clk) disable iff (!rst_n) adaptive && (choice != pick));

  cp_rt_02 :
  cover property (@(posedge clk) disable iff (!rst_n) adaptive && tie && (choice == pick));

endmodule
