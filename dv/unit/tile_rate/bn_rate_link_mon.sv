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
    input logic      rst_n,
    input link_fwd_t fwd,
    input link_bwd_t bwd
);

  localparam int unsigned LINK = GROUP * LENGTH * NUM_PORTS + TILE * NUM_PORTS + int'(PORT);

  bit open[NUM_VCS];
  bit started;
  int unsigned advertised[NUM_VCS];

  // Count the credits the far input returns from reset until the monitors start. With no flit
  // sent yet, every one of them advertises a free slot.
  always @(posedge clk) begin
    if (!rst_n) begin
      advertised = '{default: 0};
    end else if (!monitors_on) begin
      for (int v = 0; v < NUM_VCS; v++) advertised[v] += int'(bwd.credit[v]);
    end
  end

  // Sample at the edge that captures the flit at the far input
  always @(posedge clk) begin
    if (!monitors_on) begin
      open = '{default: 1'b0};
      started = 1'b0;
    end else begin
      if (!started && !EDGE) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (advertised[v] != DEPTH_HORIZ)
            fail($sformatf("tile %0d %s VC %0d: the far input advertised %0d slots after reset, expected %0d",
                           TILE, port_name(PORT), v, advertised[v], DEPTH_HORIZ));
        end
        if (TILE == 1)
          $display("%0t tile %0d %s: the far input advertised %0d %0d %0d %0d slots after reset",
                   $time, TILE, port_name(PORT), advertised[0], advertised[1], advertised[2],
                   advertised[3]);
      end
      started = 1'b1;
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
