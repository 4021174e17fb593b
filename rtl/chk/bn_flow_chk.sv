// Router flow checks

module bn_flow_chk
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT,
    // Cycles a response flit may wait while every response packet inside is whole and every
    // live output offers credit on both response VCs
    parameter int unsigned RSP_BOUND = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     idle,
    input node_t                    node,
    // Links 0 and 7 are the Local halves (request and response), 1 to 6 the ports
    input logic  [7:0]              in_valid,
    input logic  [7:0][   VC_W-1:0] in_vc,
    input logic  [7:0]              in_head,
    input logic  [7:0]              in_tail,
    input logic  [7:0][NUM_VCS-1:0] in_credit,
    input logic  [7:0]              in_alive,
    input logic  [7:0]              in_sleep,
    input logic  [7:0]              out_valid,
    input logic  [7:0][   VC_W-1:0] out_vc,
    input logic  [7:0]              out_head,
    input logic  [7:0]              out_tail,
    input logic  [7:0][NUM_VCS-1:0] out_credit,
    input logic  [7:0]              out_ready,
    input logic  [7:0]              out_hold
);

  localparam int unsigned LINKS = 8;
  localparam int unsigned LEDGER_W = 6;
  // Keep the flit counts wide, because they are compared directly and a sweep at high load
  // passes more than 2^16 flits of one class through a router.
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned WAIT_W = $clog2(RSP_BOUND + 2);

  function automatic int unsigned in_link_depth(input int unsigned link);
    if (link == 0 || link == 7) return DEPTH_LOCAL;
    if (link == int'(PORT_UP) || link == int'(PORT_DOWN)) return DEPTH_VERT;
    return DEPTH_HORIZ;
  endfunction

  function automatic int unsigned out_link_depth(input int unsigned link);
    if (link == 0 || link == 7) return DEPTH_EJECT;
    if (link == int'(PORT_UP) || link == int'(PORT_DOWN)) return DEPTH_VERT;
    return DEPTH_HORIZ;
  endfunction

  function automatic bit vertical(input int unsigned link);
    return link == int'(PORT_UP) || link == int'(PORT_DOWN);
  endfunction

  // Find the tied-off edge ports
  logic [LINKS-1:0] edge_port;

  always_comb begin
    edge_port = '0;
    edge_port[PORT_EAST] = node.x == COORD_W'(MESH_X - 1);
    edge_port[PORT_WEST] = node.x == '0;
    edge_port[PORT_NORTH] = node.y == COORD_W'(MESH_Y - 1);
    edge_port[PORT_SOUTH] = node.y == '0;
    edge_port[PORT_UP] = node.z == COORD_W'(MESH_Z - 1);
    edge_port[PORT_DOWN] = node.z == '0;
  end

  // Count rules reached in a table shared by every checker of the run
  import "DPI-C" function void bn_chk_count(input string rule);

  // Link-down events
  logic [LINKS-1:0] out_ready_q;
  logic [LINKS-1:0] in_alive_q;
  logic [LINKS-1:0] out_fell;
  logic [LINKS-1:0] in_fell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_ready_q <= '0;
      in_alive_q  <= '0;
    end else begin
      out_ready_q <= out_ready;
      in_alive_q  <= in_alive;
    end
  end

  for (genvar l = 0; l < LINKS; l++) begin : g_fell
    assign out_fell[l] = !vertical(l) && out_ready_q[l] && !out_ready[l];
    assign in_fell[l]  = !vertical(l) && in_alive_q[l] && !in_alive[l];

    c_no_flit_down :
    cover property (@(posedge clk) disable iff (!rst_n) out_fell[l]);

    c_no_credit_down :
    cover property (@(posedge clk) disable iff (!rst_n) in_fell[l]);

    always @(posedge clk) begin
      if (rst_n && out_fell[l]) bn_chk_count("no_flit_down");
      if (rst_n && in_fell[l]) bn_chk_count("no_credit_down");
    end
  end

  // Credits home on each link, judged when a neighbor goes down
  logic [LINKS-1:0][NUM_VCS-1:0]               out_home;
  logic [LINKS-1:0][NUM_VCS-1:0]               in_home;

  // Credit ledgers and open packets on both sides
  logic [LINKS-1:0][NUM_VCS-1:0][LEDGER_W-1:0] in_ledger_q;
  logic [LINKS-1:0][NUM_VCS-1:0][LEDGER_W-1:0] out_ledger_q;
  logic [LINKS-1:0][NUM_VCS-1:0]               in_open_q;
  logic [LINKS-1:0][NUM_VCS-1:0]               out_open_q;
  logic [LINKS-1:0][NUM_VCS-1:0]               in_lent_q;
  logic [LINKS-1:0][NUM_VCS-1:0]               out_lent_q;

  for (genvar l = 0; l < LINKS; l++) begin : g_link
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic in_sent;
      logic out_sent;

      assign in_sent  = in_valid[l] && in_vc[l] == v;
      assign out_sent = out_valid[l] && out_vc[l] == v;

      logic in_restart;
      logic out_restart;

      // A sender that drops alive, or a receiver that drops ready, ends the link. Both ends then
      // start again from zero credits. Up and Down are exempt because the vertical link drops
      // and refunds what the router sends while it is down, and the router keeps its counts.
      assign in_restart  = !vertical(l) && !in_alive[l];
      assign out_restart = !vertical(l) && !out_ready[l];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          in_ledger_q[l][v]  <= '0;
          out_ledger_q[l][v] <= '0;
          in_open_q[l][v]    <= 1'b0;
          out_open_q[l][v]   <= 1'b0;
          in_lent_q[l][v]    <= 1'b0;
          out_lent_q[l][v]   <= 1'b0;
        end else begin
          if (in_restart) begin
            in_ledger_q[l][v] <= '0;
            in_open_q[l][v]   <= 1'b0;
            in_lent_q[l][v]   <= 1'b0;
          end else begin
            in_ledger_q[l][v] <= in_ledger_q[l][v] + LEDGER_W'(in_credit[l][v])
                - LEDGER_W'(in_sent);
            if (in_sent) in_open_q[l][v] <= !in_tail[l];
            if (in_credit[l][v] || in_sent) in_lent_q[l][v] <= 1'b1;
          end
          if (out_restart) begin
            out_ledger_q[l][v] <= '0;
            out_open_q[l][v]   <= 1'b0;
            out_lent_q[l][v]   <= 1'b0;
          end else begin
            out_ledger_q[l][v] <= out_ledger_q[l][v] + LEDGER_W'(out_credit[l][v])
                - LEDGER_W'(out_sent);
            if (out_sent) out_open_q[l][v] <= !out_tail[l];
            if (out_credit[l][v] || out_sent) out_lent_q[l][v] <= 1'b1;
          end
        end
      end

      // Nothing crosses a link that is down
      no_credit_down :
      assert property (@(posedge clk) disable iff (!rst_n) in_restart |-> !in_credit[l][v])
      else $error("bn_flow_chk %m: input link %0d VC %0d returned a credit while down", l, v);

      no_flit_down :
      assert property (@(posedge clk) disable iff (!rst_n) out_restart |-> !out_sent)
      else $error("bn_flow_chk %m: output link %0d VC %0d sent while down", l, v);

      assign out_home[l][v] = out_ledger_q[l][v] == LEDGER_W'(out_link_depth(l));
      assign in_home[l][v]  = in_ledger_q[l][v] == LEDGER_W'(in_link_depth(l));

      // The router never returns more credits than its depth
      credit_bound :
      assert property (@(posedge clk) disable iff (!rst_n) $signed(
          in_ledger_q[l][v]
      ) <= $signed(
          LEDGER_W'(in_link_depth(l))
      ))
      else
        $error("bn_flow_chk %m: input link %0d VC %0d returned more credits than its depth", l, v);

      // The router never sends without a credit
      credit_spend :
      assert property (@(posedge clk) disable iff (!rst_n) out_sent |-> $signed(
          out_ledger_q[l][v]
      ) + $signed(
          LEDGER_W'(out_credit[l][v])
      ) > 0)
      else $error("bn_flow_chk %m: output link %0d VC %0d sent without a credit", l, v);

      credit_bound_out :
      assert property (@(posedge clk) disable iff (!rst_n) $signed(
          out_ledger_q[l][v]
      ) <= $signed(
          LEDGER_W'(out_link_depth(l))
      ))
      else $error("bn_flow_chk %m: output link %0d VC %0d holds more credits than its depth", l, v);

      // Packets open with a head and close with a tail on their VC
      packet_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_sent && !out_open_q[l][v] |-> out_head[l])
      else $error("bn_flow_chk %m: output link %0d VC %0d body flit outside a packet", l, v);

      packet_body :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_sent && out_open_q[l][v] |-> !out_head[l])
      else $error("bn_flow_chk %m: output link %0d VC %0d head inside an open packet", l, v);
    end
  end

  // Within a tier every link resets with the router, so a horizontal link that falls while the
  // router runs belongs to a neighbor that powers off, and every credit must be home. A tier
  // reset begins with the link reset, which drops the ready of the vertical links RST_LEAD cycles
  // before the router's reset. One that begins while a neighbor drains is counted, and the
  // ledgers restart with the router with no claim on the credits. A router that drains itself is
  // left out, because the neighbor's hold then answers its sleep.
  //
  // A router that leaves reset as its neighbor commits sees the link come up and go down again
  // with sleep = 1. The neighbor lends nothing while isolated and is lent nothing while it reads
  // sleep = 1, so such a link has carried no credit and no flit either way, and counts as home.
  logic tier_reset_begins;

  always_comb begin
    tier_reset_begins = 1'b0;
    for (int l = int'(PORT_UP); l <= int'(PORT_DOWN); l++) begin
      if (!edge_port[l] && out_ready_q[l] && !out_ready[l]) tier_reset_begins = 1'b1;
    end
  end

  for (genvar l = int'(PORT_EAST); l <= int'(PORT_SOUTH); l++) begin : g_off
    logic out_off;
    logic in_off;
    logic reset_drain;

    assign out_off = out_fell[l] && in_sleep[l];
    assign in_off = in_fell[l] && in_sleep[l];
    assign reset_drain = tier_reset_begins && (out_ready[l] || in_alive[l]) && in_sleep[l]
        && !out_hold[l];

    down_by_off :
    assert property (@(posedge clk) disable iff (!rst_n) out_fell[l] || in_fell[l] |-> in_sleep[l])
    else $error("bn_flow_chk %m: link %0d went down in a running tier without a sleep", l);

    logic [NUM_VCS-1:0] out_unlent;
    logic [NUM_VCS-1:0] in_unlent;

    assign out_unlent = ~out_lent_q[l];
    assign in_unlent  = ~in_lent_q[l];

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      off_out_home :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_off |-> out_home[l][v] || out_unlent[v])
      else
        $error(
            "bn_flow_chk %m: output link %0d VC %0d held %0d credits when the neighbor went off",
            l,
            v,
            out_ledger_q[l][v]
        );

      off_in_home :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_off |-> in_home[l][v] || in_unlent[v])
      else
        $error(
            "bn_flow_chk %m: input link %0d VC %0d had %0d credits out when the neighbor went off",
            l,
            v,
            in_ledger_q[l][v]
        );
    end

    c_off_out_home :
    cover property (@(posedge clk) disable iff (!rst_n) out_off);

    c_off_in_home :
    cover property (@(posedge clk) disable iff (!rst_n) in_off);

    // Count power-offs, links that went down unused, and resets that cut a neighbor's drain short
    always @(posedge clk) begin
      if (rst_n && out_off) bn_chk_count("off_out_home");
      if (rst_n && in_off) bn_chk_count("off_in_home");
      if (rst_n && reset_drain) bn_chk_count("reset_while_draining");
      if (rst_n && ((out_off && out_unlent == '1) || (in_off && in_unlent == '1)))
        bn_chk_count("off_unlent");
    end
  end

  // A vertical neighbor that powers off ends its bond session while it reads sleep = 1, and the
  // link stays ready toward the router, so only alive falls. The neighbor committed idle with
  // every hold at 1, so every credit of its flits is back and no packet is open either way. The
  // router keeps its output count across the session end and sends nothing toward the neighbor
  // until it reads sleep = 0 with the session up again.
  //
  // A reset of the far tier also ends the session. The far router leaves every reset and
  // power-up with sleep = 1 and lowers it only once it is up, so a session in which it never read
  // sleep = 0 ends by a reset, and the router may still be finishing a packet that the link cuts.
  // A power-on reset there can also raise the far sleep shortly before the end of the session
  // reaches the router. Judge a session end only when the neighbor read sleep = 0 earlier in the
  // session and then sleep = 1 for OFF_SLEEP_RUN router cycles, which the drain handshake across
  // the bond always takes, or when the router was idle, which makes every claim hold. A busy
  // router is never clock-gated, so its count is in tier cycles.
  localparam int unsigned OFF_SLEEP_RUN = 5;
  localparam int unsigned RUN_W = $clog2(OFF_SLEEP_RUN + 1);

  logic idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) idle_q <= 1'b0;
    else idle_q <= idle;
  end

  for (genvar l = int'(PORT_UP); l <= int'(PORT_DOWN); l++) begin : g_vert_off
    logic session_end;
    logic vert_off;
    logic far_off_q;
    logic far_awake_q;
    logic [RUN_W-1:0] sleep_run_q;

    // Note a neighbor seen awake in this session
    always_ff @(posedge clk) begin
      if (!rst_n || !in_alive[l]) far_awake_q <= 1'b0;
      else if (!in_sleep[l]) far_awake_q <= 1'b1;
    end

    // Count the cycles of its sleep since then
    always_ff @(posedge clk) begin
      if (!rst_n || !(in_alive[l] && in_sleep[l] && far_awake_q)) sleep_run_q <= '0;
      else if (sleep_run_q != RUN_W'(OFF_SLEEP_RUN)) sleep_run_q <= sleep_run_q + 1;
    end

    assign session_end = in_alive_q[l] && !in_alive[l] && in_sleep[l] && out_ready[l];
    assign vert_off = session_end && (sleep_run_q == RUN_W'(OFF_SLEEP_RUN) || idle_q);

    always_ff @(posedge clk) begin
      if (!rst_n) far_off_q <= 1'b0;
      else if (vert_off) far_off_q <= 1'b1;
      else if (in_alive[l] && !in_sleep[l]) far_off_q <= 1'b0;
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      vert_off_in_home :
      assert property (@(posedge clk) disable iff (!rst_n)
          vert_off |-> in_home[l][v] && !in_open_q[l][v])
      else
        $error(
            "bn_flow_chk %m: input link %0d VC %0d at %0d credits, open %0d, when the neighbor went off",
            l,
            v,
            in_ledger_q[l][v],
            in_open_q[l][v]
        );

      vert_off_out_closed :
      assert property (@(posedge clk) disable iff (!rst_n) vert_off |-> !out_open_q[l][v])
      else
        $error(
            "bn_flow_chk %m: output link %0d VC %0d left a packet open toward an off neighbor", l, v
        );
    end

    vert_off_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) far_off_q |-> !out_valid[l])
    else $error("bn_flow_chk %m: output link %0d sent toward a neighbor that is off", l);

    c_vert_off :
    cover property (@(posedge clk) disable iff (!rst_n) vert_off);

    // Count vertical power-offs
    always @(posedge clk) begin
      if (rst_n && vert_off) bn_chk_count("vert_off");
    end
  end

  // Flits and packets in and out, per class
  logic [1:0][COUNT_W-1:0] flits_in;
  logic [1:0][COUNT_W-1:0] flits_out;
  logic [1:0][COUNT_W-1:0] flits_in_q;
  logic [1:0][COUNT_W-1:0] flits_out_q;
  logic [1:0][COUNT_W-1:0] heads_in_q;
  logic [1:0][COUNT_W-1:0] heads_out_q;
  logic [1:0][COUNT_W-1:0] heads_in;
  logic [1:0][COUNT_W-1:0] heads_out;

  always_comb begin
    flits_in  = flits_in_q;
    flits_out = flits_out_q;
    heads_in  = heads_in_q;
    heads_out = heads_out_q;
    for (int l = 0; l < LINKS; l++) begin
      if (in_valid[l]) begin
        flits_in[in_vc[l][1]] += 1;
        if (in_head[l]) heads_in[in_vc[l][1]] += 1;
      end
      if (out_valid[l]) begin
        flits_out[out_vc[l][1]] += 1;
        if (out_head[l]) heads_out[out_vc[l][1]] += 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flits_in_q  <= '0;
      flits_out_q <= '0;
      heads_in_q  <= '0;
      heads_out_q <= '0;
    end else begin
      flits_in_q  <= flits_in;
      flits_out_q <= flits_out;
      heads_in_q  <= heads_in;
      heads_out_q <= heads_out;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_class
    // Nothing leaves that did not enter
    flit_no_duplicate :
    assert property (@(posedge clk) disable iff (!rst_n)
        flits_out_q[c] <= flits_in_q[c] && heads_out_q[c] <= heads_in_q[c])
    else
      $error(
          "bn_flow_chk %m: class %0d sent %0d flits after receiving %0d",
          c,
          flits_out_q[c],
          flits_in_q[c]
      );

    // An idle router holds nothing
    flit_no_loss :
    assert property (@(posedge clk) disable iff (!rst_n) idle |-> flits_out_q[c] == flits_in_q[c])
    else
      $error(
          "bn_flow_chk %m: class %0d idle with %0d flits in and %0d out",
          c,
          flits_in_q[c],
          flits_out_q[c]
      );
  end

  // Response progress
  logic rsp_inside;
  logic rsp_whole;
  logic rsp_credit;
  logic rsp_left;
  logic [WAIT_W-1:0] rsp_wait_q;
  logic [LINKS-1:0] usable;

  // Count an output only while its neighbor is up, awake and not holding
  always_comb begin
    usable = out_ready & ~out_hold;
    for (int p = int'(PORT_EAST); p <= int'(PORT_DOWN); p++) begin
      if (!in_alive[p] || in_sleep[p]) usable[p] = 1'b0;
    end
  end

  always_comb begin
    rsp_whole  = 1'b1;
    rsp_credit = 1'b1;
    rsp_left   = 1'b0;
    for (int l = 0; l < LINKS; l++) begin
      if (in_open_q[l][VC_RSP0] || in_open_q[l][VC_RSP1]) rsp_whole = 1'b0;
      if (in_valid[l] && in_vc[l][1]) rsp_whole = 1'b0;
      if (l != 0 && !edge_port[l] && (!usable[l] || $signed(
              out_ledger_q[l][VC_RSP0]
          ) <= 0 || $signed(
              out_ledger_q[l][VC_RSP1]
          ) <= 0))
        rsp_credit = 1'b0;
      if (out_valid[l] && out_vc[l][1]) rsp_left = 1'b1;
    end
  end

  assign rsp_inside = flits_in_q[CLASS_RSP] != flits_out_q[CLASS_RSP];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_wait_q <= '0;
    end else if (rsp_inside && rsp_whole && rsp_credit && !rsp_left) begin
      if (rsp_wait_q <= WAIT_W'(RSP_BOUND)) rsp_wait_q <= rsp_wait_q + 1;
    end else begin
      rsp_wait_q <= '0;
    end
  end

  rsp_progress :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_wait_q < WAIT_W'(RSP_BOUND))
  else
    $error(
        "bn_flow_chk %m: response flits held %0d cycles with credit on every output", rsp_wait_q
    );

endmodule
