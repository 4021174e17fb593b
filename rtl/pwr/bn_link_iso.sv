// Link isolation at the router domain edge

module bn_link_iso
  import bn_pkg::*;
  import bn_top_pkg::*;
#(
    parameter bit ROUTER_SENDS = 1'b1
) (
    input logic         iso_i,
          bn_link_if.rx from_sender,
          bn_link_if.tx to_receiver
);

  link_fwd_t fwd_raw;
  link_fwd_t fwd;
  link_bwd_t bwd_raw;
  link_bwd_t bwd;

  // Gather both halves
  assign fwd_raw.valid = from_sender.valid;
  assign fwd_raw.vc = from_sender.vc;
  assign fwd_raw.flit = from_sender.flit;
  assign fwd_raw.cost = from_sender.cost;
  assign fwd_raw.wake = from_sender.wake;
  assign fwd_raw.alive = from_sender.alive;
  assign bwd_raw.credit = to_receiver.credit;
  assign bwd_raw.ready = to_receiver.ready;

  // Clamp the half that the router domain drives
  if (ROUTER_SENDS) begin : g_router_sends
    bn_iso_clamp #(
        .WIDTH($bits(link_fwd_t))
    ) u_iso (
        .iso_en(iso_i),
        .d     (fwd_raw),
        .q     (fwd)
    );

    assign bwd = bwd_raw;
  end else begin : g_router_receives
    bn_iso_clamp #(
        .WIDTH($bits(link_bwd_t))
    ) u_iso (
        .iso_en(iso_i),
        .d     (bwd_raw),
        .q     (bwd)
    );

    assign fwd = fwd_raw;
  end

  // Pass both halves on
  assign to_receiver.valid = fwd.valid;
  assign to_receiver.vc = fwd.vc;
  assign to_receiver.flit = fwd.flit;
  assign to_receiver.cost = fwd.cost;
  assign to_receiver.wake = fwd.wake;
  assign to_receiver.alive = fwd.alive;
  assign from_sender.credit = bwd.credit;
  assign from_sender.ready = bwd.ready;

endmodule
