// Power controller checks

module bn_pwr_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] seq,
    input logic       idle_i,
    input logic       arrive_i,
    input logic       wake_i,
    input logic       wake_pending,
    input logic       hold_all_i,
    input logic       hold_none_i,
    input logic       sleep_o,
    input logic       links_on_o,
    input logic       router_en_o,
    input logic       arrive_en_o,
    input logic       router_rst_n_o,
    input logic       iso_o,
    input logic       iso_copies_same,
    input logic       vlink_copies_same,
    input logic       link_copies_same,
    input logic       sleep_copies_same,
    input logic [1:0] state_o,
    input logic       pctl_off_req_o,
    input logic       pctl_off_ack_i
);

  // Sequence steps as numbered in bn_pwr
  localparam logic [3:0] SEQ_ACTIVE = 4'd0;
  localparam logic [3:0] SEQ_GATED = 4'd1;
  localparam logic [3:0] SEQ_DRAIN = 4'd2;
  localparam logic [3:0] SEQ_ISOLATE = 4'd3;
  localparam logic [3:0] SEQ_OFF_REQ = 4'd4;
  localparam logic [3:0] SEQ_OFF = 4'd5;
  localparam logic [3:0] SEQ_POWER_UP = 4'd6;
  localparam logic [3:0] SEQ_RESET = 4'd7;

  logic stopped;
  logic unpowered;
  logic stir;

  assign stopped = (seq == SEQ_GATED) || (seq == SEQ_DRAIN) || (seq == SEQ_ISOLATE);
  assign unpowered = (seq == SEQ_ISOLATE) || (seq == SEQ_OFF_REQ) || (seq == SEQ_OFF) || (seq == SEQ_POWER_UP)
      || (seq == SEQ_RESET);
  assign stir = wake_i || arrive_i || !idle_i;

  // Registered outputs follow the step with no lag
  // Every copy of a flop for loads that lie apart follows the flop it copies
  a_iso_copies :
  assert property (@(posedge clk) disable iff (!rst_n) iso_copies_same)
  else $error("bn_pwr_chk %m: isolation copies differ from iso_o");

  a_vlink_copies :
  assert property (@(posedge clk) disable iff (!rst_n) vlink_copies_same)
  else $error("bn_pwr_chk %m: vertical link copies differ from links_on_o");

  a_link_copies :
  assert property (@(posedge clk) disable iff (!rst_n) link_copies_same)
  else $error("bn_pwr_chk %m: link flag copies differ from links_on_o");

  a_sleep_copies :
  assert property (@(posedge clk) disable iff (!rst_n) sleep_copies_same)
  else $error("bn_pwr_chk %m: sleep copies differ from sleep_o");

  a_iso_step :
  assert property (@(posedge clk) disable iff (!rst_n) iso_o == unpowered)
  else $error("bn_pwr_chk %m: isolation differs from the step");

  a_router_reset_step :
  assert property (@(posedge clk) disable iff (!rst_n) router_rst_n_o == !((seq == SEQ_OFF)
      || (seq == SEQ_POWER_UP) || (seq == SEQ_RESET)))
  else $error("bn_pwr_chk %m: router reset differs from the step");

  a_off_req_step :
  assert property (@(posedge clk) disable iff (!rst_n) pctl_off_req_o == ((seq == SEQ_OFF_REQ)
      || (seq == SEQ_OFF)))
  else $error("bn_pwr_chk %m: off request differs from the step");

  a_state_step :
  assert property (@(posedge clk) disable iff (!rst_n) state_o == ((seq == SEQ_ACTIVE) ? 2'd0
      : ((seq == SEQ_GATED) || (seq == SEQ_DRAIN)) ? 2'd1 : ((seq == SEQ_ISOLATE)
      || (seq == SEQ_OFF_REQ) || (seq == SEQ_OFF)) ? 2'd2 : 2'd3))
  else $error("bn_pwr_chk %m: reported state differs from the step");

  a_clock_step :
  assert property (@(posedge clk) disable iff (!rst_n) {router_en_o, arrive_en_o} == (unpowered
      && (seq != SEQ_RESET) ? 2'b00 : ((seq == SEQ_GATED) || (seq == SEQ_DRAIN)) ? 2'b01 : 2'b10))
  else $error("bn_pwr_chk %m: clock enables differ from the step");

  // Four-phase handshake with the power controller
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) pctl_off_req_o && !pctl_off_ack_i
      |=> pctl_off_req_o)
  else $error("bn_pwr_chk %m: off request dropped before the acknowledge");

  a_req_waits_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) !pctl_off_req_o && pctl_off_ack_i
      |=> !pctl_off_req_o)
  else $error("bn_pwr_chk %m: off request raised while the acknowledge is still high");

  a_req_isolated :
  assert property (@(posedge clk) disable iff (!rst_n) pctl_off_req_o |-> iso_o)
  else $error("bn_pwr_chk %m: off request without isolation");

  a_reset_isolated :
  assert property (@(posedge clk) disable iff (!rst_n) !router_rst_n_o |-> iso_o)
  else $error("bn_pwr_chk %m: router domain in power-up reset without isolation");

  // Nothing lost at the gating edge
  a_arrival_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_i && !unpowered
      |-> router_en_o || arrive_en_o)
  else $error("bn_pwr_chk %m: flit, cost entry or credit arrived with the router clock stopped");

  a_no_arrival_unpowered :
  assert property (@(posedge clk) disable iff (!rst_n) unpowered |-> !arrive_i)
  else $error("bn_pwr_chk %m: flit, cost entry or credit sent to a router that is off or waking");

  a_commit_yields :
  assert property (@(posedge clk) disable iff (!rst_n) (seq == SEQ_ACTIVE) && stir
      |=> seq == SEQ_ACTIVE)
  else $error("bn_pwr_chk %m: clock gated in a cycle with a wake, arrival or work");

  a_stopped_wakes :
  assert property (@(posedge clk) disable iff (!rst_n) stopped && stir |=> seq == SEQ_ACTIVE)
  else $error("bn_pwr_chk %m: wake or arrival did not return a stopped router to Active");

  a_off_wake_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (seq == SEQ_OFF_REQ) && (wake_i || arrive_i)
      |=> wake_pending || (seq == SEQ_POWER_UP))
  else $error("bn_pwr_chk %m: wake lost while the off request was in flight");

  a_off_wakes :
  assert property (@(posedge clk) disable iff (!rst_n) (seq == SEQ_OFF)
      && (wake_pending || wake_i || arrive_i) |=> seq == SEQ_POWER_UP)
  else $error("bn_pwr_chk %m: wake in Off did not start the power-up");

  // Four-phase sleep and hold
  a_sleep_rises_unanswered :
  assert property (@(posedge clk) disable iff (!rst_n) !sleep_o ##1 sleep_o |-> $past(hold_none_i))
  else $error("bn_pwr_chk %m: sleep raised while an old hold still reads 1");

  a_sleep_falls_answered :
  assert property (@(posedge clk) disable iff (!rst_n) sleep_o ##1 !sleep_o |-> $past(hold_all_i))
  else $error("bn_pwr_chk %m: sleep lowered before every hold read 1");

  a_commit_answered :
  assert property (@(posedge clk) disable iff (!rst_n) (seq == SEQ_DRAIN) ##1 (seq == SEQ_ISOLATE)
      |-> $past(
      hold_all_i && sleep_o && idle_i && !wake_i && !arrive_i
  ))
  else $error("bn_pwr_chk %m: commit without every hold, or with a wake or arrival");

  a_req_answered :
  assert property (@(posedge clk) disable iff (!rst_n) !pctl_off_req_o ##1 pctl_off_req_o |-> $past(
      hold_all_i
  ) && sleep_o)
  else $error("bn_pwr_chk %m: off request raised before every hold read 1");

  a_links_down_off :
  assert property (@(posedge clk) disable iff (!rst_n) pctl_off_req_o |-> !links_on_o)
  else $error("bn_pwr_chk %m: alive or ready high with the off request raised");

  a_sleep_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) !links_on_o |-> sleep_o)
  else $error("bn_pwr_chk %m: sleep low while the router links are down");

  // Clock and state agree
  a_active_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) (seq == SEQ_ACTIVE) |-> router_en_o)
  else $error("bn_pwr_chk %m: router clock stopped in Active");

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq, state_o, router_en_o, arrive_en_o, router_rst_n_o, iso_o, pctl_off_req_o}
  ))
  else $error("bn_pwr_chk %m: power controller output unknown");

  // Cover the interesting paths
  c_gated :
  cover property (@(posedge clk) disable iff (!rst_n) seq == SEQ_GATED);
  c_wake_from_gated :
  cover property (@(posedge clk) disable iff (!rst_n) (seq == SEQ_GATED) && arrive_i);
  c_commit_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) (seq == SEQ_ACTIVE) && wake_i && idle_i);
  c_off :
  cover property (@(posedge clk) disable iff (!rst_n) seq == SEQ_OFF);
  c_abort_in_isolate :
  cover property (@(posedge clk) disable iff (!rst_n) (seq == SEQ_ISOLATE) && wake_i);
  c_sleep_after_abort :
  cover property (@(posedge clk) disable iff (!rst_n) (seq == SEQ_ACTIVE) && sleep_o);

endmodule
