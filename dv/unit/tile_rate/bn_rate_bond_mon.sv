// Monitor of one vertical link at the bond

module bn_rate_bond_mon
  import bn_pkg::*;
  import bn_rate_pkg::*;
#(
    parameter int unsigned GROUP = 1,
    parameter int unsigned TILE = 0,
    parameter port_e PORT = PORT_UP
) (
    input logic      send_clk,
    input logic      receive_clk,
    input bond_fwd_t fwd,
    input bond_bwd_t bwd
);

  localparam int unsigned LINK = GROUP * LENGTH * NUM_PORTS + TILE * NUM_PORTS + int'(PORT);

  time written[VLINK_FIFO_DEPTH];
  logic [VLINK_PTR_W-1:0] wptr_last;
  logic [VLINK_PTR_W-1:0] rptr_last;
  vlink_entry_t entry_last;
  bit send_started;
  bit receive_started;
  bit open[NUM_VCS];

  function automatic logic [VLINK_PTR_W-1:0] binary(logic [VLINK_PTR_W-1:0] gray);
    logic [VLINK_PTR_W-1:0] value;
    value[VLINK_PTR_W-1] = gray[VLINK_PTR_W-1];
    for (int i = VLINK_PTR_W - 2; i >= 0; i--) value[i] = value[i+1] ^ gray[i];
    return value;
  endfunction

  function automatic int unsigned slot(logic [VLINK_PTR_W-1:0] gray);
    return int'(binary(gray)) % VLINK_FIFO_DEPTH;
  endfunction

  // Time each FIFO write at the sender's edge after it, as for a horizontal output register
  always @(posedge send_clk) begin
    if (!monitors_on) begin
      send_started = 1'b0;
    end else begin
      if (send_started && fwd.wptr_gray != wptr_last) begin
        logic [VLINK_PTR_W-1:0] step;
        step = binary(fwd.wptr_gray) - binary(wptr_last);
        if (step != 1)
          fail($sformatf("tile %0d %s: write pointer moved by %0d", TILE, port_name(PORT), step));
        written[slot(wptr_last)] = $time;
      end
      wptr_last = fwd.wptr_gray;
      send_started = 1'b1;
    end
  end

  // Take each entry as the receiver reads it. The entry seen at one edge is the one the read
  // pointer selected then, and it was read at that edge if the pointer has moved by the next.
  always @(posedge receive_clk) begin
    bit read_flit;
    read_flit = 1'b0;
    if (!monitors_on) begin
      receive_started = 1'b0;
      open = '{default: 1'b0};
    end else begin
      // Check the slots the far input lent in this session before any flit was sent
      if (!receive_started) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (binary(bwd.credit_gray[v]) != DEPTH_VERT)
            fail($sformatf("tile %0d %s VC %0d: the far input lent %0d slots after reset, expected %0d",
                           TILE, port_name(PORT), v, binary(bwd.credit_gray[v]), DEPTH_VERT));
        end
        $display("%0t tile %0d %s: the far input lent %0d %0d %0d %0d slots after reset", $time,
                 TILE, port_name(PORT), binary(bwd.credit_gray[0]), binary(bwd.credit_gray[1]),
                 binary(bwd.credit_gray[2]), binary(bwd.credit_gray[3]));
      end
      if (receive_started && bwd.rptr_gray != rptr_last) begin
        logic [VLINK_PTR_W-1:0] step;
        step = binary(bwd.rptr_gray) - binary(rptr_last);
        if (step != 1)
          fail($sformatf("tile %0d %s: read pointer moved by %0d", TILE, port_name(PORT), step));
        if (entry_last.flit_valid) begin
          flit_t flit;
          hdr_t  hdr;
          flit = entry_last.flit;
          hdr  = hdr_t'(flit.payload);
          read_flit = entry_last.vc == VC_REQ0;
          link_flits[LINK]++;
          link_last[LINK] = $time;
          if (flit.head == open[entry_last.vc])
            fail($sformatf("tile %0d %s VC %0d: %s flit %s a packet", TILE, port_name(PORT),
                           entry_last.vc, flit.head ? "head" : "body",
                           flit.head ? "inside" : "outside"));
          open[entry_last.vc] = !flit.tail;
          if (flit.poison) fail($sformatf("tile %0d %s: poisoned flit", TILE, port_name(PORT)));
          if (flit.head) begin
            if ((hdr.ptype == PKT_RD_REQ && entry_last.vc != VC_REQ1) ||
                (hdr.ptype == PKT_WR_REQ && entry_last.vc != VC_REQ0) ||
                (hdr.ptype inside {PKT_RD_RSP, PKT_WR_RSP} && !entry_last.vc[1]))
              fail($sformatf("tile %0d %s: packet type %0d on VC %0d", TILE, port_name(PORT),
                             hdr.ptype, entry_last.vc));
            if (log_heads)
              sightings.push_back('{
                  written[slot(rptr_last)],
                  GROUP,
                  TILE,
                  PORT,
                  entry_last.vc,
                  hdr
              });
          end
        end
      end
      if (window_open[LINK]) begin
        window_cycles[LINK]++;
        if (read_flit) window_flits[LINK]++;
      end
      rptr_last = bwd.rptr_gray;
      entry_last = fwd.entry;
      receive_started = 1'b1;
    end
  end

endmodule
