// Checks on one horizontal link pair

module bn_tier_link_pair_chk
  import bn_pkg::*;
  import bn_top_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    // Tile A toward tile B, and A's answers to B
    input link_fwd_t a_fwd,
    input link_bwd_t a_bwd,
    // Tile B toward tile A, and B's answers to A
    input link_fwd_t b_fwd,
    input link_bwd_t b_bwd
);

  // Register each alive as the receiving tile does, so that a credit already on its way when
  // alive falls is not taken for one returned to a router that is down
  logic a_alive_q;
  logic b_alive_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_alive_q <= 1'b0;
      b_alive_q <= 1'b0;
    end else begin
      a_alive_q <= a_fwd.alive;
      b_alive_q <= b_fwd.alive;
    end
  end

  // Credits and packets from A to B, and from B to A
  bn_link_chk #(
      .DEPTH(DEPTH_HORIZ)
  ) u_a_to_b (
      .clk      (clk),
      .rst_n    (rst_n && a_fwd.alive && b_bwd.ready),
      .valid    (a_fwd.valid),
      .vc       (a_fwd.vc),
      .flit     (a_fwd.flit),
      .credit   (b_bwd.credit),
      .occupancy('0)
  );

  bn_link_chk #(
      .DEPTH(DEPTH_HORIZ)
  ) u_b_to_a (
      .clk      (clk),
      .rst_n    (rst_n && b_fwd.alive && a_bwd.ready),
      .valid    (b_fwd.valid),
      .vc       (b_fwd.vc),
      .flit     (b_fwd.flit),
      .credit   (a_bwd.credit),
      .occupancy('0)
  );

  // Sleep from A answered by B's hold, and sleep from B answered by A's hold
  bn_hold_chk u_b_holds (
      .clk      (clk),
      .rst_n    (rst_n),
      .far_alive(a_alive_q),
      .far_sleep(a_fwd.sleep),
      .hold     (b_bwd.hold),
      .sent     (b_fwd.valid || b_fwd.cost.valid),
      .credit   (b_bwd.credit != '0)
  );

  bn_hold_chk u_a_holds (
      .clk      (clk),
      .rst_n    (rst_n),
      .far_alive(b_alive_q),
      .far_sleep(b_fwd.sleep),
      .hold     (a_bwd.hold),
      .sent     (a_fwd.valid || a_fwd.cost.valid),
      .credit   (a_bwd.credit != '0)
  );

endmodule
