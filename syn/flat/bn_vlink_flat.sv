// Vertical link with flat ports for layout

module bn_vlink_flat
  import bn_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    rst_link_n,
    input  logic                    router_run_i,
    input  logic                    router_on_i,
    input  logic                    router_rst_n_next_i,
    input  logic                    router_drained_i,
    input  logic                    sleep_i,
    input  logic                    from_router_valid,
    input  logic      [   VC_W-1:0] from_router_vc,
    input  flit_t                   from_router_flit,
    input  cost_msg_t               from_router_cost,
    input  logic                    from_router_wake,
    input  logic                    from_router_alive,
    input  logic                    from_router_sleep,
    input  logic                    ahead_valid_i,
    input  logic      [   VC_W-1:0] ahead_vc_i,
    output logic      [NUM_VCS-1:0] from_router_credit,
    output logic                    from_router_ready,
    output logic                    from_router_hold,
    output logic                    to_router_valid,
    output logic      [   VC_W-1:0] to_router_vc,
    output flit_t                   to_router_flit,
    output cost_msg_t               to_router_cost,
    output logic                    to_router_wake,
    output logic                    to_router_alive,
    output logic                    to_router_sleep,
    input  logic      [NUM_VCS-1:0] to_router_credit,
    input  logic                    to_router_ready,
    input  logic                    to_router_hold,
    output bond_fwd_t               fwd_o,
    input  bond_bwd_t               bwd_i,
    input  bond_fwd_t               fwd_i,
    output bond_bwd_t               bwd_o,
    output logic                    far_sleep_o,
    output logic                    far_hold_o,
    output logic                    link_up_o,
    output logic                    edge_o,
    output logic                    idle_o
);

  bn_link_if from_router ();
  bn_link_if to_router ();

  // Router to link
  assign from_router.valid = from_router_valid;
  assign from_router.vc = from_router_vc;
  assign from_router.flit = from_router_flit;
  assign from_router.cost = from_router_cost;
  assign from_router.wake = from_router_wake;
  assign from_router.alive = from_router_alive;
  assign from_router.sleep = from_router_sleep;
  assign from_router_credit = from_router.credit;
  assign from_router_ready = from_router.ready;
  assign from_router_hold = from_router.hold;

  // Link to router
  assign to_router_valid = to_router.valid;
  assign to_router_vc = to_router.vc;
  assign to_router_flit = to_router.flit;
  assign to_router_cost = to_router.cost;
  assign to_router_wake = to_router.wake;
  assign to_router_alive = to_router.alive;
  assign to_router_sleep = to_router.sleep;
  assign to_router.credit = to_router_credit;
  assign to_router.ready = to_router_ready;
  assign to_router.hold = to_router_hold;

  bn_vlink u_vlink (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_link_n         (rst_link_n),
      .router_run_i       (router_run_i),
      .router_on_i        (router_on_i),
      .router_rst_n_next_i(router_rst_n_next_i),
      .router_drained_i   (router_drained_i),
      .sleep_i            (sleep_i),
      .from_router        (from_router),
      .ahead_valid_i      (ahead_valid_i),
      .ahead_vc_i         (ahead_vc_i),
      .to_router          (to_router),
      .fwd_o              (fwd_o),
      .bwd_i              (bwd_i),
      .fwd_i              (fwd_i),
      .bwd_o              (bwd_o),
      .far_sleep_o        (far_sleep_o),
      .far_hold_o         (far_hold_o),
      .link_up_o          (link_up_o),
      .edge_o             (edge_o),
      .idle_o             (idle_o)
  );

endmodule
