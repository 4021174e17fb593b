// Recovery cover point

module bn_cover_recover (
    input logic clk,
    input logic rst_n,
    input logic recover,
    input logic reset_seen
);

  cp_rs_04 :
  cover property (@(posedge clk) disable iff (!rst_n) recover && reset_seen);

endmodule
