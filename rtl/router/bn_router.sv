// Seven-port wormhole router

module bn_router
  import bn_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT,
    parameter bit VERT_CREDIT_UNREG = 1'b1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  node_t                       node_i,
    input  cfg_t                        cfg_i,
           bn_link_if.rx                from_ni_init,
           bn_link_if.rx                from_ni_tgt,
           bn_link_if.tx                to_ni_tgt,
           bn_link_if.tx                to_ni_init,
           bn_link_if.rx                in_east,
           bn_link_if.rx                in_west,
           bn_link_if.rx                in_north,
           bn_link_if.rx                in_south,
           bn_link_if.rx                in_up,
           bn_link_if.rx                in_down,
           bn_link_if.tx                out_east,
           bn_link_if.tx                out_west,
           bn_link_if.tx                out_north,
           bn_link_if.tx                out_south,
           bn_link_if.tx                out_up,
           bn_link_if.tx                out_down,
    output logic                        up_ahead_valid_o,
    output logic         [    VC_W-1:0] up_ahead_vc_o,
    output logic                        down_ahead_valid_o,
    output logic         [    VC_W-1:0] down_ahead_vc_o,
    output logic         [ROUTED_W-1:0] routed_o,
    output port_mask_t                  drained_o,
    output logic                        idle_o
);

  localparam logic [NUM_VCS-1:0] REQ_VCS = 4'b0011;
  localparam logic [NUM_VCS-1:0] RSP_VCS = 4'b1100;
  localparam int unsigned HORIZ_FIRST = int'(PORT_EAST);
  localparam int unsigned HORIZ_LAST = int'(PORT_SOUTH);

  // Link signals by port
  port_mask_t                              rx_valid;
  logic       [NUM_PORTS-1:0][   VC_W-1:0] rx_vc;
  flit_t      [NUM_PORTS-1:0]              rx_flit;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] rx_credit;
  logic       [  NUM_VCS-1:0]              up_credit;
  logic       [  NUM_VCS-1:0]              down_credit;
  port_mask_t                              tx_valid;
  logic       [NUM_PORTS-1:0][   VC_W-1:0] tx_vc;
  flit_t      [NUM_PORTS-1:0]              tx_flit;
  port_mask_t                              tx_ahead_valid;
  logic       [NUM_PORTS-1:0][   VC_W-1:0] tx_ahead_vc;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] tx_credit;
  port_mask_t                              tx_ready;
  port_mask_t                              tx_wake;
  logic       [HORIZ_LAST:HORIZ_FIRST]     wake_horiz_q;

  // Inputs
  assign rx_valid[PORT_LOCAL] = from_ni_init.valid;
  assign rx_vc[PORT_LOCAL]    = from_ni_init.vc;
  assign rx_flit[PORT_LOCAL]  = from_ni_init.flit;
  assign rx_valid[PORT_EAST]  = in_east.valid;
  assign rx_vc[PORT_EAST]     = in_east.vc;
  assign rx_flit[PORT_EAST]   = in_east.flit;
  assign rx_valid[PORT_WEST]  = in_west.valid;
  assign rx_vc[PORT_WEST]     = in_west.vc;
  assign rx_flit[PORT_WEST]   = in_west.flit;
  assign rx_valid[PORT_NORTH] = in_north.valid;
  assign rx_vc[PORT_NORTH]    = in_north.vc;
  assign rx_flit[PORT_NORTH]  = in_north.flit;
  assign rx_valid[PORT_SOUTH] = in_south.valid;
  assign rx_vc[PORT_SOUTH]    = in_south.vc;
  assign rx_flit[PORT_SOUTH]  = in_south.flit;
  assign rx_valid[PORT_UP]    = in_up.valid;
  assign rx_vc[PORT_UP]       = in_up.vc;
  assign rx_flit[PORT_UP]     = in_up.flit;
  assign rx_valid[PORT_DOWN]  = in_down.valid;
  assign rx_vc[PORT_DOWN]     = in_down.vc;
  assign rx_flit[PORT_DOWN]   = in_down.flit;

  // Credits back upstream
  assign from_ni_init.credit  = rx_credit[PORT_LOCAL] & REQ_VCS;
  assign from_ni_tgt.credit   = rx_credit[PORT_LOCAL] & RSP_VCS;
  assign in_east.credit       = rx_credit[PORT_EAST];
  assign in_west.credit       = rx_credit[PORT_WEST];
  assign in_north.credit      = rx_credit[PORT_NORTH];
  assign in_south.credit      = rx_credit[PORT_SOUTH];
  assign in_up.credit         = up_credit;
  assign in_down.credit       = down_credit;

  // Link status after reset
  logic up_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  assign from_ni_init.ready    = up_q;
  assign from_ni_tgt.ready     = up_q;
  assign in_east.ready         = up_q;
  assign in_west.ready         = up_q;
  assign in_north.ready        = up_q;
  assign in_south.ready        = up_q;
  assign in_up.ready           = up_q;
  assign in_down.ready         = up_q;

  // Outputs
  // The Local output register feeds both NIs and the class picks the link.
  assign to_ni_tgt.valid       = tx_valid[PORT_LOCAL] && !tx_vc[PORT_LOCAL][1];
  assign to_ni_tgt.vc          = tx_vc[PORT_LOCAL];
  assign to_ni_tgt.flit        = tx_flit[PORT_LOCAL];
  assign to_ni_init.valid      = tx_valid[PORT_LOCAL] && tx_vc[PORT_LOCAL][1];
  assign to_ni_init.vc         = tx_vc[PORT_LOCAL];
  assign to_ni_init.flit       = tx_flit[PORT_LOCAL];
  assign out_east.valid        = tx_valid[PORT_EAST];
  assign out_east.vc           = tx_vc[PORT_EAST];
  assign out_east.flit         = tx_flit[PORT_EAST];
  assign out_west.valid        = tx_valid[PORT_WEST];
  assign out_west.vc           = tx_vc[PORT_WEST];
  assign out_west.flit         = tx_flit[PORT_WEST];
  assign out_north.valid       = tx_valid[PORT_NORTH];
  assign out_north.vc          = tx_vc[PORT_NORTH];
  assign out_north.flit        = tx_flit[PORT_NORTH];
  assign out_south.valid       = tx_valid[PORT_SOUTH];
  assign out_south.vc          = tx_vc[PORT_SOUTH];
  assign out_south.flit        = tx_flit[PORT_SOUTH];
  assign out_up.valid          = tx_valid[PORT_UP];
  assign out_up.vc             = tx_vc[PORT_UP];
  assign out_up.flit           = tx_flit[PORT_UP];
  assign out_down.valid        = tx_valid[PORT_DOWN];
  assign out_down.vc           = tx_vc[PORT_DOWN];
  assign out_down.flit         = tx_flit[PORT_DOWN];

  // Announce the vertical flits a cycle ahead
  assign up_ahead_valid_o      = tx_ahead_valid[PORT_UP];
  assign up_ahead_vc_o         = tx_ahead_vc[PORT_UP];
  assign down_ahead_valid_o    = tx_ahead_valid[PORT_DOWN];
  assign down_ahead_vc_o       = tx_ahead_vc[PORT_DOWN];

  // Only the vertical outputs announce their flits
  logic unused_ahead;

  always_comb begin
    unused_ahead = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((port_e'(p) != PORT_UP) && (port_e'(p) != PORT_DOWN)) begin
        unused_ahead = unused_ahead ^ tx_ahead_valid[p] ^ (^tx_ahead_vc[p]);
      end
    end
  end

  assign tx_credit[PORT_LOCAL] = (to_ni_tgt.credit & REQ_VCS) | (to_ni_init.credit & RSP_VCS);
  assign tx_credit[PORT_EAST]  = out_east.credit;
  assign tx_credit[PORT_WEST]  = out_west.credit;
  assign tx_credit[PORT_NORTH] = out_north.credit;
  assign tx_credit[PORT_SOUTH] = out_south.credit;
  assign tx_credit[PORT_UP]    = out_up.credit;
  assign tx_credit[PORT_DOWN]  = out_down.credit;

  assign tx_ready[PORT_LOCAL]  = to_ni_tgt.ready || to_ni_init.ready;
  assign tx_ready[PORT_EAST]   = out_east.ready;
  assign tx_ready[PORT_WEST]   = out_west.ready;
  assign tx_ready[PORT_NORTH]  = out_north.ready;
  assign tx_ready[PORT_SOUTH]  = out_south.ready;
  assign tx_ready[PORT_UP]     = out_up.ready;
  assign tx_ready[PORT_DOWN]   = out_down.ready;

  // Power flags from the neighbors, registered by the tile
  // A link is up once the far router is alive and its input is ready. The vertical link reports
  // its session state as alive, so a bond bring-up also counts. An output is closed to new
  // packets and cost entries while its link is down or the far router asks to sleep.
  port_mask_t link_up;
  port_mask_t far_alive;
  port_mask_t far_sleep;
  port_mask_t closed;

  assign far_alive[PORT_LOCAL] = 1'b1;
  assign far_alive[PORT_EAST]  = in_east.alive;
  assign far_alive[PORT_WEST]  = in_west.alive;
  assign far_alive[PORT_NORTH] = in_north.alive;
  assign far_alive[PORT_SOUTH] = in_south.alive;
  assign far_alive[PORT_UP]    = in_up.alive;
  assign far_alive[PORT_DOWN]  = in_down.alive;

  assign far_sleep[PORT_LOCAL] = 1'b0;
  assign far_sleep[PORT_EAST]  = in_east.sleep;
  assign far_sleep[PORT_WEST]  = in_west.sleep;
  assign far_sleep[PORT_NORTH] = in_north.sleep;
  assign far_sleep[PORT_SOUTH] = in_south.sleep;
  assign far_sleep[PORT_UP]    = in_up.sleep;
  assign far_sleep[PORT_DOWN]  = in_down.sleep;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      link_up[p] = (port_e'(p) != PORT_LOCAL) && far_alive[p] && tx_ready[p];
    end
  end

  assign closed = (~link_up | far_sleep) & ~port_mask_t'(1 << PORT_LOCAL);

  // Cost sideband toward the neighbors; the NIs get none
  cost_msg_t cost_out;
  cost_msg_t [NUM_PORTS-1:0] cost_to;
  cost_msg_t [HORIZ_LAST:HORIZ_FIRST] cost_horiz_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cost_to[p] = closed[p] ? '0 : cost_out;
    end
  end

  // Register the masked entry toward each horizontal neighbor
  // The link toward the next tile then leaves a flop and its clamp, and the mask decoded from the
  // neighbor flags stays inside the tile. The vertical link registers its own entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost_horiz_q <= '0;
    end else begin
      for (int p = HORIZ_FIRST; p <= HORIZ_LAST; p++) begin
        cost_horiz_q[p] <= cost_to[p];
      end
    end
  end

  assign to_ni_tgt.cost        = '0;
  assign to_ni_init.cost       = '0;
  assign out_east.cost         = cost_horiz_q[PORT_EAST];
  assign out_west.cost         = cost_horiz_q[PORT_WEST];
  assign out_north.cost        = cost_horiz_q[PORT_NORTH];
  assign out_south.cost        = cost_horiz_q[PORT_SOUTH];
  assign out_up.cost           = cost_to[PORT_UP];
  assign out_down.cost         = cost_to[PORT_DOWN];

  // Cost sideband from the neighbors
  cost_msg_t  [NUM_PORTS-1:0] cost_in;

  assign cost_in[PORT_LOCAL]   = '0;
  assign cost_in[PORT_EAST]    = in_east.cost;
  assign cost_in[PORT_WEST]    = in_west.cost;
  assign cost_in[PORT_NORTH]   = in_north.cost;
  assign cost_in[PORT_SOUTH]   = in_south.cost;
  assign cost_in[PORT_UP]      = in_up.cost;
  assign cost_in[PORT_DOWN]    = in_down.cost;

  assign to_ni_tgt.wake        = tx_wake[PORT_LOCAL];
  assign to_ni_init.wake       = tx_wake[PORT_LOCAL];
  assign out_east.wake         = wake_horiz_q[PORT_EAST];
  assign out_west.wake         = wake_horiz_q[PORT_WEST];
  assign out_north.wake        = wake_horiz_q[PORT_NORTH];
  assign out_south.wake        = wake_horiz_q[PORT_SOUTH];
  assign out_up.wake           = tx_wake[PORT_UP];
  assign out_down.wake         = tx_wake[PORT_DOWN];

  // The tile drives the power flags from its always-on domain, so the router's own copies only
  // say that it is out of reset
  assign to_ni_tgt.alive       = up_q;
  assign to_ni_init.alive      = up_q;
  assign out_east.alive        = up_q;
  assign out_west.alive        = up_q;
  assign out_north.alive       = up_q;
  assign out_south.alive       = up_q;
  assign out_up.alive          = up_q;
  assign out_down.alive        = up_q;
  assign to_ni_tgt.sleep       = 1'b0;
  assign to_ni_init.sleep      = 1'b0;
  assign out_east.sleep        = 1'b0;
  assign out_west.sleep        = 1'b0;
  assign out_north.sleep       = 1'b0;
  assign out_south.sleep       = 1'b0;
  assign out_up.sleep          = 1'b0;
  assign out_down.sleep        = 1'b0;
  assign from_ni_init.hold     = 1'b0;
  assign from_ni_tgt.hold      = 1'b0;
  assign in_east.hold          = 1'b0;
  assign in_west.hold          = 1'b0;
  assign in_north.hold         = 1'b0;
  assign in_south.hold         = 1'b0;
  assign in_up.hold            = 1'b0;
  assign in_down.hold          = 1'b0;

  // Credits are advertised only to a sender that is alive and awake, and a sender that goes
  // down is owed its whole depth again. A sender that asks to sleep gets back only the credits of
  // flits it sent. The vertical link keeps its own account across the bond.
  port_mask_t advertise;
  port_mask_t repay;
  port_mask_t restart;

  assign advertise[PORT_LOCAL] = 1'b0;
  assign repay[PORT_LOCAL]     = 1'b0;
  assign restart[PORT_LOCAL]   = 1'b0;

  always_comb begin
    for (int p = int'(PORT_EAST); p < NUM_PORTS; p++) begin
      if ((port_e'(p) == PORT_UP) || (port_e'(p) == PORT_DOWN)) begin
        advertise[p] = 1'b1;
        repay[p]     = 1'b1;
        restart[p]   = 1'b0;
      end else begin
        advertise[p] = far_alive[p] && !far_sleep[p];
        repay[p]     = far_alive[p];
        restart[p]   = !far_alive[p];
      end
    end
  end

  logic [NUM_VCS-1:0] local_advertise;
  logic [NUM_VCS-1:0] local_repay;
  logic [NUM_VCS-1:0] local_restart;

  assign local_advertise = ({NUM_VCS{from_ni_init.alive && !from_ni_init.sleep}} & REQ_VCS)
      | ({NUM_VCS{from_ni_tgt.alive && !from_ni_tgt.sleep}} & RSP_VCS);
  assign local_repay = ({NUM_VCS{from_ni_init.alive}} & REQ_VCS)
      | ({NUM_VCS{from_ni_tgt.alive}} & RSP_VCS);
  assign local_restart = ({NUM_VCS{!from_ni_init.alive}} & REQ_VCS)
      | ({NUM_VCS{!from_ni_tgt.alive}} & RSP_VCS);

  // Inputs not used by this router yet
  logic unused_link;
  assign unused_link = ^{
      from_ni_init.cost,
      from_ni_init.wake,
      from_ni_tgt.cost,
      from_ni_tgt.wake,
      in_east.wake,
      in_west.wake,
      in_north.wake,
      in_south.wake,
      in_up.wake,
      in_down.wake,
      to_ni_tgt.credit & RSP_VCS,
      to_ni_init.credit & REQ_VCS,
      to_ni_tgt.hold,
      to_ni_init.hold,
      out_east.hold,
      out_west.hold,
      out_north.hold,
      out_south.hold,
      out_up.hold,
      out_down.hold,
      cost_to[PORT_LOCAL],
      advertise[PORT_LOCAL],
      repay[PORT_LOCAL],
      restart[PORT_LOCAL]
  };

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.inject_hold, cfg_i.gate_threshold, cfg_i.off_threshold};

  // Allocator and output stage wiring
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               req_valid;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               req_head;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               req_tail;
  port_e      [NUM_PORTS-1:0][NUM_VCS-1:0]               req_out;
  logic       [NUM_PORTS-1:0]                            in_grant;
  logic       [NUM_PORTS-1:0][   VC_W-1:0]               in_grant_vc;
  logic       [NUM_PORTS-1:0]                            out_grant;
  port_e      [NUM_PORTS-1:0]                            out_grant_in;
  logic       [NUM_PORTS-1:0][   VC_W-1:0]               out_grant_vc;
  logic       [NUM_PORTS-1:0]                            out_grant_tail;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               out_alloc;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               out_free;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               out_credit_nz;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][CREDIT_W-1:0] out_count;
  flit_t      [NUM_PORTS-1:0]                            s2_flit;
  logic       [NUM_PORTS-1:0]                            s2_valid;
  port_mask_t [NUM_PORTS-1:0]                            port_wake;
  logic       [NUM_PORTS-1:0]                            port_idle;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               port_owed;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]               port_restart;
  logic                                                  xbar_idle;

  // Rank table and sleep flags for selection, from flops of the cost unit
  rank_t      [NUM_NODES-1:0] rank_table;
  port_mask_t                 rank_asleep;

  // Input ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
    if (p == PORT_LOCAL) begin : g_local
      bn_inport #(
          .DEPTH(DEPTH_LOCAL),
          .SPLIT(1'b1)
      ) u_inport (
          .clk         (clk),
          .rst_n       (rst_n),
          .advertise_i (local_advertise),
          .repay_i     (local_repay),
          .restart_i   (local_restart),
          .node_i      (node_i),
          .mode_i      (cfg_i.route_mode),
          .sel_i       (cfg_i.sel_mode),
          .link_valid_i({from_ni_tgt.valid, rx_valid[p]}),
          .link_vc_i   ({from_ni_tgt.vc, rx_vc[p]}),
          .link_flit_i ({from_ni_tgt.flit, rx_flit[p]}),
          .credit_o    (rx_credit[p]),
          .out_count_i (out_count),
          .rank_i      (rank_table),
          .asleep_i    (rank_asleep),
          .req_valid_o (req_valid[p]),
          .req_head_o  (req_head[p]),
          .req_tail_o  (req_tail[p]),
          .req_out_o   (req_out[p]),
          .grant_i     (in_grant[p]),
          .grant_vc_i  (in_grant_vc[p]),
          .flit_valid_o(s2_valid[p]),
          .flit_o      (s2_flit[p]),
          .wake_o      (port_wake[p]),
          .idle_o      (port_idle[p]),
          .owed_o      (port_owed[p])
      );
    end else begin : g_link
      localparam bit VERTICAL = (p == PORT_UP) || (p == PORT_DOWN);

      bn_inport #(
          .DEPTH     (VERTICAL ? DEPTH_VERT : DEPTH_HORIZ),
          .SPLIT     (1'b0),
          .CREDIT_REG(!(VERTICAL && VERT_CREDIT_UNREG))
      ) u_inport (
          .clk         (clk),
          .rst_n       (rst_n),
          .advertise_i ({NUM_VCS{advertise[p]}}),
          .repay_i     ({NUM_VCS{repay[p]}}),
          .restart_i   ({NUM_VCS{restart[p]}}),
          .node_i      (node_i),
          .mode_i      (cfg_i.route_mode),
          .sel_i       (cfg_i.sel_mode),
          .link_valid_i(rx_valid[p]),
          .link_vc_i   (rx_vc[p]),
          .link_flit_i (rx_flit[p]),
          .credit_o    (rx_credit[p]),
          .out_count_i (out_count),
          .rank_i      (rank_table),
          .asleep_i    (rank_asleep),
          .req_valid_o (req_valid[p]),
          .req_head_o  (req_head[p]),
          .req_tail_o  (req_tail[p]),
          .req_out_o   (req_out[p]),
          .grant_i     (in_grant[p]),
          .grant_vc_i  (in_grant_vc[p]),
          .flit_valid_o(s2_valid[p]),
          .flit_o      (s2_flit[p]),
          .wake_o      (port_wake[p]),
          .idle_o      (port_idle[p]),
          .owed_o      (port_owed[p])
      );
    end
  end

  // Complete the vertical inputs' credits
  // Such an input drives only its registered owed flags, and the allocator adds the slot that S1
  // frees from its grant, so the vertical link's lending is the only logic after it.
  localparam port_mask_t FREE_RETURN = VERT_CREDIT_UNREG
      ? port_mask_t'((1 << PORT_UP) | (1 << PORT_DOWN)) : '0;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0] in_credit;

  assign up_credit   = in_credit[PORT_UP];
  assign down_credit = in_credit[PORT_DOWN];

  // The other inputs return their credits themselves
  logic unused_in_credit;

  always_comb begin
    unused_in_credit = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((port_e'(p) != PORT_UP) && (port_e'(p) != PORT_DOWN)) begin
        unused_in_credit = unused_in_credit ^ (^in_credit[p]);
      end
    end
  end

  // Let a vertical credit be spent in the cycle it arrives
  // The vertical link decides it from its own flops, and spending it at once keeps the vertical
  // credit loop at eight cycles. It reaches the allocator beside the output stage, which counts
  // it like any other credit, and the allocator joins the two.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] alloc_credit_new;

  always_comb begin
    alloc_credit_new = '0;
    if (VERT_CREDIT_UNREG) begin
      alloc_credit_new[PORT_UP]   = tx_credit[PORT_UP];
      alloc_credit_new[PORT_DOWN] = tx_credit[PORT_DOWN];
    end
  end

  // Find heads that wait for a closed output
  port_mask_t head_waits;
  port_mask_t wait_wake_q;

  always_comb begin
    head_waits = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (req_valid[p][v] && req_head[p][v]) head_waits[req_out[p][v]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_wake_q <= '0;
    end else begin
      wait_wake_q <= head_waits & closed;
    end
  end

  // Wake requests by output
  always_comb begin
    tx_wake = wait_wake_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      tx_wake = tx_wake | port_wake[p];
    end
  end

  // Register the wake toward each horizontal neighbor after the OR
  // This keeps the OR of the input ports' flags off the link toward the next tile, at one cycle
  // of lookahead. The vertical link stretches and registers its own wake.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_horiz_q <= '0;
    end else begin
      for (int p = HORIZ_FIRST; p <= HORIZ_LAST; p++) begin
        wake_horiz_q[p] <= tx_wake[p];
      end
    end
  end

  // Start no new packet on a closed output
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] out_open;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      out_open[p] = closed[p] ? '0 : out_free[p];
    end
  end

  // Allocation
  bn_alloc #(
      .FREE_RETURN(FREE_RETURN)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid_i     (req_valid),
      .req_head_i      (req_head),
      .req_tail_i      (req_tail),
      .req_out_i       (req_out),
      .out_free_i      (out_open),
      .out_credit_i    (out_credit_nz),
      .out_credit_new_i(alloc_credit_new),
      .in_grant_o      (in_grant),
      .in_grant_vc_o   (in_grant_vc),
      .out_grant_o     (out_grant),
      .out_grant_in_o  (out_grant_in),
      .out_grant_vc_o  (out_grant_vc),
      .out_grant_tail_o(out_grant_tail),
      .out_alloc_o     (out_alloc),
      .in_owed_i       (rx_credit),
      .in_credit_o     (in_credit)
  );

  // Count the vertical outputs toward idle only while their session is up
  port_mask_t idle_ports;

  always_comb begin
    idle_ports = '1;
    idle_ports[PORT_UP] = link_up[PORT_UP];
    idle_ports[PORT_DOWN] = link_up[PORT_DOWN];
  end

  // Crossbar and outputs
  bn_xbar_out u_xbar_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .grant_i      (out_grant),
      .grant_in_i   (out_grant_in),
      .grant_vc_i   (out_grant_vc),
      .grant_tail_i (out_grant_tail),
      .alloc_i      (out_alloc),
      .in_flit_i    (s2_flit),
      .credit_i     (tx_credit),
      .ready_i      (tx_ready),
      .idle_ports_i (idle_ports),
      .out_valid_o  (tx_valid),
      .out_vc_o     (tx_vc),
      .out_flit_o   (tx_flit),
      .ahead_valid_o(tx_ahead_valid),
      .ahead_vc_o   (tx_ahead_vc),
      .free_o       (out_free),
      .credit_nz_o  (out_credit_nz),
      .count_o      (out_count),
      .drained_o    (drained_o),
      .idle_o       (xbar_idle)
  );

  // Count the flits routed, one cycle late
  // The grants settle at the end of allocation, so the count is registered before it reaches
  // the cost unit and the tile's status output.
  logic [ROUTED_W-1:0] routed;

  always_comb begin
    routed = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      routed = routed + ROUTED_W'(out_grant[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      routed_o <= '0;
    end else begin
      routed_o <= routed;
    end
  end

  // Cost network
  logic cost_idle;

  bn_cost #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_cost (
      .clk          (clk),
      .rst_n        (rst_n),
      .node_i       (node_i),
      .mode_i       (cfg_i.route_mode),
      .decay_shift_i(cfg_i.cost_decay_shift),
      .clamp_i      (cfg_i.cost_clamp),
      .hyst_i       (cfg_i.cost_hyst),
      .routed_i     (routed_o),
      .link_up_i    (~closed & ~port_mask_t'(1 << PORT_LOCAL)),
      .asleep_i     (closed & ~tx_wake),
      .cost_i       (cost_in),
      .cost_o       (cost_out),
      .rank_o       (rank_table),
      .asleep_o     (rank_asleep),
      .idle_o       (cost_idle)
  );

  // Count the slots owed to a sender that is down as idle
  // Such a slot is returned only once the sender is back, and the restart reloads the count.
  logic [NUM_PORTS-1:0] port_quiet;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_restart[p] = (port_e'(p) == PORT_LOCAL) ? local_restart : {NUM_VCS{restart[p]}};
      port_quiet[p]   = port_idle[p] && ((port_owed[p] & ~port_restart[p]) == '0);
    end
  end

  // Count a registered cost entry or wake toward a horizontal neighbor as work
  // The clock must not stop while one of them is held on the link.
  logic horiz_quiet;

  always_comb begin
    horiz_quiet = (wake_horiz_q == '0);
    for (int p = HORIZ_FIRST; p <= HORIZ_LAST; p++) begin
      horiz_quiet = horiz_quiet && !cost_horiz_q[p].valid;
    end
  end

  // Router idle
  logic unused_s2_valid;
  assign unused_s2_valid = ^s2_valid;
  assign idle_o = (&port_quiet) && xbar_idle && cost_idle && horiz_quiet;

endmodule
