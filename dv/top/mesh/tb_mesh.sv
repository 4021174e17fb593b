// Mesh testbench

module tb_mesh
  import bn_pkg::*;
  import bn_dv_pkg::*;
  import bn_ref_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    parameter int unsigned MESH_Z = 4
);

  localparam int unsigned T = MESH_X * MESH_Y;
  localparam int unsigned N = T * MESH_Z;
  localparam int unsigned PERIOD = 2500;
  localparam logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT;
  localparam int unsigned FWD_W = $bits(bond_fwd_t);
  localparam int unsigned BWD_W = $bits(bond_bwd_t);
  localparam int unsigned TIER_W = $bits(bond_tier_t);

  // Models, slices and the scoreboard name a node by its address field {z, y, x}, which
  // differs from the port index when the mesh is smaller than 4x4 in a tier.
  localparam int unsigned TIER_IDS = 1 << (2 * COORD_W);

  function automatic int unsigned node_id(int unsigned n);
    return (n / T) * TIER_IDS + ((n % T) / MESH_X) * (1 << COORD_W) + (n % MESH_X);
  endfunction

  // Clocks and resets
  logic [MESH_Z-1:0] clk;
  logic [MESH_Z-1:0] por_n;
  logic [MESH_Z-1:0] rst_n;
  logic [MESH_Z-1:0] dev_rst_n;

  assign dev_rst_n = por_n & rst_n;

  bn_clk_gen #(
      .NUM(MESH_Z),
      .PERIOD(PERIOD)
  ) u_clk (
      .clk(clk)
  );

  // Initiator ports by node
  logic [N-1:0] s_awvalid;
  logic [N-1:0] s_awready;
  logic [N-1:0][AXI_ID_W-1:0] s_awid;
  logic [N-1:0][AXI_ADDR_W-1:0] s_awaddr;
  logic [N-1:0][AXI_LEN_W-1:0] s_awlen;
  logic [N-1:0][3-1:0] s_awsize;
  logic [N-1:0][2-1:0] s_awburst;
  logic [N-1:0] s_awlock;
  logic [N-1:0][4-1:0] s_awcache;
  logic [N-1:0][3-1:0] s_awprot;
  logic [N-1:0][4-1:0] s_awqos;
  logic [N-1:0] s_wvalid;
  logic [N-1:0] s_wready;
  logic [N-1:0][AXI_DATA_W-1:0] s_wdata;
  logic [N-1:0][AXI_STRB_W-1:0] s_wstrb;
  logic [N-1:0] s_wlast;
  logic [N-1:0] s_bvalid;
  logic [N-1:0] s_bready;
  logic [N-1:0][AXI_ID_W-1:0] s_bid;
  logic [N-1:0][2-1:0] s_bresp;
  logic [N-1:0] s_arvalid;
  logic [N-1:0] s_arready;
  logic [N-1:0][AXI_ID_W-1:0] s_arid;
  logic [N-1:0][AXI_ADDR_W-1:0] s_araddr;
  logic [N-1:0][AXI_LEN_W-1:0] s_arlen;
  logic [N-1:0][3-1:0] s_arsize;
  logic [N-1:0][2-1:0] s_arburst;
  logic [N-1:0] s_arlock;
  logic [N-1:0][4-1:0] s_arcache;
  logic [N-1:0][3-1:0] s_arprot;
  logic [N-1:0][4-1:0] s_arqos;
  logic [N-1:0] s_rvalid;
  logic [N-1:0] s_rready;
  logic [N-1:0][AXI_ID_W-1:0] s_rid;
  logic [N-1:0][AXI_DATA_W-1:0] s_rdata;
  logic [N-1:0][2-1:0] s_rresp;
  logic [N-1:0] s_rlast;

  // Slice ports by node
  logic [N-1:0] m_awvalid;
  logic [N-1:0] m_awready;
  logic [N-1:0][AXI_ID_W-1:0] m_awid;
  logic [N-1:0][AXI_ADDR_W-1:0] m_awaddr;
  logic [N-1:0][AXI_LEN_W-1:0] m_awlen;
  logic [N-1:0][3-1:0] m_awsize;
  logic [N-1:0][2-1:0] m_awburst;
  logic [N-1:0] m_awlock;
  logic [N-1:0][4-1:0] m_awcache;
  logic [N-1:0][3-1:0] m_awprot;
  logic [N-1:0][4-1:0] m_awqos;
  logic [N-1:0] m_wvalid;
  logic [N-1:0] m_wready;
  logic [N-1:0][AXI_DATA_W-1:0] m_wdata;
  logic [N-1:0][AXI_STRB_W-1:0] m_wstrb;
  logic [N-1:0] m_wlast;
  logic [N-1:0] m_bvalid;
  logic [N-1:0] m_bready;
  logic [N-1:0][AXI_ID_W-1:0] m_bid;
  logic [N-1:0][2-1:0] m_bresp;
  logic [N-1:0] m_arvalid;
  logic [N-1:0] m_arready;
  logic [N-1:0][AXI_ID_W-1:0] m_arid;
  logic [N-1:0][AXI_ADDR_W-1:0] m_araddr;
  logic [N-1:0][AXI_LEN_W-1:0] m_arlen;
  logic [N-1:0][3-1:0] m_arsize;
  logic [N-1:0][2-1:0] m_arburst;
  logic [N-1:0] m_arlock;
  logic [N-1:0][4-1:0] m_arcache;
  logic [N-1:0][3-1:0] m_arprot;
  logic [N-1:0][4-1:0] m_arqos;
  logic [N-1:0] m_rvalid;
  logic [N-1:0] m_rready;
  logic [N-1:0][AXI_ID_W-1:0] m_rid;
  logic [N-1:0][AXI_DATA_W-1:0] m_rdata;
  logic [N-1:0][2-1:0] m_rresp;
  logic [N-1:0] m_rlast;

  // Bond
  logic [MESH_Z-1:0][T-1:0][FWD_W-1:0] up_fwd_o;
  logic [MESH_Z-1:0][T-1:0][BWD_W-1:0] up_bwd_i;
  logic [MESH_Z-1:0][T-1:0][FWD_W-1:0] up_fwd_i;
  logic [MESH_Z-1:0][T-1:0][BWD_W-1:0] up_bwd_o;
  logic [MESH_Z-1:0][T-1:0][FWD_W-1:0] down_fwd_o;
  logic [MESH_Z-1:0][T-1:0][BWD_W-1:0] down_bwd_i;
  logic [MESH_Z-1:0][T-1:0][FWD_W-1:0] down_fwd_i;
  logic [MESH_Z-1:0][T-1:0][BWD_W-1:0] down_bwd_o;
  logic [MESH_Z-1:0][TIER_W-1:0] up_tier_o;
  logic [MESH_Z-1:0][TIER_W-1:0] up_tier_i;
  logic [MESH_Z-1:0][TIER_W-1:0] down_tier_o;
  logic [MESH_Z-1:0][TIER_W-1:0] down_tier_i;

  // Registers and power controller
  logic [MESH_Z-1:0] psel;
  logic [MESH_Z-1:0] penable;
  logic [MESH_Z-1:0] pwrite;
  logic [MESH_Z-1:0][11:0] paddr;
  logic [MESH_Z-1:0][31:0] pwdata;
  logic [MESH_Z-1:0][3:0] pstrb;
  logic [MESH_Z-1:0][2:0] pprot;
  logic [MESH_Z-1:0][31:0] prdata;
  logic [MESH_Z-1:0] pready;
  logic [MESH_Z-1:0] pslverr;
  logic [MESH_Z-1:0][T-1:0] pctl_off_req;
  logic [MESH_Z-1:0][T-1:0] pctl_off_ack;

  for (genvar z = 0; z < MESH_Z; z++) begin : g_tier
    bn_tier #(
        .MESH_X  (MESH_X),
        .MESH_Y  (MESH_Y),
        .MESH_Z  (MESH_Z),
        .MAP_BASE(MAP_BASE)
    ) u_tier (
        .clk(clk[z]),
        .por_n(por_n[z]),
        .rst_n(rst_n[z]),
        .tier_id(COORD_W'(z)),
        .s_awvalid(s_awvalid[z*T+:T]),
        .s_awready(s_awready[z*T+:T]),
        .s_awid(s_awid[z*T+:T]),
        .s_awaddr(s_awaddr[z*T+:T]),
        .s_awlen(s_awlen[z*T+:T]),
        .s_awsize(s_awsize[z*T+:T]),
        .s_awburst(s_awburst[z*T+:T]),
        .s_awlock(s_awlock[z*T+:T]),
        .s_awcache(s_awcache[z*T+:T]),
        .s_awprot(s_awprot[z*T+:T]),
        .s_awqos(s_awqos[z*T+:T]),
        .s_wvalid(s_wvalid[z*T+:T]),
        .s_wready(s_wready[z*T+:T]),
        .s_wdata(s_wdata[z*T+:T]),
        .s_wstrb(s_wstrb[z*T+:T]),
        .s_wlast(s_wlast[z*T+:T]),
        .s_bvalid(s_bvalid[z*T+:T]),
        .s_bready(s_bready[z*T+:T]),
        .s_bid(s_bid[z*T+:T]),
        .s_bresp(s_bresp[z*T+:T]),
        .s_arvalid(s_arvalid[z*T+:T]),
        .s_arready(s_arready[z*T+:T]),
        .s_arid(s_arid[z*T+:T]),
        .s_araddr(s_araddr[z*T+:T]),
        .s_arlen(s_arlen[z*T+:T]),
        .s_arsize(s_arsize[z*T+:T]),
        .s_arburst(s_arburst[z*T+:T]),
        .s_arlock(s_arlock[z*T+:T]),
        .s_arcache(s_arcache[z*T+:T]),
        .s_arprot(s_arprot[z*T+:T]),
        .s_arqos(s_arqos[z*T+:T]),
        .s_rvalid(s_rvalid[z*T+:T]),
        .s_rready(s_rready[z*T+:T]),
        .s_rid(s_rid[z*T+:T]),
        .s_rdata(s_rdata[z*T+:T]),
        .s_rresp(s_rresp[z*T+:T]),
        .s_rlast(s_rlast[z*T+:T]),
        .m_awvalid(m_awvalid[z*T+:T]),
        .m_awready(m_awready[z*T+:T]),
        .m_awid(m_awid[z*T+:T]),
        .m_awaddr(m_awaddr[z*T+:T]),
        .m_awlen(m_awlen[z*T+:T]),
        .m_awsize(m_awsize[z*T+:T]),
        .m_awburst(m_awburst[z*T+:T]),
        .m_awlock(m_awlock[z*T+:T]),
        .m_awcache(m_awcache[z*T+:T]),
        .m_awprot(m_awprot[z*T+:T]),
        .m_awqos(m_awqos[z*T+:T]),
        .m_wvalid(m_wvalid[z*T+:T]),
        .m_wready(m_wready[z*T+:T]),
        .m_wdata(m_wdata[z*T+:T]),
        .m_wstrb(m_wstrb[z*T+:T]),
        .m_wlast(m_wlast[z*T+:T]),
        .m_bvalid(m_bvalid[z*T+:T]),
        .m_bready(m_bready[z*T+:T]),
        .m_bid(m_bid[z*T+:T]),
        .m_bresp(m_bresp[z*T+:T]),
        .m_arvalid(m_arvalid[z*T+:T]),
        .m_arready(m_arready[z*T+:T]),
        .m_arid(m_arid[z*T+:T]),
        .m_araddr(m_araddr[z*T+:T]),
        .m_arlen(m_arlen[z*T+:T]),
        .m_arsize(m_arsize[z*T+:T]),
        .m_arburst(m_arburst[z*T+:T]),
        .m_arlock(m_arlock[z*T+:T]),
        .m_arcache(m_arcache[z*T+:T]),
        .m_arprot(m_arprot[z*T+:T]),
        .m_arqos(m_arqos[z*T+:T]),
        .m_rvalid(m_rvalid[z*T+:T]),
        .m_rready(m_rready[z*T+:T]),
        .m_rid(m_rid[z*T+:T]),
        .m_rdata(m_rdata[z*T+:T]),
        .m_rresp(m_rresp[z*T+:T]),
        .m_rlast(m_rlast[z*T+:T]),
        .psel(psel[z]),
        .penable(penable[z]),
        .pwrite(pwrite[z]),
        .paddr(paddr[z]),
        .pwdata(pwdata[z]),
        .pstrb(pstrb[z]),
        .pprot(pprot[z]),
        .prdata(prdata[z]),
        .pready(pready[z]),
        .pslverr(pslverr[z]),
        .pctl_off_req(pctl_off_req[z]),
        .pctl_off_ack(pctl_off_ack[z]),
        .bond_up_fwd_o(up_fwd_o[z]),
        .bond_up_bwd_i(up_bwd_i[z]),
        .bond_up_fwd_i(up_fwd_i[z]),
        .bond_up_bwd_o(up_bwd_o[z]),
        .bond_down_fwd_o(down_fwd_o[z]),
        .bond_down_bwd_i(down_bwd_i[z]),
        .bond_down_fwd_i(down_fwd_i[z]),
        .bond_down_bwd_o(down_bwd_o[z]),
        .bond_up_tier_o(up_tier_o[z]),
        .bond_up_tier_i(up_tier_i[z]),
        .bond_down_tier_o(down_tier_o[z]),
        .bond_down_tier_i(down_tier_i[z])
    );
  end

  // Register port drivers and power controller models
`include "tb_mesh_apb.svh"
`include "tb_mesh_pctl.svh"

  bn_bond_model #(
      .NUM_TIERS(MESH_Z),
      .T(T)
  ) u_bond (
      .up_fwd_o(up_fwd_o),
      .up_bwd_o(up_bwd_o),
      .down_fwd_o(down_fwd_o),
      .down_bwd_o(down_bwd_o),
      .up_tier_o(up_tier_o),
      .down_tier_o(down_tier_o),
      .up_fwd_i(up_fwd_i),
      .up_bwd_i(up_bwd_i),
      .down_fwd_i(down_fwd_i),
      .down_bwd_i(down_bwd_i),
      .up_tier_i(up_tier_i),
      .down_tier_i(down_tier_i)
  );

  // Generator controls and status
  logic [N-1:0] gen_enable;
  int unsigned gen_quota[N];
  logic [NUM_NODES-1:0] gen_target[N];
  int unsigned gen_issued[N];
  int unsigned gen_open[N];
  int unsigned gen_reads_open[N];
  int unsigned gen_writes_open[N];
  int unsigned gen_reads_peak[N];
  int unsigned gen_writes_peak[N];

  // Port timestamps for the latency test
  time s_ar_hs[N];
  time s_wlast_hs[N];
  time s_r_first[N];
  time s_b_first[N];
  time m_ar_first[N];
  time m_aw_first[N];
  time m_rlast_hs[N];
  time m_b_hs[N];

  for (genvar n = 0; n < N; n++) begin : g_node
    localparam int unsigned Z = n / T;

    bn_node_harness u_node (
        .clk(clk[Z]),
        .pin_rst_n(dev_rst_n[Z]),
        .node_i(node_id(n)),
        .init_seed_i(n + 1),
        .slice_seed_i(n + 101),
        .index_i(n),
        .enable(gen_enable[n]),
        .quota(gen_quota[n]),
        .target_mask(gen_target[n]),
        .issued(gen_issued[n]),
        .open_count(gen_open[n]),
        .reads_open(gen_reads_open[n]),
        .writes_open(gen_writes_open[n]),
        .reads_peak(gen_reads_peak[n]),
        .writes_peak(gen_writes_peak[n]),
        .s_awvalid(s_awvalid[n]),
        .s_awready(s_awready[n]),
        .s_awid(s_awid[n]),
        .s_awaddr(s_awaddr[n]),
        .s_awlen(s_awlen[n]),
        .s_awsize(s_awsize[n]),
        .s_awburst(s_awburst[n]),
        .s_awlock(s_awlock[n]),
        .s_awcache(s_awcache[n]),
        .s_awprot(s_awprot[n]),
        .s_awqos(s_awqos[n]),
        .s_wvalid(s_wvalid[n]),
        .s_wready(s_wready[n]),
        .s_wdata(s_wdata[n]),
        .s_wstrb(s_wstrb[n]),
        .s_wlast(s_wlast[n]),
        .s_bvalid(s_bvalid[n]),
        .s_bready(s_bready[n]),
        .s_bid(s_bid[n]),
        .s_bresp(s_bresp[n]),
        .s_arvalid(s_arvalid[n]),
        .s_arready(s_arready[n]),
        .s_arid(s_arid[n]),
        .s_araddr(s_araddr[n]),
        .s_arlen(s_arlen[n]),
        .s_arsize(s_arsize[n]),
        .s_arburst(s_arburst[n]),
        .s_arlock(s_arlock[n]),
        .s_arcache(s_arcache[n]),
        .s_arprot(s_arprot[n]),
        .s_arqos(s_arqos[n]),
        .s_rvalid(s_rvalid[n]),
        .s_rready(s_rready[n]),
        .s_rid(s_rid[n]),
        .s_rdata(s_rdata[n]),
        .s_rresp(s_rresp[n]),
        .s_rlast(s_rlast[n]),
        .m_awvalid(m_awvalid[n]),
        .m_awready(m_awready[n]),
        .m_awid(m_awid[n]),
        .m_awaddr(m_awaddr[n]),
        .m_awlen(m_awlen[n]),
        .m_awsize(m_awsize[n]),
        .m_awburst(m_awburst[n]),
        .m_awlock(m_awlock[n]),
        .m_awcache(m_awcache[n]),
        .m_awprot(m_awprot[n]),
        .m_awqos(m_awqos[n]),
        .m_wvalid(m_wvalid[n]),
        .m_wready(m_wready[n]),
        .m_wdata(m_wdata[n]),
        .m_wstrb(m_wstrb[n]),
        .m_wlast(m_wlast[n]),
        .m_bvalid(m_bvalid[n]),
        .m_bready(m_bready[n]),
        .m_bid(m_bid[n]),
        .m_bresp(m_bresp[n]),
        .m_arvalid(m_arvalid[n]),
        .m_arready(m_arready[n]),
        .m_arid(m_arid[n]),
        .m_araddr(m_araddr[n]),
        .m_arlen(m_arlen[n]),
        .m_arsize(m_arsize[n]),
        .m_arburst(m_arburst[n]),
        .m_arlock(m_arlock[n]),
        .m_arcache(m_arcache[n]),
        .m_arprot(m_arprot[n]),
        .m_arqos(m_arqos[n]),
        .m_rvalid(m_rvalid[n]),
        .m_rready(m_rready[n]),
        .m_rid(m_rid[n]),
        .m_rdata(m_rdata[n]),
        .m_rresp(m_rresp[n]),
        .m_rlast(m_rlast[n])
    );

    // Stamp the first cycle of each new request or response
    logic s_r_busy;
    logic s_b_busy;
    logic m_ar_busy;
    logic m_aw_busy;

    always @(posedge clk[Z]) begin
      if (s_arvalid[n] && s_arready[n]) s_ar_hs[n] = $time;
      if (s_wvalid[n] && s_wready[n] && s_wlast[n]) s_wlast_hs[n] = $time;
      if (s_rvalid[n] && !s_r_busy) s_r_first[n] = $time;
      if (s_bvalid[n] && !s_b_busy) s_b_first[n] = $time;
      if (m_arvalid[n] && !m_ar_busy) m_ar_first[n] = $time;
      if (m_awvalid[n] && !m_aw_busy) m_aw_first[n] = $time;
      if (m_rvalid[n] && m_rready[n] && m_rlast[n]) m_rlast_hs[n] = $time;
      if (m_bvalid[n] && m_bready[n]) m_b_hs[n] = $time;
      s_r_busy  <= s_rvalid[n] && !(s_rready[n] && s_rlast[n]);
      s_b_busy  <= s_bvalid[n] && !s_bready[n];
      m_ar_busy <= m_arvalid[n] && !m_arready[n];
      m_aw_busy <= m_awvalid[n] && !m_awready[n];
    end
  end

  // Test control
  string scenario;
  bn_ref_axi model;
  bn_ref_sb sb;
  bn_rand test_rng;
  longint unsigned cycle;
  longint unsigned max_cycles;
  int unsigned progress_every;
  bit finished;
  int unsigned checks_failed;
  string check_reason;

  always @(posedge clk[0]) cycle <= cycle + 1;

  // Show the tier status each tier sends over the bond
  function automatic void show_tier_status();
    for (int z = 0; z < MESH_Z; z++) begin
      bond_tier_t up;
      bond_tier_t down;
      up   = bond_tier_t'(up_tier_o[z]);
      down = bond_tier_t'(down_tier_o[z]);
      $display(
          "tier %0d status up: in_reset %0d busy %0d held_busy %0d, down: in_reset %0d busy %0d held_busy %0d",
          z, up.in_reset, up.busy, up.held_busy, down.in_reset, down.busy, down.held_busy);
    end
  endfunction

  task automatic fail(string reason);
    finished = 1'b1;
    show_tier_status();
    if (sb != null) begin
      sb.dump_open(10);
      sb.summary();
    end
    $display("TEST FAILED %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // Directed checks record the first failure and carry on
  function automatic void check(bit ok, string what);
    if (ok) begin
      $display("check passed: %s", what);
    end else begin
      $display("CHECK FAILED: %s", what);
      if (checks_failed == 0) check_reason = what;
      checks_failed++;
    end
  endfunction

  function automatic int unsigned total_issued();
    int unsigned sum;
    sum = 0;
    for (int n = 0; n < N; n++) sum += gen_issued[n];
    return sum;
  endfunction

  function automatic bit all_done();
    for (int n = 0; n < N; n++) begin
      if (gen_enable[n] && gen_issued[n] < gen_quota[n]) return 1'b0;
      if (gen_open[n] != 0 || directed_q[node_id(n)].size() != 0) return 1'b0;
    end
    return sb.open_count() == 0;
  endfunction

  // Watchdog and progress
  always @(posedge clk[0]) begin
    if (!finished && cycle > max_cycles)
      fail($sformatf("watchdog after %0d cycles with %0d transactions open", cycle, sb.open_count()
           ));
    if (!finished && progress_every != 0 && cycle != 0 && cycle % 64'(progress_every) == 0)
      $display(
          "%0t cycle %0d: %0d issued, %0d reads and %0d writes done, %0d open",
          $time,
          cycle,
          total_issued(),
          sb.reads_done,
          sb.writes_done,
          sb.open_count()
      );
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk[0]);
  endtask

  task automatic wait_done();
    while (!all_done()) @(posedge clk[0]);
  endtask

  // Give every selected generator another quota
  task automatic start_traffic(int unsigned quota, logic [N-1:0] nodes);
    for (int n = 0; n < N; n++) begin
      if (nodes[n]) begin
        gen_quota[n]  = gen_issued[n] + quota;
        gen_enable[n] = 1'b1;
      end
    end
  endtask

  // Pulse rst_n or por_n of the tiers in mask at an arbitrary phase
  task automatic pulse_reset(logic [MESH_Z-1:0] mask, bit use_por, int unsigned length);
    #(test_rng.range(1, PERIOD - 1));
    $display("%0t cycle %0d: %s asserted on tiers %b with %0d transactions open", $time, cycle,
             use_por ? "por_n" : "rst_n", mask, sb.open_count());
    for (int k = 0; k < MESH_Z; k++) if (mask[k]) sb.reset_begin(k * TIER_IDS, TIER_IDS);
    if (use_por) por_n = por_n & ~mask;
    else rst_n = rst_n & ~mask;
    wait_cycles(length);
    #(test_rng.range(1, PERIOD - 1));
    por_n = por_n | mask;
    rst_n = rst_n | mask;
    for (int k = 0; k < MESH_Z; k++) if (mask[k]) sb.reset_end();
    $display("%0t cycle %0d: reset released on tiers %b", $time, cycle, mask);
  endtask

  function automatic logic [N-1:0] tier_nodes(int unsigned z);
    logic [N-1:0] mask;
    mask = '0;
    for (int n = 0; n < N; n++) mask[n] = (n / T) == z;
    return mask;
  endfunction

  function automatic logic [NUM_NODES-1:0] tier_ids(int unsigned z);
    logic [NUM_NODES-1:0] mask;
    mask = '0;
    for (int n = 0; n < N; n++) if ((n / T) == z) mask[node_id(n)] = 1'b1;
    return mask;
  endfunction

  function automatic addr_t node_addr(int unsigned node, addr_t offset);
    return MAP_BASE + (addr_t'(node) << SLICE_OFFSET_W) + offset;
  endfunction

  function automatic bn_axi_txn make_write(addr_t addr, int unsigned id, int unsigned len);
    bn_axi_txn t;
    t = new();
    t.write = 1'b1;
    t.id    = id_t'(id);
    t.addr  = addr;
    t.len   = 8'(len);
    t.size  = 3'd5;
    t.burst = BURST_INCR;
    for (int b = 0; b <= int'(len); b++) begin
      t.data.push_back(test_rng.data());
      t.strb.push_back(beat_lanes(t.addr, t.size, t.len, t.burst, b));
    end
    return t;
  endfunction

  function automatic bn_axi_txn make_read(addr_t addr, int unsigned id, int unsigned len);
    bn_axi_txn t;
    t = new();
    t.write = 1'b0;
    t.id    = id_t'(id);
    t.addr  = addr;
    t.len   = 8'(len);
    t.size  = 3'd5;
    t.burst = BURST_INCR;
    return t;
  endfunction

  // Issue one directed request and wait for its answer
  task automatic run_txn(int unsigned node, bn_axi_txn t);
    directed_q[node].push_back(t);
    while (t.t_end == 0) @(posedge clk[0]);
  endtask

  function automatic bit same_data(bn_axi_txn got, bn_axi_txn expected);
    if (got.data.size() != expected.data.size()) return 1'b0;
    foreach (got.data[b]) if (got.data[b] != expected.data[b]) return 1'b0;
    return 1'b1;
  endfunction

  // Random traffic on every initiator, once recovery after power-on has had time to end
  task automatic run_random();
    int unsigned quota;
    quota = plusarg_uint("quota", 40);
    wait_cycles(plusarg_uint("start_delay", 200));
    start_traffic(quota, '1);
    wait_done();
  endtask

  // Reset in mid-traffic, then traffic again from the first cycle after reset
  task automatic run_reset(logic [MESH_Z-1:0] mask, bit use_por, logic [N-1:0] nodes);
    int unsigned quota;
    quota = plusarg_uint("quota", 40);
    wait_cycles(plusarg_uint("start_delay", 200));
    start_traffic(quota, nodes);
    wait_cycles(plusarg_uint("reset_at", 1500));
    pulse_reset(mask, use_por, plusarg_uint("reset_len", 20));
    start_traffic(quota, nodes);
    wait_done();
    check(1'b1, "traffic completed after the reset");
  endtask

  // A write held at its slice is aborted by a reset between source and target
  task automatic run_reset_write_order();
    int unsigned src;
    int unsigned dst;
    int unsigned other;
    addr_t addr;
    bn_axi_txn first;
    bn_axi_txn second;
    bn_axi_txn read;
    wait_cycles(plusarg_uint("start_delay", 200));
    src = node_id(0);
    dst = node_id(2 * T);
    other = node_id(3 * T);
    addr = node_addr(dst, 32'h0000_1000);
    slice_hold_req[dst] = 1'b1;
    first = make_write(addr, 1, 1);
    directed_q[src].push_back(first);
    wait_cycles(300);
    pulse_reset(4'b0010, 1'b0, 30);
    wait_cycles(100);
    slice_hold_req[dst] = 1'b0;
    while (first.t_end == 0) @(posedge clk[0]);
    check(first.resp[0] == RESP_SLVERR, $sformatf(
          "write held across the reset of tier 1 answered %0d, SLVERR expected", first.resp[0]));
    second = make_write(addr, 2, 1);
    run_txn(other, second);
    check(second.resp[0] == RESP_OKAY, "second write to the same address answered OKAY");
    wait_cycles(500);
    read = make_read(addr, 3, 1);
    run_txn(node_id(T), read);
    check(same_data(read, second), "read after both writes returns the second write's data");
  endtask

  // An old slice response must never answer a newer read
  task automatic run_reset_stale_read();
    int unsigned src;
    int unsigned dst;
    int unsigned tier;
    addr_t addr;
    bn_axi_txn old_write;
    bn_axi_txn old_read;
    bn_axi_txn new_write;
    bn_axi_txn new_read;
    wait_cycles(plusarg_uint("start_delay", 200));
    src = node_id(0);
    dst = node_id(2 * T + 2);
    tier = plusarg_uint("stale_reset_tier", 0);
    addr = node_addr(dst, 32'h0000_2000);
    old_write = make_write(addr, 3, 0);
    run_txn(src, old_write);
    slice_hold_rsp[dst] = 1'b1;
    old_read = make_read(addr, 3, 0);
    directed_q[src].push_back(old_read);
    wait_cycles(300);
    pulse_reset(MESH_Z'(1) << tier, 1'b0, 30);
    wait_cycles(50);
    new_write = make_write(addr, 3, 0);
    directed_q[src].push_back(new_write);
    wait_cycles(200);
    slice_hold_rsp[dst] = 1'b0;
    while (new_write.t_end == 0) @(posedge clk[0]);
    check(new_write.resp[0] == RESP_OKAY, "write after the reset answered OKAY");
    new_read = make_read(addr, 3, 0);
    run_txn(src, new_read);
    check(same_data(new_read, new_write), "read after the reset returns the new data");
    if (tier != 0)
      check(old_read.t_end != 0 && old_read.resp[0] == RESP_SLVERR,
            "read cut by the reset of the target tier answered SLVERR");
  endtask

  // Heavy reads between tiers 0 and 2 while tier 1 resets
  task automatic run_reset_heavy_reads();
    logic [N-1:0] nodes;
    nodes = tier_nodes(0) | tier_nodes(2);
    for (int n = 0; n < N; n++) gen_target[n] = (n / T == 0) ? tier_ids(2) : tier_ids(0);
    run_reset(4'b0010, 1'b0, nodes);
  endtask

  // Zero-load bounds of the Interface Specification, section Latency
  localparam int HOP_H_MAX = 3;
  localparam int HOP_V_MAX = 6;
  localparam int NI_MAX = 4;

  // Worst figures of one latency pass over the four paths
  typedef struct {
    int per_hop[3];
    int step[3];
    int ni_min;
    int ni_max;
    int far;
    int far_bound;
  } latency_figures_t;

  // Cycles of the receiving clock from one stamp to another, rounded up
  function automatic int ceil_cycles(longint span);
    if (span <= 0) return -int'((-span) / longint'(PERIOD));
    return int'((span + longint'(PERIOD) - 1) / longint'(PERIOD));
  endfunction

  // Zero-load latency from the ports at several distances, in the current routing mode
  task automatic measure_latency(string label, output latency_figures_t figures);
    int unsigned dests[$];
    int step_axis[$];
    int step_from[$];
    longint lat[4][$];
    int first[3];
    int last[3];
    int hops[3];
    int limit[3];
    int far_index;
    string path[4];
    string axis[3];

    // Walk x, then y, then z from node 0, one hop at a time, and end at the far corner
    dests.delete();
    step_axis.delete();
    step_from.delete();
    foreach (lat[p]) lat[p].delete();
    dests.push_back(0);
    step_axis.push_back(-1);
    step_from.push_back(0);
    for (int x = 1; x < int'(MESH_X); x++) begin
      step_from.push_back(dests.size() - 1);
      dests.push_back(x);
      step_axis.push_back(0);
    end
    for (int y = 1; y < int'(MESH_Y); y++) begin
      step_from.push_back(dests.size() - 1);
      dests.push_back(y * MESH_X + MESH_X - 1);
      step_axis.push_back(1);
    end
    for (int z = 1; z < int'(MESH_Z); z++) begin
      step_from.push_back(z == 1 ? 0 : dests.size() - 1);
      dests.push_back(z * T);
      step_axis.push_back(2);
    end
    far_index = dests.size();
    step_from.push_back(0);
    dests.push_back(N - 1);
    step_axis.push_back(3);

    path = '{"read request", "read response", "write request", "write response"};
    axis = '{"x", "y", "z"};
    limit = '{HOP_H_MAX, HOP_H_MAX, HOP_V_MAX};
    $display("latency method: one packet in flight, source node 0, tier phases %0d %0d %0d %0d ps,",
             plusarg_uint("phase0", 0), plusarg_uint("phase1", 0), plusarg_uint("phase2", 0),
             plusarg_uint("phase3", 0));
    $display("latency method: drift every %0d %0d %0d %0d edges. One-way time from the completing",
             plusarg_uint("drift_every0", 0), plusarg_uint("drift_every1", 0),
             plusarg_uint("drift_every2", 0), plusarg_uint("drift_every3", 0));
    $display("latency method: handshake at one port to the first valid cycle at the other, in");
    $display("latency method: cycles of the receiving clock rounded up. Per hop is the rise over");
    $display("latency method: every hop of one axis divided by their number, rounded up, and a");
    $display("latency method: step is the rise over one hop. Per NI is half of the distance-0");
    $display("latency method: figure less one hop in x. The far corner is judged against the sum");
    $display("latency method: of the bounds with the ejection taken as one horizontal hop.");
    foreach (dests[i]) begin
      bn_axi_txn   rd;
      bn_axi_txn   wr;
      int unsigned d;
      d  = dests[i];
      rd = make_read(node_addr(node_id(d), 32'h0000_0400), 0, 0);
      run_txn(node_id(0), rd);
      wait_cycles(20);
      check(rd.resp[0] == RESP_OKAY, $sformatf("%s: timed read to node %0d answered OKAY", label,
                                               node_id(d)));
      lat[0].push_back(longint'(m_ar_first[d]) - longint'(s_ar_hs[0]));
      lat[1].push_back(longint'(s_r_first[0]) - longint'(m_rlast_hs[d]));
      wr = make_write(node_addr(node_id(d), 32'h0000_0800), 0, 0);
      run_txn(node_id(0), wr);
      wait_cycles(20);
      check(wr.resp[0] == RESP_OKAY, $sformatf("%s: timed write to node %0d answered OKAY", label,
                                               node_id(d)));
      lat[2].push_back(longint'(m_aw_first[d]) - longint'(s_wlast_hs[0]));
      lat[3].push_back(longint'(s_b_first[0]) - longint'(m_b_hs[d]));
      $display("latency %s to node %0d (%0d horizontal, %0d vertical hops): %0d %0d %0d %0d cycles",
               label, node_id(d), (d % MESH_X) + ((d / MESH_X) % MESH_Y), d / T,
               ceil_cycles(lat[0][i]), ceil_cycles(lat[1][i]), ceil_cycles(lat[2][i]),
               ceil_cycles(lat[3][i]));
    end

    // Find where each axis starts and ends in the walk
    first = '{0, MESH_X - 1, 0};
    last  = '{MESH_X - 1, MESH_X + MESH_Y - 2, MESH_X + MESH_Y + MESH_Z - 3};
    hops  = '{MESH_X - 1, MESH_Y - 1, MESH_Z - 1};
    figures.per_hop = '{0, 0, 0};
    figures.step = '{0, 0, 0};
    figures.ni_min = 1 << 30;
    figures.ni_max = 0;
    figures.far = 0;
    figures.far_bound = 2 * NI_MAX + HOP_H_MAX * (hops[0] + hops[1] + 1) + HOP_V_MAX * hops[2];

    // Judge each path by axis, by single hop, per NI and to the far corner
    for (int p = 0; p < 4; p++) begin
      int per_hop[3];
      int step[3];
      int ni;
      int far;
      longint rise[3];
      step = '{0, 0, 0};
      for (int i = 1; i < far_index; i++) begin
        int cycles;
        cycles = ceil_cycles(lat[p][i] - lat[p][step_from[i]]);
        if (cycles > step[step_axis[i]]) step[step_axis[i]] = cycles;
      end
      for (int a = 0; a < 3; a++) begin
        rise[a] = lat[p][last[a]] - lat[p][first[a]];
        per_hop[a] = hops[a] == 0 ? 0 : ceil_cycles((rise[a] + hops[a] - 1) / hops[a]);
        if (per_hop[a] > figures.per_hop[a]) figures.per_hop[a] = per_hop[a];
        if (step[a] > figures.step[a]) figures.step[a] = step[a];
      end
      ni = (ceil_cycles(lat[p][0]) - per_hop[0] + 1) / 2;
      if (ni < figures.ni_min) figures.ni_min = ni;
      if (ni > figures.ni_max) figures.ni_max = ni;
      far = ceil_cycles(lat[p][far_index]);
      if (far > figures.far) figures.far = far;
      $display(
          "latency %s, %s: %0d cycles per hop in x, %0d in y, %0d in z, longest single hop %0d %0d %0d, %0d per NI, %0d to node %0d",
          label, path[p], per_hop[0], per_hop[1], per_hop[2], step[0], step[1], step[2], ni, far,
          node_id(N - 1));
      for (int a = 0; a < 3; a++) begin
        check(per_hop[a] <= limit[a], $sformatf(
              "%s %s: %0d cycles per hop in %s <= %0d (%0d ps over %0d hops)", label, path[p],
              per_hop[a], axis[a], limit[a], rise[a], hops[a]));
        check(step[a] <= limit[a], $sformatf("%s %s: longest single hop in %s %0d cycles <= %0d",
                                             label, path[p], axis[a], step[a], limit[a]));
      end
      check(ni <= NI_MAX, $sformatf("%s %s: %0d cycles per NI <= %0d", label, path[p], ni, NI_MAX));
      check(far <= figures.far_bound, $sformatf("%s %s: %0d cycles to node %0d <= %0d", label,
                                                path[p], far, node_id(N - 1), figures.far_bound));
    end
  endtask

  task automatic run_latency();
    latency_figures_t figures;
    wait_cycles(plusarg_uint("start_delay", 200));
    measure_latency("balanced cost", figures);
  endtask

  // Hold responses until every selected initiator has filled its read and write slots
  task automatic fill_slots(logic [N-1:0] nodes);
    int unsigned limit;
    int unsigned waited;
    int unsigned remaining;
    limit = plusarg_uint("fill_limit", 6000);
    for (int n = 0; n < N; n++) begin
      init_hold_r[node_id(n)] = nodes[n];
      init_hold_b[node_id(n)] = nodes[n];
    end
    $display(
        "%0t cycle %0d: responses held until every initiator has %0d reads and %0d writes open",
        $time, cycle, READ_SLOTS, WRITE_SLOTS);
    waited = 0;
    do begin
      @(posedge clk[0]);
      waited++;
      remaining = 0;
      for (int n = 0; n < N; n++) begin
        if (!init_hold_r[node_id(n)]) continue;
        if (gen_reads_open[n] >= READ_SLOTS && gen_writes_open[n] >= WRITE_SLOTS) begin
          init_hold_r[node_id(n)] = 1'b0;
          init_hold_b[node_id(n)] = 1'b0;
        end else begin
          remaining++;
        end
      end
    end while (remaining != 0 && waited < limit);

    // Release whatever is still held so the test can drain
    for (int n = 0; n < N; n++) begin
      init_hold_r[node_id(n)] = 1'b0;
      init_hold_b[node_id(n)] = 1'b0;
    end
    $display("%0t cycle %0d: slot fill ended after %0d cycles, %0d initiators short", $time, cycle,
             waited, remaining);
  endtask

  // Count the initiators that filled their slots and any that went past them
  function automatic void check_slot_peaks(bit require_full);
    int unsigned full;
    int unsigned over;
    full = 0;
    over = 0;
    for (int n = 0; n < N; n++) begin
      if (gen_reads_peak[n] == READ_SLOTS && gen_writes_peak[n] == WRITE_SLOTS) full++;
      if (gen_reads_peak[n] > READ_SLOTS || gen_writes_peak[n] > WRITE_SLOTS) begin
        over++;
        $display("node %0d: %0d reads and %0d writes open at once", node_id(n), gen_reads_peak[n],
                 gen_writes_peak[n]);
      end
    end
    $display("slot peaks: %0d of %0d initiators had all %0d read and %0d write slots in use", full,
             N, READ_SLOTS, WRITE_SLOTS);
    check(over == 0, $sformatf("no initiator went past its slots (%0d did)", over));
    if (require_full)
      check(full == N, $sformatf("every initiator filled its slots (%0d of %0d)", full, N));
  endfunction

  // Random traffic that also fills every initiator's slots once
  task automatic run_random_fill();
    int unsigned quota;
    quota = plusarg_uint("quota", 100);
    wait_cycles(plusarg_uint("start_delay", 200));
    start_traffic(quota, '1);
    fill_slots('1);
    wait_done();
  endtask

  // A 9-flit write on its fixed path behind saturating reads, with the source's read slots full
  task automatic run_write_behind_reads();
    int unsigned src;
    int unsigned dst;
    int unsigned limit;
    logic [N-1:0] readers;
    bn_axi_txn reads[$];
    bn_axi_txn write;
    bn_axi_txn check_read;
    bit arready_seen;
    int unsigned answered;
    src   = node_id(0);
    dst   = node_id(MESH_X - 1);
    limit = plusarg_uint("write_limit", 4000);
    wait_cycles(plusarg_uint("start_delay", 200));

    // Load the row with reads both ways: toward dst from the middle, back from dst to the source
    readers = '0;
    for (int x = 1; x < int'(MESH_X); x++) begin
      readers[x] = 1'b1;
      gen_target[x] = '0;
      if (x == int'(MESH_X) - 1) gen_target[x][src] = 1'b1;
      else gen_target[x][dst] = 1'b1;
    end
    start_traffic(plusarg_uint("quota", 200), readers);
    wait_cycles(100);

    // Fill every read slot of the source with 8-beat reads whose data stays in the NI
    init_hold_r[src] = 1'b1;
    for (int k = 0; k < int'(READ_SLOTS); k++) begin
      bn_axi_txn t;
      t = make_read(node_addr(dst, addr_t'(32'h0000_4000 + k * 256)), k % 4, 7);
      reads.push_back(t);
      directed_q[src].push_back(t);
    end
    while (gen_reads_open[0] < READ_SLOTS) @(posedge clk[0]);
    wait_cycles(200);
    arready_seen = 1'b0;
    repeat (20) begin
      @(posedge clk[0]);
      if (s_arready[0]) arready_seen = 1'b1;
    end
    check(gen_reads_open[0] == READ_SLOTS && !arready_seen, $sformatf(
          "source holds %0d reads with s_arready low", gen_reads_open[0]));

    // Send the write and wait for it while the read data is still held
    write = make_write(node_addr(dst, 32'h0000_6000), 0, 7);
    directed_q[src].push_back(write);
    for (int c = 0; c < int'(limit) && write.t_end == 0; c++) @(posedge clk[0]);
    check(write.t_end != 0, $sformatf("9-flit write answered within %0d cycles", limit));
    if (write.t_end != 0)
      check(write.resp[0] == RESP_OKAY, $sformatf("9-flit write answered %0d", write.resp[0]));
    check(gen_reads_open[0] == READ_SLOTS, $sformatf(
          "read slots still full when the write completed (%0d open)", gen_reads_open[0]));

    // Let the reads drain, then read the write back
    init_hold_r[src] = 1'b0;
    wait_done();
    answered = 0;
    foreach (reads[k]) if (reads[k].t_end != 0) answered++;
    check(answered == READ_SLOTS, $sformatf("%0d of the held reads answered", answered));
    check_read = make_read(node_addr(dst, 32'h0000_6000), 1, 7);
    run_txn(src, check_read);
    check(same_data(check_read, write), "read after the write returns its data");
  endtask

  // A write from a tier that resets must not land after traffic issued once it recovers
  task automatic run_local_recovery();
    int unsigned src_tier;
    int unsigned dst_tier;
    int unsigned other_tier;
    int unsigned src;
    int unsigned dst;
    int unsigned other;
    addr_t addr;
    bn_axi_txn old_write;
    bn_axi_txn new_write;
    bn_axi_txn other_write;
    bn_axi_txn read;
    src_tier = plusarg_uint("src_tier", 0);
    dst_tier = plusarg_uint("dst_tier", 2);
    other_tier = (src_tier + 1) % MESH_Z == dst_tier ? (src_tier + 2) % MESH_Z : (src_tier + 1) % MESH_Z;
    src = node_id(src_tier * T);
    dst = node_id(dst_tier * T + T - 1);
    other = node_id(other_tier * T + 1);
    addr = node_addr(dst, 32'h0000_3000);
    wait_cycles(plusarg_uint("start_delay", 200));

    // Park the old write at the target slice
    slice_hold_req[dst] = 1'b1;
    old_write = make_write(addr, 2, 7);
    directed_q[src].push_back(old_write);
    wait_cycles(300);

    // Reset the source tier and queue a same-ID write for its first cycle after reset
    new_write   = make_write(addr, 2, 7);
    other_write = make_write(addr, 5, 7);
    fork
      pulse_reset(MESH_Z'(1) << src_tier, plusarg_uint("use_por", 0) != 0, 30);
      begin
        wait_cycles(10);
        directed_q[src].push_back(new_write);
      end
    join
    directed_q[other].push_back(other_write);
    wait_cycles(plusarg_uint("hold_after", 200));
    slice_hold_req[dst] = 1'b0;

    // Both new writes complete, and the old one never overwrites them
    while (new_write.t_end == 0 || other_write.t_end == 0) @(posedge clk[0]);
    check(new_write.resp[0] == RESP_OKAY, $sformatf(
          "write issued after the reset answered %0d", new_write.resp[0]));
    check(other_write.resp[0] == RESP_OKAY, $sformatf(
          "write from tier %0d answered %0d", other_tier, other_write.resp[0]));
    wait_cycles(300);
    read = make_read(addr, 7, 7);
    run_txn(node_id(dst_tier * T), read);
    check(!same_data(read, old_write), "read does not return the write cut by the reset");
    check(same_data(read, new_write) || same_data(read, other_write),
          "read returns one of the writes issued after the reset");
  endtask

  // Drain, then judge
  task automatic finish_test();
    wait_cycles(plusarg_uint("drain", 300));
    sb.final_check();
    sb.summary();
    check_slot_peaks(plusarg_uint("require_fill", 0) != 0);
    flow_report();
    rp_report();
    pin_report();
    finished = 1'b1;
    if (sb.errors != 0)
      fail($sformatf("%0d scoreboard errors, first: %s", sb.errors, sb.first_error));
    if (checks_failed != 0)
      fail($sformatf("%0d checks failed, first: %s", checks_failed, check_reason));
    $display("TEST PASSED %s", test_name);
    $finish;
  endtask

  // Scenarios of the cost network, power management and registers
`include "tb_mesh_scn_cost.svh"
`include "tb_mesh_scn_pwr.svh"
`include "tb_mesh_scn_csr.svh"
`include "tb_mesh_scn_sat.svh"
`include "tb_mesh_scn_acc.svh"
`include "tb_mesh_scn_review.svh"
`include "tb_mesh_scn_dr17.svh"
`include "tb_mesh_flow.svh"
`include "tb_mesh_scn_reset.svh"
`include "tb_mesh_scn_corner.svh"
`include "tb_mesh_rst_pins.svh"
`include "tb_mesh_rst_ports.svh"
`include "tb_mesh_scn_quiet.svh"
`include "tb_mesh_scn_pulse.svh"

  // Hold assertions until power-on reset
  // From random initial state the reset synchronizers start random too, so every assertion stays
  // off until the core reset has reached each tier, one edge after the edge that asserts it. The
  // sequencer holds the core reset for RST_LEAD cycles on its own, so the count may outlast the
  // power-on pulse.
  localparam int unsigned ASSERT_HOLD_EDGES = PIN_CORE_EDGE + 1;

  initial begin
    if (plusarg_uint("assert_after_por", 0) != 0) begin
      $assertoff;
      $display("assertions off until %0d edges of every tier clock", ASSERT_HOLD_EDGES);
      for (int z = 0; z < MESH_Z; z++) begin
        automatic int tier = z;
        fork
          repeat (ASSERT_HOLD_EDGES) @(posedge clk[tier]);
        join_none
      end
      wait fork;
      $asserton;
      bn_chk_clear();
      $display("%0t: assertions on", $time);
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    max_cycles = 64'(plusarg_uint("max_cycles", 100000));
    progress_every = plusarg_uint("progress", 2000);
    test_rng = new(longint'(plusarg_uint("seed", 1)) + 64'd77);
    model = new(MAP_BASE, MESH_X, MESH_Y, MESH_Z);
    sb = new(model);
    sb.check_late_writes = plusarg_uint("check_late_writes", 1) != 0;
    sb.max_error_prints = plusarg_uint("sb_prints", 20);
    sb.period = PERIOD;
    observer = sb;
    finished = 1'b0;
    checks_failed = 0;
    cycle = 0;
    gen_enable = '0;
    for (int n = 0; n < N; n++) begin
      gen_quota[n]  = 0;
      gen_target[n] = tier_ids(0) | tier_ids(1) | tier_ids(2) | tier_ids(3);
    end
    por_n = '0;
    rst_n = '0;
    $display("test %s: scenario %s, seed %0d", test_name, scenario, plusarg_uint("seed", 1));
    $fflush();

    // Power-on reset of the whole stack
    wait_cycles(10);
    if (scenario == "reset_skew") begin
      reset_skew_poweron();
    end else begin
      #(PERIOD / 3);
      por_n = '1;
      rst_n = '1;
    end

    case (scenario)
      "random": run_random();
      "full_reset": run_reset('1, 1'b0, '1);
      "tier_reset":
      run_reset(MESH_Z'(1) << plusarg_uint("reset_tier", 0), plusarg_uint("use_por", 0) != 0, '1);
      "reset_write_order": run_reset_write_order();
      "reset_stale_read": run_reset_stale_read();
      "reset_heavy_reads": run_reset_heavy_reads();
      "latency": run_latency();
      "random_fill": run_random_fill();
      "write_behind_reads": run_write_behind_reads();
      "local_recovery": run_local_recovery();
      default: begin
        bit found;
        found = 1'b0;
        if (!found) run_cost_scenario(scenario, found);
        if (!found) run_pwr_scenario(scenario, found);
        if (!found) run_csr_scenario(scenario, found);
        if (!found) run_sat_scenario(scenario, found);
        if (!found) run_acc_scenario(scenario, found);
        if (!found) run_review_scenario(scenario, found);
        if (!found) run_dr17_scenario(scenario, found);
        if (!found) run_flow_scenario(scenario, found);
        if (!found) run_reset_scenario(scenario, found);
        if (!found) run_corner_scenario(scenario, found);
        if (!found) run_quiet_scenario(scenario, found);
        if (!found) run_pulse_scenario(scenario, found);
        if (!found) fail($sformatf("unknown scenario %s", scenario));
      end
    endcase
    finish_test();
  end

endmodule
