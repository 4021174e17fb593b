// Mesh checks: ports, bond and arrivals in reset

  // Enabled with +rst_port_check=1. The monitors judge each cycle from the values that the clock
  // edge ending it samples. The reset pin model gives the cycles in which a tier's ports are
  // closed, which are those of its link reset.
  bit rp_check;
  int unsigned rp_bond_errors;
  int unsigned rp_arrive_errors;
  int unsigned rp_isolate_errors;
  int unsigned rp_far_errors;
  int unsigned rp_resets[MESH_Z];
  int unsigned rp_busy_before[MESH_Z];
  longint unsigned rp_reset_cycles[MESH_Z];
  longint unsigned rp_lead_cycles[MESH_Z];
  longint unsigned rp_bond_cycles[MESH_Z];
  int unsigned rp_windows[N];
  longint unsigned rp_window_cycles[N];

  localparam int unsigned RP_REPORT_LIMIT = 20;

  int unsigned rp_leads;
  int unsigned rp_lead_errors;
  int unsigned rp_reported;

  // The reset pin model judges the AXI ports in reset for these checks
  initial begin
    rp_check = plusarg_uint("rst_port_check", 0) != 0;
    rp_reported = 0;
    if (rp_check && plusarg_uint("rst_port_resets", 0) != 0) pin_enable();
  end

  function automatic void rp_note(string what);
    if (rp_reported < RP_REPORT_LIMIT) $display("%0t cycle %0d: RESET PORT: %s", $time, cycle, what);
    rp_reported++;
  endfunction

  // Every valid and ready that a node's two AXI ports drive, as one vector
  function automatic logic [9:0] rp_outputs(int unsigned n);
    return {
      s_awready[n],
      s_wready[n],
      s_arready[n],
      s_bvalid[n],
      s_rvalid[n],
      m_awvalid[n],
      m_wvalid[n],
      m_arvalid[n],
      m_bready[n],
      m_rready[n]
    };
  endfunction

  function automatic int unsigned rp_transfers(int unsigned n);
    return 32'(s_awvalid[n] && s_awready[n]) + 32'(s_wvalid[n] && s_wready[n]) +
        32'(s_arvalid[n] && s_arready[n]) + 32'(s_bvalid[n] && s_bready[n]) +
        32'(s_rvalid[n] && s_rready[n]) + 32'(m_awvalid[n] && m_awready[n]) +
        32'(m_wvalid[n] && m_wready[n]) + 32'(m_arvalid[n] && m_arready[n]) +
        32'(m_bvalid[n] && m_bready[n]) + 32'(m_rvalid[n] && m_rready[n]);
  endfunction

  localparam string RP_NAMES[10] = '{
      "s_awready",
      "s_wready",
      "s_arready",
      "s_bvalid",
      "s_rvalid",
      "m_awvalid",
      "m_wvalid",
      "m_arvalid",
      "m_bready",
      "m_rready"
  };

  function automatic string rp_high(logic [9:0] outputs);
    string text;
    text = "";
    for (int b = 0; b < 10; b++) if (outputs[9-b]) text = {text, " ", RP_NAMES[b]};
    return text;
  endfunction

  localparam int unsigned RP_FWD_ALIVE = 315;
  localparam int unsigned RP_BWD_ALIVE = 21;

  // Pointer and credit fields of the bond, which may only hold or return to zero in reset
  function automatic logic [23:0] rp_counts(logic [FWD_W-1:0] fwd, logic [BWD_W-1:0] bwd);
    bond_fwd_t f;
    bond_bwd_t b;
    f = bond_fwd_t'(fwd);
    b = bond_bwd_t'(bwd);
    return {f.wptr_gray, b.rptr_gray, b.credit_gray[3], b.credit_gray[2], b.credit_gray[1],
            b.credit_gray[0]};
  endfunction

  // Each 4-bit field held, cleared or one gray step on
  function automatic bit rp_stepped(logic [23:0] earlier, logic [23:0] later);
    for (int f = 0; f < 6; f++) begin
      logic [3:0] was;
      logic [3:0] now;
      logic [3:0] next;
      was  = earlier[f*4+:4];
      now  = later[f*4+:4];
      next = 4'(was ^ (was >> 1) ^ (was >> 2) ^ (was >> 3)) + 4'd1;
      next = next ^ (next >> 1);
      if (now != was && now != '0 && now != next) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Port and bond state of each tier at its last edge, for the checks below
  bit rp_ran[MESH_Z];
  bit rp_any_q[MESH_Z];
  bit rp_closed_q[MESH_Z];
  bit rp_closed_qq[MESH_Z];
  logic [T-1:0][23:0] rp_up_counts_q[MESH_Z];
  logic [T-1:0][23:0] rp_down_counts_q[MESH_Z];

  initial begin
    for (int z = 0; z < MESH_Z; z++) begin
      rp_ran[z] = 1'b0;
      rp_any_q[z] = 1'b0;
      rp_closed_q[z] = 1'b0;
      rp_closed_qq[z] = 1'b0;
    end
  end

  // Judge the bond of tier z in the cycle that ends at the present edge. The reset pin model
  // gives the edges, and closed and open are both 0 at an edge that a pin change at the same
  // instant leaves uncertain, which is not judged.
  function automatic void rp_tier_edge(int unsigned z, bit closed, bit open, bit first);
    bond_tier_t status;
    bit any_out;
    any_out = 1'b0;
    for (int n = z * T; n < (z + 1) * T; n++) if (rp_outputs(n) != '0) any_out = 1'b1;

    // Count the resets of a running tier and whether a port was busy just before
    if (rp_check && closed) begin
      rp_reset_cycles[z]++;
      if (!rp_closed_q[z] && rp_ran[z]) begin
        rp_resets[z]++;
        if (rp_any_q[z]) rp_busy_before[z]++;
      end
    end

    // Bond bits at their reset values once the link reset has had one edge
    if (rp_check && closed && rp_closed_q[z]) begin
      rp_bond_cycles[z]++;
      if (z + 1 < MESH_Z) begin
        status = bond_tier_t'(up_tier_o[z]);
        if (!status.in_reset || !status.busy || status.held_busy) begin
          rp_bond_errors++;
          rp_note($sformatf("tier %0d in link reset sends up in_reset %0d busy %0d held_busy %0d",
                            z, status.in_reset, status.busy, status.held_busy));
        end
      end
      if (z > 0) begin
        status = bond_tier_t'(down_tier_o[z]);
        if (!status.in_reset || !status.busy || status.held_busy) begin
          rp_bond_errors++;
          rp_note($sformatf("tier %0d in link reset sends down in_reset %0d busy %0d held_busy %0d",
                            z, status.in_reset, status.busy, status.held_busy));
        end
      end
      for (int t = 0; t < T; t++) begin
        logic [23:0] up_now;
        logic [23:0] down_now;
        up_now   = rp_counts(up_fwd_o[z][t], up_bwd_o[z][t]);
        down_now = rp_counts(down_fwd_o[z][t], down_bwd_o[z][t]);
        if (up_fwd_o[z][t][RP_FWD_ALIVE] || up_bwd_o[z][t][RP_BWD_ALIVE] ||
            down_fwd_o[z][t][RP_FWD_ALIVE] || down_bwd_o[z][t][RP_BWD_ALIVE]) begin
          rp_bond_errors++;
          rp_note($sformatf("tier %0d tile %0d in link reset drives alive on the bond", z, t));
        end
        // The first edge of the link reset may still write, read and lend once, because the
        // link stays up until alive falls at that edge. Later edges only hold or clear.
        if (rp_closed_qq[z] ? up_now != rp_up_counts_q[z][t] && up_now != '0 :
                              !rp_stepped(rp_up_counts_q[z][t], up_now)) begin
          rp_bond_errors++;
          rp_note($sformatf(
                  "tier %0d tile %0d up bond pointers or credits %h to %h at %s edge of a link reset",
                  z, t, rp_up_counts_q[z][t], up_now, rp_closed_qq[z] ? "a later" : "the first"));
        end
        if (rp_closed_qq[z] ? down_now != rp_down_counts_q[z][t] && down_now != '0 :
                              !rp_stepped(rp_down_counts_q[z][t], down_now)) begin
          rp_bond_errors++;
          rp_note($sformatf(
                  "tier %0d tile %0d down bond pointers or credits %h to %h at %s edge of a link reset",
                  z, t, rp_down_counts_q[z][t], down_now,
                  rp_closed_qq[z] ? "a later" : "the first"));
        end
      end
    end

    // Pointers and credit counts are back at zero by the last cycle of the link reset
    if (rp_check && first && rp_closed_q[z]) begin
      for (int t = 0; t < T; t++) begin
        if (rp_up_counts_q[z][t] != '0 || rp_down_counts_q[z][t] != '0) begin
          rp_bond_errors++;
          rp_note($sformatf("tier %0d tile %0d leaves link reset with bond counts %h %h", z, t,
                            rp_up_counts_q[z][t], rp_down_counts_q[z][t]));
        end
      end
    end

    // Keep this edge for the next one
    for (int t = 0; t < T; t++) begin
      rp_up_counts_q[z][t]   = rp_counts(up_fwd_o[z][t], up_bwd_o[z][t]);
      rp_down_counts_q[z][t] = rp_counts(down_fwd_o[z][t], down_bwd_o[z][t]);
    end
    if (open) rp_ran[z] = 1'b1;
    rp_closed_qq[z] = rp_closed_q[z];
    rp_closed_q[z] = closed;
    rp_any_q[z] = any_out;
  endfunction

  // Every core reset of a running tier follows exactly RST_LEAD link reset cycles. No port shows
  // the core reset apart from the link reset, because every port is already closed by the link
  // reset when the core reset is asserted, so this check reads the two resets inside the tier.
  for (genvar z = 0; z < MESH_Z; z++) begin : g_rst_lead
    logic core_q = 1'b1;
    bit ran = 1'b0;
    bit judged = 1'b0;
    logic rst_q = 1'b0;
    int unsigned lead = 0;

    always @(posedge clk[z]) begin
      logic in_link;
      logic in_rst;
      in_link = !g_tier[z].u_tier.rst_link_n;
      in_rst  = in_link || !g_tier[z].u_tier.core_rst_n;
      if (rp_check && in_rst) begin
        if (in_link && g_tier[z].u_tier.core_rst_n) rp_lead_cycles[z]++;
        if (!rst_q) begin
          judged = ran;
          lead = 0;
        end
        if (in_link && g_tier[z].u_tier.core_rst_n) begin
          lead++;
        end else if (!g_tier[z].u_tier.core_rst_n && core_q) begin
          if (judged) begin
            rp_leads++;
            if (lead != PIN_RST_LEAD) begin
              rp_lead_errors++;
              rp_note($sformatf("tier %0d core reset after %0d link reset cycles, expected %0d", z,
                                lead, PIN_RST_LEAD));
            end
          end
          lead = 0;
        end
      end
      if (!in_rst) ran = 1'b1;
      rst_q  <= in_rst;
      core_q <= g_tier[z].u_tier.core_rst_n;
    end
  end

  // Router power-off window of each tile, from the commit to the end of its power-up reset. The
  // commit is the cycle before pctl_off_req rises, and the reset has ended in the first cycle in
  // which the tile's own horizontal links show alive again. Nothing may reach the router in the
  // window (P1) and its isolated outputs carry no valid, credit, cost entry or wake.
  for (genvar n = 0; n < N; n++) begin : g_rst_window
    localparam int unsigned Z = n / T;
    localparam int unsigned TILE = n % T;
    localparam int unsigned X = TILE % MESH_X;
    localparam int unsigned Y = TILE / MESH_X;
    localparam bit HAS_E = X + 1 < MESH_X;
    localparam bit HAS_W = X > 0;
    localparam bit HAS_N = Y + 1 < MESH_Y;
    localparam bit HAS_S = Y > 0;
    localparam int unsigned TE = HAS_E ? TILE + 1 : TILE;
    localparam int unsigned TW = HAS_W ? TILE - 1 : TILE;
    localparam int unsigned TN = HAS_N ? TILE + MESH_X : TILE;
    localparam int unsigned TS = HAS_S ? TILE - MESH_X : TILE;

    bn_top_pkg::link_fwd_t own_fwd[4];
    bn_top_pkg::link_bwd_t own_bwd[4];
    bn_top_pkg::link_fwd_t in_fwd[4];
    bn_top_pkg::link_bwd_t in_bwd[4];
    logic [3:0] has_side;

    // Sides in the order East, West, North, South
    assign own_fwd[0] = g_tier[Z].u_tier.east_fwd_out[TILE];
    assign own_fwd[1] = g_tier[Z].u_tier.west_fwd_out[TILE];
    assign own_fwd[2] = g_tier[Z].u_tier.north_fwd_out[TILE];
    assign own_fwd[3] = g_tier[Z].u_tier.south_fwd_out[TILE];
    assign own_bwd[0] = g_tier[Z].u_tier.east_bwd_out[TILE];
    assign own_bwd[1] = g_tier[Z].u_tier.west_bwd_out[TILE];
    assign own_bwd[2] = g_tier[Z].u_tier.north_bwd_out[TILE];
    assign own_bwd[3] = g_tier[Z].u_tier.south_bwd_out[TILE];
    assign in_fwd[0] = g_tier[Z].u_tier.west_fwd_out[TE];
    assign in_fwd[1] = g_tier[Z].u_tier.east_fwd_out[TW];
    assign in_fwd[2] = g_tier[Z].u_tier.south_fwd_out[TN];
    assign in_fwd[3] = g_tier[Z].u_tier.north_fwd_out[TS];
    assign in_bwd[0] = g_tier[Z].u_tier.west_bwd_out[TE];
    assign in_bwd[1] = g_tier[Z].u_tier.east_bwd_out[TW];
    assign in_bwd[2] = g_tier[Z].u_tier.south_bwd_out[TN];
    assign in_bwd[3] = g_tier[Z].u_tier.north_bwd_out[TS];
    assign has_side = {HAS_S, HAS_N, HAS_W, HAS_E};

    logic req_q = 1'b0;
    logic arrive_q = 1'b0;
    bit window = 1'b0;
    logic [23:0] far_up_q;
    logic [23:0] far_down_q;

    always @(posedge clk[Z]) begin
      logic arrive;
      logic isolated;
      logic alive;
      logic [23:0] far_up;
      logic [23:0] far_down;
      arrive = 1'b0;
      isolated = 1'b1;
      alive = 1'b0;
      for (int s = 0; s < 4; s++) begin
        if (!has_side[s]) continue;
        if (in_fwd[s].valid || in_fwd[s].cost.valid || in_bwd[s].credit != '0) arrive = 1'b1;
        if (own_fwd[s].valid || own_fwd[s].cost.valid || own_fwd[s].wake || own_bwd[s].credit != '0)
          isolated = 1'b0;
        if (own_fwd[s].alive) alive = 1'b1;
      end

      // Bond fields from the far tiles toward this tile's vlinks: the far sender's write pointer
      // and the far receiver's credit counts
      far_up = Z + 1 < MESH_Z ? rp_counts(down_fwd_o[(Z+1)%MESH_Z][TILE],
                                          down_bwd_o[(Z+1)%MESH_Z][TILE]) : '0;
      far_down = Z > 0 ? rp_counts(up_fwd_o[(Z+MESH_Z-1)%MESH_Z][TILE],
                                   up_bwd_o[(Z+MESH_Z-1)%MESH_Z][TILE]) : '0;
      far_up[19:16] = '0;
      far_down[19:16] = '0;

      if (rp_check && pctl_off_req[Z][TILE] === 1'b1 && req_q !== 1'b1 && !window) begin
        window = 1'b1;
        rp_windows[n]++;
        if (arrive_q) begin
          rp_arrive_errors++;
          rp_note($sformatf("node %0d: flit, cost entry or credit arrived in its commit cycle",
                            node_id(n)));
        end
      end else if (window && alive) begin
        window = 1'b0;
      end
      if (window) begin
        rp_window_cycles[n]++;
        if (arrive) begin
          rp_arrive_errors++;
          rp_note($sformatf(
                  "node %0d: flit, cost entry or credit reached the router between its commit and the end of its power-up reset",
                  node_id(n)));
        end
        if (!isolated) begin
          rp_isolate_errors++;
          rp_note($sformatf("node %0d: valid, credit, cost entry or wake out of an isolated router",
                            node_id(n)));
        end
        if ((far_up != far_up_q && far_up != '0) || (far_down != far_down_q && far_down != '0))
        begin
          rp_far_errors++;
          rp_note($sformatf(
                  "node %0d: bond write pointer or credit count toward it moved while it is off (%h to %h, %h to %h)",
                  node_id(n), far_up_q, far_up, far_down_q, far_down));
        end
      end
      req_q <= pctl_off_req[Z][TILE];
      arrive_q <= arrive;
      far_up_q <= far_up;
      far_down_q <= far_down;
    end
  end

  // Judge the monitors at the end of the test
  function automatic void rp_report();
    int unsigned resets;
    int unsigned busy;
    int unsigned windows;
    longint unsigned reset_cycles;
    longint unsigned lead_cycles;
    longint unsigned bond_cycles;
    longint unsigned window_cycles;
    string per_tier;
    if (!rp_check) return;
    resets = 0;
    busy = 0;
    windows = 0;
    reset_cycles = 0;
    lead_cycles = 0;
    bond_cycles = 0;
    window_cycles = 0;
    per_tier = "";
    for (int z = 0; z < MESH_Z; z++) begin
      resets += rp_resets[z];
      busy += rp_busy_before[z];
      reset_cycles += rp_reset_cycles[z];
      lead_cycles += rp_lead_cycles[z];
      bond_cycles += rp_bond_cycles[z];
      per_tier = {per_tier, $sformatf(" %0d", rp_resets[z])};
    end
    for (int n = 0; n < N; n++) begin
      windows += rp_windows[n];
      window_cycles += rp_window_cycles[n];
    end
    $display(
        "reset ports: %0d resets (per tier%s), %0d with a valid or ready high in the cycle before, %0d reset cycles checked, %0d of them in the link-reset lead",
        resets, per_tier, busy, reset_cycles, lead_cycles);
    $display("reset ports: %0d bond cycles checked with %0d errors", bond_cycles, rp_bond_errors);
    $display("reset ports: %0d link reset leads checked against %0d cycles, %0d errors", rp_leads,
             PIN_RST_LEAD, rp_lead_errors);
    $display(
        "reset ports: %0d power-off windows, %0d cycles checked, %0d arrivals, %0d isolation errors, %0d bond moves",
        windows, window_cycles, rp_arrive_errors, rp_isolate_errors, rp_far_errors);
    check(rp_lead_errors == 0 && rp_leads >= resets, $sformatf(
          "every core reset %0d cycles after its link reset (%0d errors, %0d leads for %0d resets)",
          PIN_RST_LEAD, rp_lead_errors, rp_leads, resets));
    check(rp_bond_errors == 0, $sformatf("bond bits at their reset values in link reset (%0d errors)",
                                         rp_bond_errors));
    check(rp_arrive_errors == 0, $sformatf(
          "nothing reached a router between its commit and its power-up reset end (%0d)",
          rp_arrive_errors));
    check(rp_isolate_errors == 0, $sformatf("isolated router outputs quiet (%0d errors)",
                                            rp_isolate_errors));
    check(rp_far_errors == 0, $sformatf(
          "no bond write pointer or credit count moved toward a router that is off (%0d)",
          rp_far_errors));
    if (plusarg_uint("rst_port_resets", 0) != 0)
      check(resets >= plusarg_uint("rst_port_resets", 0) && busy == resets, $sformatf(
            "%0d resets checked, each with a port busy in the cycle before (%0d, %0d busy)",
            plusarg_uint("rst_port_resets", 0), resets, busy));
    if (plusarg_uint("rst_port_windows", 0) != 0)
      check(windows >= plusarg_uint("rst_port_windows", 0), $sformatf(
            "at least %0d power-off windows checked (%0d)", plusarg_uint("rst_port_windows", 0),
            windows));
  endfunction
