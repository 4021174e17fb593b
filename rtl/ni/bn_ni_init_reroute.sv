// Initiator queue reroute after a mode change

module bn_ni_init_reroute
  import bn_pkg::*;
#(
    parameter int unsigned SLOTS = READ_SLOTS
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  node_t                   node_i,
    input  route_mode_e             mode_i,
    input  node_t                   dst_i,
    output logic        [TAG_W-1:0] entry_o,
    output logic                    active_o,
    output port_mask_t              adm_o,
    output port_e                   pick_o,
    output logic                    busy_o
);

  // A request accepted before the change carries the old mode's first hop. The sweep rewrites one
  // entry a cycle, in use or not, and injection stays held until it has passed them all.
  logic        [TAG_W-1:0] entry_q;
  logic                    active_q;
  route_mode_e             mode_q;

  // Route the swept entry
  bn_route u_route (
      .node   (node_i),
      .dst    (dst_i),
      .in_port(PORT_LOCAL),
      .mode   (mode_i),
      .adm    (adm_o),
      .pick   (pick_o)
  );

  // Sweep every entry once per change
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q   <= mode_i;
      active_q <= 1'b0;
      entry_q  <= '0;
    end else if (mode_i != mode_q) begin
      mode_q   <= mode_i;
      active_q <= 1'b1;
      entry_q  <= '0;
    end else if (active_q) begin
      entry_q <= entry_q + 1'b1;
      if (entry_q == TAG_W'(SLOTS - 1)) begin
        active_q <= 1'b0;
      end
    end
  end

  assign entry_o  = entry_q;
  assign active_o = active_q;
  assign busy_o   = active_q || (mode_i != mode_q);

endmodule
