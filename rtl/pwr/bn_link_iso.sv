// Link isolation at the router domain edge

module bn_link_iso
  import bn_pkg::*;
  import bn_top_pkg::*;
#(
    parameter bit          ROUTER_SENDS = 1'b1,
    // Copies of the isolation enable, each over an even share of the clamped half
    parameter int unsigned ISO_COPIES   = 1
) (
    input logic         [ISO_COPIES-1:0] iso_i,
    input logic                          on_i,
    input logic                          answer_i,
          bn_link_if.rx                  from_sender,
          bn_link_if.tx                  to_receiver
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
  assign fwd_raw.sleep = from_sender.sleep;
  assign bwd_raw.credit = to_receiver.credit;
  assign bwd_raw.ready = to_receiver.ready;
  assign bwd_raw.hold = to_receiver.hold;

  // Clamp the half that the router domain drives
  if (ROUTER_SENDS) begin : g_router_sends
    bn_iso_clamp #(
        .WIDTH  ($bits(link_fwd_t)),
        .ENABLES(ISO_COPIES)
    ) u_iso (
        .iso_en(iso_i),
        .d     (fwd_raw),
        .q     (fwd)
    );

    assign bwd = bwd_raw;
  end else begin : g_router_receives
    bn_iso_clamp #(
        .WIDTH  ($bits(link_bwd_t)),
        .ENABLES(ISO_COPIES)
    ) u_iso (
        .iso_en(iso_i),
        .d     (bwd_raw),
        .q     (bwd)
    );

    assign fwd = fwd_raw;
  end

  // Pass both halves on
  // The router domain's own power flags are replaced by the always-on ones (on_i is alive or
  // ready, answer_i is sleep or hold), so an abort in the isolate step never drops them.
  assign to_receiver.valid = fwd.valid;
  assign to_receiver.vc = fwd.vc;
  assign to_receiver.flit = fwd.flit;
  assign to_receiver.cost = fwd.cost;
  assign to_receiver.wake = fwd.wake;
  assign from_sender.credit = bwd.credit;

  if (ROUTER_SENDS) begin : g_sender_flags
    assign to_receiver.alive = on_i;
    assign to_receiver.sleep = answer_i;
    assign from_sender.ready = bwd.ready;
    assign from_sender.hold  = bwd.hold;

    logic unused_flags;
    assign unused_flags = fwd.alive ^ fwd.sleep;
  end else begin : g_receiver_flags
    assign to_receiver.alive = fwd.alive;
    assign to_receiver.sleep = fwd.sleep;
    assign from_sender.ready = on_i;
    assign from_sender.hold  = answer_i;

    logic unused_flags;
    assign unused_flags = bwd.ready ^ bwd.hold;
  end

endmodule
