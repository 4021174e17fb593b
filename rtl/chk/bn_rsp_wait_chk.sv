// Response wait checks

module bn_rsp_wait_chk
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X     = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y     = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z     = MESH_Z_DEFAULT,
    // Terms of the per-router bound: pipeline, longest response packet and credit loops
    parameter int unsigned PIPE       = 3,
    parameter int unsigned MAX_FLITS  = 9,
    parameter int unsigned LOOP_HORIZ = 5,
    parameter int unsigned LOOP_VERT  = 8,
    parameter int unsigned LINK_BOUND = 9
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 tile_rst_n,
    input logic                                 link_rst_n,
    input node_t                                node,
    // Router ports by port number; input 0 is the target NI, output 0 the initiator
    input logic       [NUM_PORTS-1:0]           in_valid,
    input logic       [NUM_PORTS-1:0][VC_W-1:0] in_vc,
    input flit_t      [NUM_PORTS-1:0]           in_flit,
    input logic       [NUM_PORTS-1:0]           out_valid,
    input logic       [NUM_PORTS-1:0][VC_W-1:0] out_vc,
    input flit_t      [NUM_PORTS-1:0]           out_flit,
    // What the proofs hold fixed: power, link sessions and the NIs
    input pwr_state_e                           pwr_state,
    input logic                                 sleep,
    input port_mask_t                           present,
    input port_mask_t                           link_up,
    input port_mask_t                           far_sleep,
    input port_mask_t                           far_hold,
    input logic                                 ni_alive
);

  // Shared rule table of the run; the tiles are separate models
  import "DPI-C" function void bn_chk_count(input string rule);
  import "DPI-C" function longint unsigned bn_chk_total(input string rule);

  typedef struct {
    logic [FLIT_DATA_W-1:0] key;
    longint unsigned        cycle;
    longint unsigned        disturbed;
    longint unsigned        requests;
    int unsigned            ahead;
    longint unsigned        late[NUM_PORTS];
    longint unsigned        behind;
  } arrival_t;

  // Compare heads without the route fields, which each router rewrites
  function automatic logic [FLIT_DATA_W-1:0] head_key(input logic [FLIT_DATA_W-1:0] payload);
    hdr_t hdr;
    hdr = hdr_t'(payload);
    hdr.adm = '0;
    hdr.pick = PORT_LOCAL;
    return FLIT_DATA_W'(hdr);
  endfunction

  function automatic bit vertical(input int unsigned port);
    return (port == int'(PORT_UP)) || (port == int'(PORT_DOWN));
  endfunction

  // Bound of a head that came in on one port and left on another, behind heads of its own VC
  // The Local output also takes responses from the Local input, because a tile may address its
  // own slice.
  function automatic int unsigned router_bound(input int unsigned in_port,
                                               input int unsigned out_port,
                                               input int unsigned ahead, input int unsigned linked);
    int unsigned depth;
    int unsigned loop;
    int unsigned senders;
    depth = (in_port == int'(PORT_LOCAL)) ? DEPTH_LOCAL :
        vertical(in_port) ? DEPTH_VERT : DEPTH_HORIZ;
    loop = vertical(out_port) ? LOOP_VERT : LOOP_HORIZ;
    senders = (out_port == int'(PORT_LOCAL)) ? linked + 1 : linked;
    return PIPE + depth - 1 + (ahead + 1) * ((2 * senders + 1) * (MAX_FLITS + 1) + loop);
  endfunction

  function automatic int unsigned larger(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Keep a run-wide largest value in the shared table, which only counts up
  function automatic void raise_largest(input string rule, input int unsigned value);
    while (bn_chk_total(rule) < longint'(value)) bn_chk_count(rule);
  endfunction

  function automatic int unsigned distance(input int unsigned a, input int unsigned b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Largest router term anywhere on the rest of a route: vertical input, a full VC ahead and the
  // most linked neighbors a router of this mesh has
  function automatic int unsigned neighbors_most();
    return ((MESH_X > 2) ? 2 : MESH_X - 1) + ((MESH_Y > 2) ? 2 : MESH_Y - 1)
        + ((MESH_Z > 2) ? 2 : MESH_Z - 1);
  endfunction

  localparam int unsigned LATER_BOUND = larger(
      router_bound(
          PORT_UP, PORT_UP, DEPTH_VERT - 1, neighbors_most()
      ),
      router_bound(
          PORT_UP, PORT_LOCAL, DEPTH_VERT - 1, neighbors_most())
  );

  // Mark every cycle that the proofs leave out, in every tile
  logic disturbed;

  always_comb begin
    disturbed = !rst_n || !tile_rst_n || !link_rst_n || sleep || !ni_alive
        || (pwr_state == PWR_OFF) || (pwr_state == PWR_WAKING);
    if (((~link_up | far_sleep | far_hold) & present) != '0) disturbed = 1'b1;
  end

  always @(posedge clk) begin
    if (disturbed) bn_chk_count("rsp_wait_disturbed");
  end

  // Count the request flits that leave this router
  // The router term holds only while responses alone use the switch, so a wait during which a
  // request crossed the router is measured and counted but not judged against the bound.
  longint unsigned requests_q;

  // Count the cycles each output's response VCs wait for flits that arrive late
  // The router term takes every sender of an open packet to be eager, which an upstream router
  // or a drifting link pair is not. An output VC waits on its sender once every flit of its
  // packet that has arrived has also left, and it keeps waiting until the next one leaves. Those
  // cycles are the sender's, so they are added to the bound of a head that waits on the output.
  int unsigned held[NUM_PORTS][2];
  logic owned[NUM_PORTS][2];
  int unsigned owner_port[NUM_PORTS][2];
  int unsigned owner_vc[NUM_PORTS][2];
  logic starved[NUM_PORTS][2];
  longint unsigned late_q[NUM_PORTS];

  // Count the cycles in which each input VC is stuck behind a packet that has left
  // The input keeps each VC in order, so a head waits behind the rest of an earlier packet whose
  // head already went to another output, and those flits leave at that output's pace. The router
  // term allows them one cycle each (D - 1), so every cycle in which such a packet holds the front
  // of the VC and sends nothing is added to the bound of each head waiting behind it.
  longint unsigned behind_q[NUM_PORTS][2];

  // Follow each response head from its input to its output
  arrival_t waiting[NUM_PORTS][2][$];
  longint unsigned cycle_q;
  logic started;

  // Judge nothing before the first reset, so that a run from random state starts clean
  initial begin
    cycle_q = 0;
    started = 1'b0;
    requests_q = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      late_q[p] = 0;
      behind_q[p][0] = 0;
      behind_q[p][1] = 0;
    end
  end

  always @(posedge clk) begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (out_valid[o] && !out_vc[o][1]) requests_q = requests_q + 1;
    end
    cycle_q <= cycle_q + 1;
    if (!rst_n) started <= 1'b1;
    if (!rst_n || !started) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        waiting[p][0].delete();
        waiting[p][1].delete();
        for (int c = 0; c < 2; c++) begin
          held[p][c] = 0;
          owned[p][c] = 1'b0;
          starved[p][c] = 1'b0;
        end
      end
    end else begin
      // Count the inputs whose front packet has left its head and stands still
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int w = 0; w < 2; w++) begin
          if (owned[o][w] && waiting[owner_port[o][w]][owner_vc[o][w]].size() != 0
              && !(out_valid[o] && out_vc[o] == {1'b1, 1'(w)} && !out_flit[o].head)) begin
            behind_q[owner_port[o][w]][owner_vc[o][w]]++;
          end
        end
      end

      // Follow the body flits of the packets that own an output VC
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (out_valid[o] && out_vc[o][1] && !out_flit[o].head) begin
          logic w;
          w = out_vc[o][0];
          if (owned[o][w] && held[owner_port[o][w]][owner_vc[o][w]] != 0) begin
            held[owner_port[o][w]][owner_vc[o][w]]--;
          end
          if (out_flit[o].tail) owned[o][w] = 1'b0;
          starved[o][w] = 1'b0;
        end
      end

      // Match each leaving head to the oldest head of its kind at the front of an input VC
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (out_valid[o] && out_vc[o][1] && out_flit[o].head) begin
          logic [FLIT_DATA_W-1:0] key;
          int found_port;
          logic found_vc;
          key = head_key(out_flit[o].payload);
          found_port = -1;
          found_vc = 1'b0;
          for (int p = 0; p < NUM_PORTS; p++) begin
            for (int c = 0; c < 2; c++) begin
              if (waiting[p][c].size() != 0 && waiting[p][c][0].key == key) begin
                if (found_port < 0 || waiting[p][c][0].cycle
                    < waiting[found_port][found_vc][0].cycle) begin
                  found_port = p;
                  found_vc   = 1'(c);
                end
              end
            end
          end
          starved[o][out_vc[o][0]] = 1'b0;
          owned[o][out_vc[o][0]]   = 1'b0;
          if (found_port < 0) begin : g_unmatched
            $error("bn_rsp_wait_chk %m: response head left on port %0d without arriving", o);
          end else begin : g_matched
            arrival_t arrived;
            hdr_t hdr;
            int unsigned wait_cycles;
            int unsigned late;
            int unsigned behind;
            int unsigned term;
            int unsigned bound;
            arrived = waiting[found_port][found_vc].pop_front();
            hdr = hdr_t'(out_flit[o].payload);
            wait_cycles = int'(cycle_q - arrived.cycle);
            late = int'(late_q[o] - arrived.late[o]);
            behind = int'(behind_q[found_port][found_vc] - arrived.behind);

            // Take the packet's flits off its input VC while it owns the output VC
            if (held[found_port][found_vc] != 0) held[found_port][found_vc]--;
            if (!out_flit[o].tail) begin
              owned[o][out_vc[o][0]] = 1'b1;
              owner_port[o][out_vc[o][0]] = 32'(found_port);
              owner_vc[o][out_vc[o][0]] = 32'(found_vc);
            end

            // Give this router its own term and every later router and link pair its largest
            term = router_bound(found_port, o, arrived.ahead, $countones(present));
            bound = term + late + behind + LINK_BOUND * distance(hdr.dst.z, node.z) +
                LATER_BOUND * (distance(hdr.dst.x, node.x) + distance(hdr.dst.y, node.y) +
                               distance(hdr.dst.z, node.z));
            if (bn_chk_total("rsp_wait_disturbed") == arrived.disturbed) begin
              bn_chk_count("rsp_wait_judged");
              raise_largest("rsp_wait_largest", wait_cycles);
              raise_largest("rsp_wait_share", (100 * wait_cycles + term - 1) / term);
              if (arrived.ahead == 0) raise_largest("rsp_wait_largest_alone", wait_cycles);
              if (wait_cycles > term) bn_chk_count("rsp_wait_over_term");
              if (late != 0) begin
                bn_chk_count("rsp_wait_late");
                raise_largest("rsp_wait_late_largest", late);
              end
              if (behind != 0) begin
                bn_chk_count("rsp_wait_behind");
                raise_largest("rsp_wait_behind_largest", behind);
              end
              if (requests_q != arrived.requests) begin
                bn_chk_count("rsp_wait_mixed");
                if (wait_cycles > bound) bn_chk_count("rsp_wait_mixed_over");
              end
              a_rsp_wait :
              assert (requests_q != arrived.requests || wait_cycles <= bound)
              else
                $error(
                    "bn_rsp_wait_chk %m: response head from port %0d to %0d waited %0d, bound %0d",
                    found_port,
                    o,
                    wait_cycles,
                    bound
                );
            end
          end
        end
      end

      // Count the cycles in which an owned output VC waits on its sender
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int w = 0; w < 2; w++) begin
          if (starved[o][w]) late_q[o] = late_q[o] + 1;
        end
      end

      // Record arriving heads
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (in_valid[p] && in_vc[p][1] && in_flit[p].head) begin
          arrival_t arrived;
          arrived.key = head_key(in_flit[p].payload);
          arrived.cycle = cycle_q;
          arrived.disturbed = bn_chk_total("rsp_wait_disturbed");
          arrived.requests = requests_q;
          arrived.ahead = waiting[p][in_vc[p][0]].size();
          arrived.late = late_q;
          arrived.behind = behind_q[p][in_vc[p][0]];
          waiting[p][in_vc[p][0]].push_back(arrived);
        end
      end

      // Count the arriving flits, and drop those of an input whose link is down
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (in_valid[p] && in_vc[p][1]) held[p][in_vc[p][0]]++;
        if (p != int'(PORT_LOCAL) && present[p] && !link_up[p]) begin
          held[p][0] = 0;
          held[p][1] = 0;
        end
      end

      // Mark the owned output VCs none of whose arrived flits is still inside
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int w = 0; w < 2; w++) begin
          if (owned[o][w] && held[owner_port[o][w]][owner_vc[o][w]] == 0) starved[o][w] = 1'b1;
        end
      end
    end
  end

  // Report the largest wait of the run once, from whichever checker ends first
  final begin
    if (bn_chk_total("rsp_wait_reported") == 0) begin
      bn_chk_count("rsp_wait_reported");
      $display("bn_rsp_wait_chk: %0d response heads judged, largest wait %0d cycles", bn_chk_total(
               "rsp_wait_judged"), bn_chk_total("rsp_wait_largest"));
      $display("bn_rsp_wait_chk: largest wait %0d cycles with no head ahead in its VC",
               bn_chk_total("rsp_wait_largest_alone"));
      $display("bn_rsp_wait_chk: largest wait %0d%% of its router term, %0d heads over it",
               bn_chk_total("rsp_wait_share"), bn_chk_total("rsp_wait_over_term"));
      $display(
          "bn_rsp_wait_chk: %0d heads waited while requests crossed the router, %0d over the bound",
          bn_chk_total("rsp_wait_mixed"), bn_chk_total("rsp_wait_mixed_over"));
      $display(
          "bn_rsp_wait_chk: %0d heads waited on an output that waited for late flits, up to %0d cycles",
          bn_chk_total("rsp_wait_late"), bn_chk_total("rsp_wait_late_largest"));
      $display(
          "bn_rsp_wait_chk: %0d heads waited behind a packet whose head had left, up to %0d cycles",
          bn_chk_total("rsp_wait_behind"), bn_chk_total("rsp_wait_behind_largest"));
    end
  end

endmodule
