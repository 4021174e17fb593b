// Monitor of one horizontal tile output

module bn_rate_link_mon
  import bn_pkg::*;
  import bn_top_pkg::*;
  import bn_rate_pkg::*;
#(
    parameter int unsigned GROUP = 0,
    parameter int unsigned TILE = 0,
    parameter port_e PORT = PORT_EAST,
    parameter bit EDGE = 1'b0
) (
    input logic      clk,
    input link_fwd_t fwd
);

  localparam int unsigned LINK = GROUP * LENGTH * NUM_PORTS + TILE * NUM_PORTS + int'(PORT);

  bit open[NUM_VCS];

  // Sample at the edge that captures the flit at the far input
  always @(posedge clk) begin
    if (!monitors_on) begin
      open = '{default: 1'b0};
    end else begin
      if (window_open[LINK]) begin
        window_cycles[LINK]++;
        if (fwd.valid && fwd.vc == VC_REQ0) window_flits[LINK]++;
      end
      if (fwd.valid) begin
        flit_t flit;
        hdr_t  hdr;
        flit = fwd.flit;
        hdr  = hdr_t'(flit.payload);
        link_flits[LINK]++;
        link_last[LINK] = $time;
        if (EDGE)
          fail($sformatf("tile %0d of group %0d sent a flit on its %s edge port", TILE, GROUP,
                         port_name(PORT)));

        // Flits of one packet are contiguous on their VC
        if (flit.head == open[fwd.vc])
          fail($sformatf("tile %0d %s VC %0d: %s flit %s a packet", TILE, port_name(PORT), fwd.vc,
                         flit.head ? "head" : "body", flit.head ? "inside" : "outside"));
        open[fwd.vc] = !flit.tail;
        if (flit.poison) fail($sformatf("tile %0d %s: poisoned flit", TILE, port_name(PORT)));

        // Each packet type keeps to its VCs
        if (flit.head) begin
          if ((hdr.ptype == PKT_RD_REQ && fwd.vc != VC_REQ1) ||
              (hdr.ptype == PKT_WR_REQ && fwd.vc != VC_REQ0) ||
              (hdr.ptype inside {PKT_RD_RSP, PKT_WR_RSP} && !fwd.vc[1]))
            fail($sformatf("tile %0d %s: packet type %0d on VC %0d", TILE, port_name(PORT),
                           hdr.ptype, fwd.vc));
          if (log_heads) sightings.push_back('{$time, GROUP, TILE, PORT, fwd.vc, hdr});
        end
      end
    end
  end

endmodule
