// Router testbench

module tb_router;
  import bn_pkg::*;
  import bn_router_pkg::*;
  import bn_route_model_pkg::*;
  import bn_cost_model_pkg::*;
  import bn_dv_pkg::*;

  localparam int NUM_LINKS = 8;
  localparam int MAX_ERRORS_SHOWN = 20;

  // A real upstream router adds a credit, then needs S1, S2 and its output register.
  localparam int SENDER_LAG = 2;

  // A real downstream router frees a slot in S1 and registers the credit once.
  localparam int RETURN_DELAY = 2;

  // A neighbor entry reaches the rank five cycles after it is driven; allow some margin
  localparam int COST_GUARD = 12;
  localparam int COST_QUIET = 300;

  // Packet record
  class packet;
    int unsigned serial;
    int          link;
    int          in_vc;
    int          ordinal;
    port_e       in_port;
    node_t       dst;
    port_mask_t  adm;
    port_e       pick;
    bit          ordered;
    flit_t       flits     [$];
    int          sent;
    int          out_link;
    int          next_flit;
    longint      head_in;
    longint      head_out;
    bit          cost_judged;
    port_e       cost_expect;
  endclass

  // Link numbering: 0 and 1 are the Local halves, then one link per mesh direction
  function automatic port_e link_port(int link);
    return (link < 2) ? PORT_LOCAL : port_e'(link - 1);
  endfunction

  function automatic logic [NUM_VCS-1:0] link_vcs(int link);
    if (link == 0) return 4'b0011;
    if (link == 1) return 4'b1100;
    return 4'b1111;
  endfunction

  function automatic int in_link_depth(int link);
    return (link < 2) ? DEPTH_LOCAL : in_depth(link_port(link));
  endfunction

  function automatic int out_link_depth(int link);
    return (link < 2) ? DEPTH_EJECT : out_depth(link_port(link));
  endfunction

  function automatic string link_name(int link);
    if (link == 0) return "local-req";
    if (link == 1) return "local-rsp";
    return port_name(link_port(link));
  endfunction

  // Run settings
  string                      test_name;
  route_mode_e                mode;
  sel_mode_e                  sel;
  node_t                      node;
  int unsigned                packets_per_link;
  int unsigned                rate;
  int unsigned                stall;
  int unsigned                max_cycles;
  bn_rand                     rng;

  // Design under test
  logic                       clk;
  logic                       rst_n;
  cfg_t                       cfg;
  logic                       idle;
  logic        [ROUTED_W-1:0] routed;

  bn_link_if in_if[NUM_LINKS] ();
  bn_link_if out_if[NUM_LINKS] ();

  bn_router #(
      .VERT_CREDIT_UNREG(1'b1)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_i      (node),
      .cfg_i       (cfg),
      .from_ni_init(in_if[0]),
      .from_ni_tgt (in_if[1]),
      .to_ni_tgt   (out_if[0]),
      .to_ni_init  (out_if[1]),
      .in_east     (in_if[2]),
      .in_west     (in_if[3]),
      .in_north    (in_if[4]),
      .in_south    (in_if[5]),
      .in_up       (in_if[6]),
      .in_down     (in_if[7]),
      .out_east    (out_if[2]),
      .out_west    (out_if[3]),
      .out_north   (out_if[4]),
      .out_south   (out_if[5]),
      .out_up      (out_if[6]),
      .out_down    (out_if[7]),
      .routed_o    (routed),
      .drained_o   (),
      .idle_o      (idle)
  );

  // Testbench side of every link
  logic  [NUM_LINKS-1:0]                            drv_valid;
  logic  [NUM_LINKS-1:0][   VC_W-1:0]               drv_vc;
  flit_t [NUM_LINKS-1:0]                            drv_flit;
  logic  [NUM_LINKS-1:0][NUM_VCS-1:0]               in_credit;
  logic  [NUM_LINKS-1:0]                            mon_valid;
  logic  [NUM_LINKS-1:0][   VC_W-1:0]               mon_vc;
  flit_t [NUM_LINKS-1:0]                            mon_flit;
  logic  [NUM_LINKS-1:0][NUM_VCS-1:0]               drv_credit;
  logic  [NUM_LINKS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] rx_unreturned;
  logic  [NUM_LINKS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] in_occupancy;
  cost_msg_t [NUM_LINKS-1:0]                        drv_cost;
  cost_msg_t [NUM_LINKS-1:0]                        mon_cost;
  cost_msg_t [NUM_LINKS-1:0]                        cost_vert_q = '0;

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    assign in_if[l].valid   = drv_valid[l];
    assign in_if[l].vc      = drv_vc[l];
    assign in_if[l].flit    = drv_flit[l];
    assign in_if[l].cost    = drv_cost[l];
    assign mon_cost[l]      = out_if[l].cost;
    assign in_if[l].wake    = 1'b0;
    assign in_if[l].alive   = 1'b1;
    assign in_if[l].sleep   = 1'b0;
    assign out_if[l].hold   = 1'b0;
    assign in_credit[l]     = in_if[l].credit;
    assign mon_valid[l]     = out_if[l].valid;
    assign mon_vc[l]        = out_if[l].vc;
    assign mon_flit[l]      = out_if[l].flit;
    assign out_if[l].credit = drv_credit[l];
    assign out_if[l].ready  = 1'b1;

    // Link protocol on both sides of the router
    bn_link_chk #(
        .DEPTH        (in_link_depth(l)),
        .VC_USED      (link_vcs(l)),
        .HAS_OCCUPANCY(1'b1)
    ) u_in_chk (
        .clk      (clk),
        .rst_n    (rst_n),
        .valid    (in_if[l].valid),
        .vc       (in_if[l].vc),
        .flit     (in_if[l].flit),
        .credit   (in_if[l].credit),
        .occupancy(in_occupancy[l])
    );

    bn_link_chk #(
        .DEPTH        (out_link_depth(l)),
        .VC_USED      (link_vcs(l)),
        .HAS_OCCUPANCY(1'b1)
    ) u_out_chk (
        .clk      (clk),
        .rst_n    (rst_n),
        .valid    (out_if[l].valid),
        .vc       (out_if[l].vc),
        .flit     (out_if[l].flit),
        .credit   (out_if[l].credit),
        .occupancy(rx_unreturned[l])
    );
  end

  // Slots the router has not yet handed back to the testbench senders
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_local_occupancy
    logic [CREDIT_W-1:0] held;
    assign held = dut.g_in[0].g_local.u_inport.count_q[v] + dut.g_in[0].g_local.u_inport.owed_q[v];
    assign in_occupancy[0][v] = link_vcs(0) [v] ? held : '0;
    assign in_occupancy[1][v] = link_vcs(1) [v] ? held : '0;
  end

  // An Up or Down input returns its credit in the cycle that frees the slot, so that slot is
  // already counted as returning on the link
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port_occupancy
    localparam bit CREDIT_REG = !((p == PORT_UP) || (p == PORT_DOWN));

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign in_occupancy[p+1][v] = dut.g_in[p].g_link.u_inport.count_q[v]
          + dut.g_in[p].g_link.u_inport.owed_q[v]
          - (CREDIT_REG ? '0 : CREDIT_W'(in_credit[p+1][v]));
    end
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Scoreboard state
  packet       pkts               [int unsigned];
  packet       open_out           [NUM_LINKS]    [NUM_VCS];
  packet       cur_in             [NUM_LINKS]    [NUM_VCS];
  int          credits            [NUM_LINKS]    [NUM_VCS];
  longint      credit_arrivals    [NUM_LINKS]    [NUM_VCS] [$];
  longint      credit_due         [NUM_LINKS]    [NUM_VCS] [$];
  int          owed               [NUM_LINKS]    [NUM_VCS];
  int          unreturned         [NUM_LINKS]    [NUM_VCS];
  longint      stall_until        [NUM_LINKS]    [NUM_VCS];
  int          ordinal_next       [NUM_LINKS]    [NUM_VCS];
  int          ordinal_done       [NUM_LINKS]    [NUM_VCS];
  bit          head_seen          [longint];
  int unsigned quota              [NUM_LINKS];
  bit          force_dst_en       [NUM_LINKS];
  node_t       force_dst          [NUM_LINKS];
  int          force_vc           [NUM_LINKS];
  bit          one_at_a_time;
  int unsigned next_serial;
  int unsigned delivered;
  int unsigned flits_in;
  int unsigned flits_out;
  int unsigned in_router;
  int unsigned adaptive_heads;
  int unsigned off_pick_heads;
  int unsigned errors;
  longint      cycle;
  longint      last_latency;
  longint      lat_min;
  longint      lat_max;
  longint      lat_sum;
  int unsigned lat_count;
  int          credit_total       [NUM_PORTS]    [NUM_VCS];
  int          sent_total         [NUM_PORTS]    [NUM_VCS];
  int          credit_hist        [longint];
  int          sent_hist          [longint];
  int unsigned selections_checked;

  // Neighbor cost tables, the router's copies of them, and the table the router sends
  bn_cost_table cost_model;
  bit           drive_costs;
  int unsigned  neighbor_cost [NUM_PORTS][NUM_NODES];
  int unsigned  cost_queue    [NUM_PORTS][$];
  longint       cost_changed;
  longint       cost_start;
  int           cost_received [NUM_NODES];
  int unsigned  cost_sends;
  int unsigned  cost_quiet;
  int unsigned  cost_checked;
  int unsigned  cost_off_pick;
  int unsigned  cost_skipped;
  longint      stream_first;
  longint      stream_last;
  int unsigned stream_flits;
  int          stream_link;

  function automatic void report_error(input string text);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  // Output credits the router holds during cycle t, rebuilt from the link wires
  // A credit counts from the cycle after its pulse, and a flit from the cycle after it won S1,
  // which is two cycles before it shows on the output.
  function automatic longint hist_key(input int port, input int vc, input longint at);
    return (longint'(port * NUM_VCS + vc) << 32) | (at & 64'hffff_ffff);
  endfunction

  function automatic int held_credits(input int port, input int vc, input longint t);
    int     returned;
    int     spent;
    longint sent_by;
    sent_by = t + 1;
    returned = credit_hist.exists(hist_key(port, vc, t - 1)) ?
        credit_hist[hist_key(port, vc, t-1)] : 0;
    spent = sent_hist.exists(hist_key(port, vc, sent_by)) ? sent_hist[hist_key(port, vc, sent_by)] :
        0;
    return returned - spent;
  endfunction

  // Buffer selection: the most free credits of the packet's kind, ties to the fixed pick
  function automatic void check_selection(input packet p, input port_e out_port);
    int score[NUM_PORTS];
    int best;
    best = -1;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (p.in_vc >= VC_RSP0) begin
        score[o] = held_credits(o, VC_RSP0, p.head_in) + held_credits(o, VC_RSP1, p.head_in);
      end else begin
        score[o] = held_credits(o, VC_REQ1, p.head_in);
      end
      if (p.adm[o] && score[o] > best) best = score[o];
    end
    selections_checked++;
    if (score[out_port] != best || (score[p.pick] == best && out_port != p.pick)) begin
      report_error($sformatf(
                   "packet %0d took %s with %0d credits, pick %s has %0d, best %0d",
                   p.serial,
                   port_name(
                       out_port
                   ),
                   score[out_port],
                   port_name(
                       p.pick
                   ),
                   score[p.pick],
                   best
                   ));
    end
  endfunction

  // Cost selection against the rank of the copies in force when the head arrived
  function automatic void check_cost_selection(input packet p, input port_e out_port);
    if (!p.cost_judged) begin
      cost_skipped++;
      return;
    end
    cost_checked++;
    if (out_port != p.pick) cost_off_pick++;
    if (out_port != p.cost_expect) begin
      report_error($sformatf(
                   "packet %0d to %s took %s of %s, cost selection expects %s (pick %s)",
                   p.serial, node_name(p.dst), port_name(out_port), mask_name(p.adm),
                   port_name(p.cost_expect), port_name(p.pick)));
    end
  endfunction

  // New neighbor tables: toward most destinations one minimal axis is clearly cheaper
  function automatic void shuffle_costs();
    for (int d = 0; d < NUM_NODES; d++) begin
      int unsigned favored;
      bit          level;
      favored = rng.range(0, 2);
      level   = rng.percent(20);
      for (int p = 1; p < NUM_PORTS; p++) begin
        int unsigned base;
        base = hop_count(node_step(node, port_e'(p)), node_t'(d));
        neighbor_cost[p][d] = (level || dim_of(port_e'(p)) == favored) ? base : base + 40;
        cost_queue[p].push_back(d);
      end
    end
  endfunction

  // Neighbors send one entry a cycle on each link, and the router's own entries are collected
  task automatic exchange_costs();
    bit busy;
    busy = 1'b0;
    for (int l = 0; l < NUM_LINKS; l++) begin
      cost_msg_t entry;
      port_e     port;
      entry = '0;
      port  = link_port(l);
      if (drive_costs && l >= 2 && cycle >= cost_start && cost_queue[port].size() != 0) begin
        int unsigned dst;
        dst         = cost_queue[port].pop_front();
        entry.valid = 1'b1;
        entry.dst   = node_t'(dst);
        entry.value = COST_W'(neighbor_cost[port][dst]);
        cost_model.neighbor_entry(port, dst, neighbor_cost[port][dst]);
        busy = 1'b1;
      end
      drv_cost[l] <= entry;
    end
    if (busy) cost_changed = cycle;

    if (mon_cost[2].valid) begin
      cost_sends++;
      cost_quiet = 0;
      cost_received[mon_cost[2].dst] = mon_cost[2].value;
      if (mon_cost[2].value == COST_NONE) report_error("router sent a cost of 255");
    end else begin
      cost_quiet++;
    end
    for (int l = 0; l < 2; l++) begin
      if (mon_cost[l].valid) report_error($sformatf("%s carries a cost entry", link_name(l)));
    end
    // Compare the horizontal links in the same cycle and Up and Down one cycle earlier, because the
    // router registers the entry toward a horizontal neighbor and the vertical link registers its own
    for (int l = 3; l < NUM_LINKS; l++) begin
      if ((link_port(l) == PORT_UP || link_port(l) == PORT_DOWN) ? cost_vert_q[l] !== mon_cost[2]
          : mon_cost[l] !== mon_cost[2]) begin
        report_error($sformatf("%s and E carry different cost entries", link_name(l)));
      end
    end
    cost_vert_q = mon_cost;
  endtask

  // Once traffic and the count have died down, the router's table follows its copies
  task automatic check_cost_table();
    int unsigned waited;
    int unsigned wrong;
    waited = 0;
    while (cost_quiet < COST_QUIET && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    wrong = 0;
    for (int d = 0; d < NUM_NODES; d++) begin
      if (cost_received[d] != int'(cost_model.value(d))) begin
        wrong++;
        report_error($sformatf("router table entry %s is %0d, expected %0d", node_name(node_t'(d)),
                               cost_received[d], cost_model.value(d)));
      end
    end
    $display("[%0d] router cost table: %0d entries sent, %0d of %0d wrong at rest", cycle,
             cost_sends, wrong, NUM_NODES);
  endtask

  // Manhattan distance
  function automatic int hops(input node_t from_node, input node_t to_node);
    int dx;
    int dy;
    int dz;
    dx = int'(from_node.x) - int'(to_node.x);
    dy = int'(from_node.y) - int'(to_node.y);
    dz = int'(from_node.z) - int'(to_node.z);
    return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy) + (dz < 0 ? -dz : dz);
  endfunction

  // Destination that can legally arrive through in_port
  function automatic node_t pick_dst(input port_e in_port);
    node_t upstream;
    node_t dst;
    upstream = node_step(node, in_port);
    for (int attempt = 0; attempt < 4000; attempt++) begin
      dst = node_t'(rng.next());
      if (in_port == PORT_LOCAL) begin
        if (dst != node || rng.percent(5)) return dst;
      end else if ((hops(
              upstream, dst
          ) == hops(
              node, dst
          ) + 1) && (model_adm(
              node, dst, in_port, mode
          ) != '0)) begin
        return dst;
      end
    end
    $fatal(1, "no legal destination through %s", port_name(in_port));
    return node;
  endfunction

  // Build one packet with route fields from the routing model
  function automatic packet new_packet(input int link, input int vc);
    packet      p;
    hdr_t       hdr;
    flit_t      flit;
    int         flits;
    pkt_e       ptype;
    port_mask_t adm;
    port_e      pick;

    p         = new();
    p.serial  = next_serial++;
    p.link    = link;
    p.in_vc   = vc;
    p.ordinal = ordinal_next[link][vc]++;
    p.in_port = link_port(link);
    p.dst     = force_dst_en[link] ? force_dst[link] : pick_dst(p.in_port);
    model_route(node, p.dst, p.in_port, mode, adm, pick);
    p.adm = adm;
    p.pick = pick;
    p.ordered = vc == VC_REQ0;
    p.head_in = -1;
    p.head_out = -1;

    case (vc)
      VC_REQ0: begin
        ptype = PKT_WR_REQ;
        flits = 1 + int'(rng.range(1, MAX_BEATS));
      end
      VC_REQ1: begin
        ptype = PKT_RD_REQ;
        flits = 1;
      end
      default: begin
        ptype = rng.percent(50) ? PKT_RD_RSP : PKT_WR_RSP;
        flits = (ptype == PKT_RD_RSP) ? 1 + int'(rng.range(1, MAX_BEATS)) : 1;
      end
    endcase

    // Random header with the serial in the address field
    hdr = hdr_t'(rng.data());
    hdr.rsvd = '0;
    hdr.ptype = ptype;
    hdr.dst = p.dst;
    hdr.adm = adm;
    hdr.pick = pick;
    hdr.ordered = p.ordered;
    hdr.len = AXI_LEN_W'(flits > 1 ? flits - 2 : 0);
    hdr.addr = p.serial;

    flit.head = 1'b1;
    flit.tail = flits == 1;
    flit.poison = 1'b0;
    flit.side = rng.next();
    flit.payload = hdr;
    p.flits.push_back(flit);

    for (int i = 1; i < flits; i++) begin
      flit.head = 1'b0;
      flit.tail = i == flits - 1;
      flit.poison = 1'b0;
      flit.side = rng.next();
      flit.payload = rng.data();
      flit.payload[31:0] = p.serial;
      flit.payload[47:32] = 16'(i);
      p.flits.push_back(flit);
    end

    pkts[p.serial] = p;
    return p;
  endfunction

  // Expected flit after this router
  function automatic flit_t expected_flit(input packet p, input int index, input port_e out_port);
    flit_t      flit;
    hdr_t       hdr;
    node_t      next_node;
    port_e      next_in;
    port_mask_t next_adm;
    port_e      next_pick;
    flit = p.flits[index];
    if (index == 0) begin
      model_next_hop(node, out_port, p.dst, mode, next_node, next_in, next_adm, next_pick);
      hdr = hdr_t'(flit.payload);
      hdr.adm = next_adm;
      hdr.pick = next_pick;
      flit.payload = hdr;
    end
    return flit;
  endfunction

  // Check flits leaving the router
  task automatic watch_outputs();
    packet heads[$];
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (mon_valid[l]) begin
        int    vc;
        flit_t flit;
        packet p;
        port_e out_port;
        vc = int'(mon_vc[l]);
        flit = mon_flit[l];
        out_port = link_port(l);
        flits_out++;
        sent_total[out_port][vc]++;
        if (!link_vcs(l) [vc]) report_error($sformatf("%s carries VC %0d", link_name(l), vc));
        if (flit.head) begin
          hdr_t hdr;
          hdr = hdr_t'(flit.payload);
          if (open_out[l][vc] != null) begin
            report_error(
                $sformatf(
                "%s VC %0d head inside packet %0d", link_name(l), vc, open_out[l][vc].serial));
          end
          if (!pkts.exists(hdr.addr)) begin
            report_error($sformatf(
                         "%s VC %0d unknown or repeated packet %0d", link_name(l), vc, hdr.addr));
            open_out[l][vc] = null;
          end else begin
            p = pkts[hdr.addr];
            if (p.head_out >= 0) report_error($sformatf("packet %0d head left twice", p.serial));
            if (!p.adm[out_port]) begin
              report_error(
                  $sformatf(
                  "packet %0d took %s outside %s", p.serial, port_name(out_port), mask_name(p.adm)
                  ));
            end
            if ((p.ordered || mode == MODE_XYZ) && out_port != p.pick) begin
              report_error($sformatf(
                           "packet %0d took %s, fixed pick %s",
                           p.serial,
                           port_name(
                               out_port
                           ),
                           port_name(
                               p.pick
                           )
                           ));
            end
            if ((vc >= VC_RSP0) != (p.in_vc >= VC_RSP0) || (p.in_vc < VC_RSP0 && vc != p.in_vc))
            begin
              report_error($sformatf("packet %0d moved from VC %0d to VC %0d", p.serial, p.in_vc, vc
                           ));
            end
            if (!p.ordered && mode != MODE_XYZ && sel == SEL_BUFFER) begin
              check_selection(p, out_port);
            end
            if (!p.ordered && mode != MODE_XYZ && sel == SEL_COST) begin
              check_cost_selection(p, out_port);
            end
            if ($countones(p.adm) > 1 && !p.ordered) begin
              adaptive_heads++;
              if (out_port != p.pick) off_pick_heads++;
            end
            p.out_link = l;
            p.next_flit = 0;
            p.head_out = cycle;
            last_latency = cycle - p.head_in;
            lat_min = (lat_count == 0 || last_latency < lat_min) ? last_latency : lat_min;
            lat_max = (last_latency > lat_max) ? last_latency : lat_max;
            lat_sum += last_latency;
            lat_count++;
            heads.push_back(p);
            open_out[l][vc] = p;
          end
        end
        p = open_out[l][vc];
        if (p == null) begin
          if (!flit.head)
            report_error($sformatf("%s VC %0d body flit outside a packet", link_name(l), vc));
        end else begin
          if (p.next_flit >= p.flits.size()) begin
            report_error($sformatf("packet %0d has extra flits", p.serial));
          end else if (flit !== expected_flit(p, p.next_flit, link_port(p.out_link))) begin
            report_error($sformatf(
                         "packet %0d flit %0d differs on %s", p.serial, p.next_flit, link_name(l)));
          end
          p.next_flit++;
          if (flit.tail) begin
            if (p.next_flit != p.flits.size()) begin
              report_error(
                  $sformatf(
                  "packet %0d closed after %0d of %0d flits", p.serial, p.next_flit, p.flits.size()
                  ));
            end
            pkts.delete(p.serial);
            delivered++;
            open_out[l][vc] = null;
          end
        end
        if (l == stream_link) begin
          if (stream_flits == 0) stream_first = cycle;
          stream_last = cycle;
          stream_flits++;
        end

        // Hand the slot back after the downstream delay
        unreturned[l][vc]++;
        credit_due[l][vc].push_back(cycle + RETURN_DELAY - 1 + rng.range(0, stall));
      end
    end

    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) sent_hist[hist_key(o, v, cycle)] = sent_total[o][v];
    end

    // Heads leave each input VC in arrival order
    foreach (heads[i]) begin
      head_seen[(longint'(heads[i].link*NUM_VCS+heads[i].in_vc)<<32)|heads[i].ordinal] = 1;
    end
    foreach (heads[i]) begin
      int l;
      int v;
      l = heads[i].link;
      v = heads[i].in_vc;
      while (head_seen.exists(
          (longint'(l * NUM_VCS + v) << 32) | ordinal_done[l][v]
      )) begin
        head_seen.delete((longint'(l * NUM_VCS + v) << 32) | ordinal_done[l][v]);
        ordinal_done[l][v]++;
      end
      if (heads[i].ordinal >= ordinal_done[l][v]) begin
        report_error(
            $sformatf(
            "packet %0d overtook an older packet of %s VC %0d", heads[i].serial, link_name(l), v));
      end
    end
  endtask

  // Note when heads enter
  task automatic watch_inputs();
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (drv_valid[l]) begin
        flits_in++;
        if (drv_flit[l].head) begin
          hdr_t hdr;
          hdr = hdr_t'(drv_flit[l].payload);
          if (pkts.exists(hdr.addr)) begin
            packet p;
            p = pkts[hdr.addr];
            p.head_in = cycle;

            // Judge cost selection with the copies in force when the head arrives
            p.cost_judged = drive_costs && cycle > cost_changed + COST_GUARD;
            if (p.cost_judged) p.cost_expect = cost_select(p.adm, p.pick, cost_model.rank(p.dst));
          end
        end
      end
    end
  endtask

  // Downstream receivers return credits
  task automatic return_credits();
    for (int l = 0; l < NUM_LINKS; l++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        drv_credit[l][v] <= 1'b0;
        if (link_vcs(l) [v]) begin
          if (stall > 0 && stall_until[l][v] <= cycle && rng.permille(2)) begin
            stall_until[l][v] = cycle + rng.range(20, 20 * stall);
          end
          if (stall_until[l][v] <= cycle) begin
            for (int i = credit_due[l][v].size() - 1; i >= 0; i--) begin
              if (credit_due[l][v][i] <= cycle) begin
                credit_due[l][v].delete(i);
                owed[l][v]++;
              end
            end
          end
          if (owed[l][v] > 0) begin
            owed[l][v]--;
            unreturned[l][v]--;
            drv_credit[l][v] <= 1'b1;
            credit_total[link_port(l)][v]++;
          end
          rx_unreturned[l][v] <= CREDIT_W'(unreturned[l][v]);
        end else begin
          rx_unreturned[l][v] <= '0;
        end
      end
    end
  endtask

  task automatic record_credits();
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_hist[hist_key(o, v, cycle+1)] = credit_total[o][v];
      end
    end
  endtask

  // Upstream senders
  task automatic send_flits();
    for (int l = 0; l < NUM_LINKS; l++) begin
      int candidates[$];
      drv_valid[l] <= 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (in_credit[l][v]) credit_arrivals[l][v].push_back(cycle);
        while (credit_arrivals[l][v].size() > 0
               && credit_arrivals[l][v][0] + SENDER_LAG <= cycle) begin
          void'(credit_arrivals[l][v].pop_front());
          credits[l][v]++;
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (link_vcs(l) [v] && credits[l][v] > 0 && (force_vc[l] < 0 || force_vc[l] == v)) begin
          if (cur_in[l][v] != null) begin
            candidates.push_back(v);
          end else if (quota[l] > 0 && (!one_at_a_time || pkts.size() == 0)) begin
            candidates.push_back(v);
          end
        end
      end
      if (candidates.size() > 0 && rng.percent(rate)) begin
        int    v;
        packet p;
        v = candidates[rng.range(0, candidates.size()-1)];
        if (cur_in[l][v] == null) begin
          cur_in[l][v] = new_packet(l, v);
          quota[l]--;
        end
        p = cur_in[l][v];
        drv_valid[l] <= 1'b1;
        drv_vc[l] <= VC_W'(v);
        drv_flit[l] <= p.flits[p.sent];
        credits[l][v]--;
        p.sent++;
        if (p.sent == p.flits.size()) cur_in[l][v] = null;
      end
    end
  endtask

  // Clear testbench state with the design
  task automatic reset_state();
    drv_valid  <= '0;
    drv_credit <= '0;
    for (int l = 0; l < NUM_LINKS; l++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        credits[l][v] = 0;
        credit_arrivals[l][v].delete();
        credit_due[l][v].delete();
        owed[l][v] = link_vcs(l) [v] ? out_link_depth(l) : 0;
        unreturned[l][v] = owed[l][v];
        rx_unreturned[l][v] <= CREDIT_W'(owed[l][v]);
        stall_until[l][v] = 0;
        cur_in[l][v] = null;
        open_out[l][v] = null;
        ordinal_next[l][v] = 0;
        ordinal_done[l][v] = 0;
      end
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_total[o][v] = 0;
        sent_total[o][v]   = 0;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) cost_queue[p].delete();
    for (int l = 0; l < NUM_LINKS; l++) drv_cost[l] <= '0;
    foreach (cost_received[d]) cost_received[d] = -1;
    if (cost_model != null) cost_model.reset();
    if (drive_costs) shuffle_costs();
    cost_changed = cycle + 8;
    cost_start = cycle + 8;
    credit_hist.delete();
    sent_hist.delete();
    pkts.delete();
    head_seen.delete();
    flits_in  = 0;
    flits_out = 0;
    in_router = 0;
    cost_vert_q = '0;
  endtask

  // Per-cycle testbench work

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_state();
    end else begin
      if (idle && in_router > 0) report_error($sformatf("idle with %0d flits inside", in_router));
      watch_outputs();
      watch_inputs();
      in_router = flits_in - flits_out;
      return_credits();
      record_credits();
      send_flits();
      exchange_costs();
    end
    cycle++;
    if (cycle > longint'(max_cycles)) finish(1'b0, "watchdog expired");
  end

  task automatic finish(input bit pass, input string reason);
    if (pass && errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, (errors > 0 && pass) ? "errors reported" : reason);
      $fatal(1);
    end
  endtask

  // Wait until every started packet has left and the router is idle
  task automatic drain(input int unsigned limit);
    int unsigned waited;
    int unsigned left;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      left = 0;
      foreach (quota[l]) left += quota[l];
    end while ((left > 0 || pkts.size() > 0) && waited < limit);
    if (pkts.size() > 0 || left > 0) begin
      report_error($sformatf("%0d packets still inside, %0d not sent", pkts.size(), left));
      return;
    end
    // The cost unit keeps the router busy until its count has decayed and its table is sent
    waited = 0;
    while (!idle && waited < (drive_costs ? 1000 : 64)) begin
      @(posedge clk);
      waited++;
    end
    if (!idle) report_error("router not idle after traffic drained");
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
  endtask

  task automatic set_quota(input int unsigned count);
    for (int l = 0; l < NUM_LINKS; l++) begin
      quota[l] = count;
      force_dst_en[l] = 1'b0;
      force_vc[l] = -1;
    end
  endtask

  // One packet through the idle router
  task automatic one_packet(input int link, input int vc, input node_t dst, output longint latency);
    set_quota(0);
    force_dst_en[link] = 1'b1;
    force_dst[link] = dst;
    force_vc[link] = vc;
    quota[link] = 1;
    drain(200);
    latency = last_latency;
  endtask

  // Zero-load latency of one hop
  task automatic latency_case(input int link, input int vc, input node_t dst, input string name,
                              input int expect_cycles);
    longint latency;
    one_packet(link, vc, dst, latency);
    $display("[%0d] latency %-34s %0d cycles", cycle, name, latency);
    if (latency != longint'(expect_cycles)) begin
      report_error($sformatf("%s took %0d cycles, expected %0d", name, latency, expect_cycles));
    end
  endtask

  task automatic run_latency();
    node_t east;
    node_t west;
    node_t north;
    node_t south;
    node_t up;
    east = node;
    east.x = 2'd3;
    west = node;
    west.x = 2'd0;
    north = node;
    north.y = 2'd3;
    south = node;
    south.y = 2'd0;
    up = node;
    up.z = 2'd3;
    one_at_a_time = 1'b1;
    latency_case(3, VC_REQ1, east, "west to east", 3);
    latency_case(2, VC_REQ1, west, "east to west", 3);
    latency_case(5, VC_RSP0, north, "south to north", 3);
    latency_case(4, VC_RSP1, south, "north to south", 3);
    latency_case(0, VC_REQ1, east, "local to east", 3);
    latency_case(1, VC_RSP0, west, "local to west", 3);
    latency_case(3, VC_REQ1, node, "west to local", 3);
    latency_case(2, VC_RSP1, node, "east to local", 3);
    latency_case(7, VC_REQ1, up, "down to up", 3);
  endtask

  // One VC streaming at full rate
  task automatic run_stream(input int link, input int vc, input node_t dst, input int out_link,
                            input int unsigned count);
    longint span;
    set_quota(0);
    force_dst_en[link] = 1'b1;
    force_dst[link] = dst;
    force_vc[link] = vc;
    quota[link] = count;
    stream_link = out_link;
    stream_flits = 0;
    drain(20000);
    stream_link = -1;
    span = stream_last - stream_first + 1;
    $display("[%0d] stream %s VC %0d to %s: %0d flits in %0d cycles", cycle, link_name(link), vc,
             link_name(out_link), stream_flits, span);
    if (span != longint'(stream_flits)) begin
      report_error($sformatf("stream had %0d idle cycles", span - longint'(stream_flits)));
    end
  endtask

  // Random traffic on every input
  task automatic run_random();
    int unsigned total;
    int unsigned reported;
    set_quota(packets_per_link);
    total = packets_per_link * NUM_LINKS;
    reported = 0;

    // Reset with packets in every buffer, then start over
    if ($test$plusargs("reset_mid")) begin
      while (delivered < total / 3 && errors == 0) @(posedge clk);
      $display("[%0d] reset with %0d packets in flight", cycle, pkts.size());
      set_quota(0);
      apply_reset();
      delivered = 0;
      reported  = 0;
      set_quota(packets_per_link);
    end
    while (delivered < total && errors == 0) begin
      @(posedge clk);
      if (drive_costs && cycle % 1500 == 0) shuffle_costs();
      if (delivered >= reported + total / 10) begin
        reported = delivered;
        $display("[%0d] %0d of %0d packets delivered", cycle, delivered, total);
      end
    end
    drain(20000);
    $display("[%0d] %0d packets, %0d flits; head latency min %0d mean %0.1f max %0d", cycle,
             delivered, flits_out, lat_min, real'(lat_sum) / real'(lat_count), lat_max);
    $display("[%0d] adaptive heads %0d, %0d left the fixed pick, %0d selections checked", cycle,
             adaptive_heads, off_pick_heads, selections_checked);
    if (mode != MODE_XYZ && sel == SEL_BUFFER && adaptive_heads >= 100 && off_pick_heads == 0) begin
      report_error("buffer selection never left the fixed pick");
    end
    if (drive_costs) begin
      $display("[%0d] cost selection: %0d heads checked, %0d off the fixed pick, %0d skipped",
               cycle, cost_checked, cost_off_pick, cost_skipped);
      if (cost_checked < 100 || cost_off_pick == 0) report_error("cost selection barely exercised");
      check_cost_table();
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "router";
    seed = plusarg_uint("seed", 1);
    mode = route_mode_e'(plusarg_uint("mode", MODE_XYZ));
    sel = sel_mode_e'(plusarg_uint("sel", SEL_BUFFER));
    node = node_t'(plusarg_uint("node", 6'b01_10_01));
    packets_per_link = plusarg_uint("packets", 300);
    rate = plusarg_uint("rate", 60);
    stall = plusarg_uint("stall", 4);
    max_cycles = plusarg_uint("max_cycles", 200000);
    rng = new(seed);
    cfg = '0;
    cfg.route_mode = mode;
    cfg.sel_mode = sel;
    drive_costs = sel == SEL_COST && mode != MODE_XYZ;
    cost_model = new(node, mode);
    if (drive_costs) begin
      cfg.cost_decay_shift = 4'd4;
      cfg.cost_clamp = 8'd16;
      cfg.cost_hyst = 8'd1;
    end
    cycle = 0;
    errors = 0;
    stream_link = -1;
    one_at_a_time = 1'b0;
    set_quota(0);
    $display("[0] %s: node %s mode %s selection %s seed %0d", test_name, node_name(node),
             mode_name(mode), sel == SEL_BUFFER ? "buffer" : "cost", seed);
    apply_reset();

    if ($test$plusargs("latency")) begin
      stall = 0;
      rate  = 100;
      run_latency();
    end else if ($test$plusargs("stream")) begin
      node_t east;
      stall  = 0;
      rate   = 100;
      east   = node;
      east.x = 2'd3;
      run_stream(3, VC_REQ0, east, 2, 40);
      run_stream(0, VC_REQ1, east, 2, 200);
      run_stream(6, VC_RSP1, node, 1, 40);
    end else begin
      run_random();
    end
    finish(1'b1, "");
  end

endmodule
