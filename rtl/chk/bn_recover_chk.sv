// Recovery controller checks

module bn_recover_chk #(
    parameter int unsigned QUIET_CYCLES = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       recover_o,
    input logic       reset_seen,
    input logic       neighbor_left,
    input logic       neighbor_in_reset,
    input logic [7:0] quiet_count,
    input logic       mode_known,
    input logic       mode_adopt,
    input logic       mode_default,
    input logic       mode_match,
    input logic       mode_agree
);

  a_match_registered :
  assert property (@(posedge clk) disable iff (!rst_n) mode_match == mode_agree)
  else $error("bn_recover_chk %m: registered mode agreement differs from the modes it compares");


  a_recover_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> recover_o)
  else $error("bn_recover_chk %m: out of reset without recovery");

  a_leave :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      recover_o
  ) |-> $past(
      neighbor_left || 32'(quiet_count) == QUIET_CYCLES
  ))
  else $error("bn_recover_chk %m: left recovery without a quiet network or a neighbor leaving");

  a_leave_no_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      recover_o
  ) |-> !$past(
      neighbor_in_reset
  ))
  else $error("bn_recover_chk %m: left recovery while a neighbor reports in_reset");

  a_enter :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      recover_o
  ) && $past(
      rst_n
  ) |-> $past(
      reset_seen
  ))
  else $error("bn_recover_chk %m: entered recovery without a reset event");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(recover_o))
  else $error("bn_recover_chk %m: recovery state unknown");

  // Mode agreement
  a_match_known :
  assert property (@(posedge clk) disable iff (!rst_n) mode_match |-> mode_known)
  else $error("bn_recover_chk %m: mode agreement without a known mode");

  a_default_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mode_default |-> !mode_adopt && !mode_known
      && recover_o)
  else $error("bn_recover_chk %m: reset mode chosen while a mode is offered or known");

endmodule
