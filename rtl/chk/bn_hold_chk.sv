// Sleep and hold checks on one link

module bn_hold_chk (
    input logic clk,
    input logic rst_n,
    input logic far_alive,
    input logic far_sleep,
    input logic hold,
    input logic sent,
    input logic credit
);

  // Hold answers the far sleep in four phases
  a_hold_rises_on_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) !hold ##1 hold |-> $past(far_sleep))
  else $error("bn_hold_chk %m: hold raised without a sleep to answer");

  a_hold_falls_on_wake :
  assert property (@(posedge clk) disable iff (!rst_n) hold ##1 !hold |-> !$past(far_sleep))
  else $error("bn_hold_chk %m: hold lowered while the far end still asks to sleep");

  // Sleep rises only on a hold that reads 0 and falls only on one that reads 1
  a_sleep_rises_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) !far_sleep ##1 far_sleep |-> $past(!hold))
  else $error("bn_hold_chk %m: sleep raised while the hold of the last request still reads 1");

  a_sleep_falls_held :
  assert property (@(posedge clk) disable iff (!rst_n) far_sleep ##1 !far_sleep |-> $past(hold))
  else $error("bn_hold_chk %m: sleep lowered before the hold answered it");

  // Nothing is sent toward a held router, and no credit toward one that is down. A router that
  // asks to sleep still gets the credits of the flits it sent.
  a_nothing_while_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !sent)
  else $error("bn_hold_chk %m: flit or cost entry sent while holding");

  a_no_credit_to_down :
  assert property (@(posedge clk) disable iff (!rst_n) !far_alive && $past(!far_alive) |-> !credit)
  else $error("bn_hold_chk %m: credit returned to a router that is down");

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold);

endmodule
