// Network smoke testbench

module tb_noc;
  import bn_pkg::*;
  import bn_dv_pkg::*;
  import bn_ref_pkg::*;

  // Run the wrapper at 2x2x4 to keep the build short. The four tiers still exercise every
  // stacking connection, and the 4x4x4 mesh runs in the mesh testbench.
  localparam int unsigned MESH_X = 2;
  localparam int unsigned MESH_Y = 2;
  localparam int unsigned MESH_Z = 4;
  localparam int unsigned T = MESH_X * MESH_Y;
  localparam int unsigned N = T * MESH_Z;
  localparam int unsigned PERIOD = 2500;
  localparam logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT;

  // Models and slices name a node by its address field {z, y, x}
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

  // Registers and power controller
  logic [MESH_Z-1:0][31:0] prdata;
  logic [MESH_Z-1:0] pready;
  logic [MESH_Z-1:0] pslverr;
  logic [N-1:0] pctl_off_req;

  bn_noc #(
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .MESH_Z  (MESH_Z),
      .MAP_BASE(MAP_BASE)
  ) u_noc (
      .clk(clk),
      .por_n(por_n),
      .rst_n(rst_n),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awlock(s_awlock),
      .s_awcache(s_awcache),
      .s_awprot(s_awprot),
      .s_awqos(s_awqos),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_arid(s_arid),
      .s_araddr(s_araddr),
      .s_arlen(s_arlen),
      .s_arsize(s_arsize),
      .s_arburst(s_arburst),
      .s_arlock(s_arlock),
      .s_arcache(s_arcache),
      .s_arprot(s_arprot),
      .s_arqos(s_arqos),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .s_rid(s_rid),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .s_rlast(s_rlast),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_awlock(m_awlock),
      .m_awcache(m_awcache),
      .m_awprot(m_awprot),
      .m_awqos(m_awqos),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_arlock(m_arlock),
      .m_arcache(m_arcache),
      .m_arprot(m_arprot),
      .m_arqos(m_arqos),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast),
      .psel('0),
      .penable('0),
      .pwrite('0),
      .paddr('0),
      .pwdata('0),
      .pstrb('0),
      .pprot('0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .pctl_off_req(pctl_off_req),
      .pctl_off_ack('0)
  );

  // Generator controls and status
  logic [N-1:0] gen_enable;
  int unsigned gen_quota[N];
  logic [NUM_NODES-1:0] gen_target[N];
  int unsigned gen_issued[N];
  int unsigned gen_open[N];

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
        .reads_open(),
        .writes_open(),
        .reads_peak(),
        .writes_peak(),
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
  end

  // Test control
  bn_ref_axi model;
  bn_ref_sb sb;
  longint unsigned cycle;
  longint unsigned max_cycles;
  bit finished;

  always @(posedge clk[0]) cycle <= cycle + 1;

  task automatic fail(string reason);
    finished = 1'b1;
    if (sb != null) begin
      sb.dump_open(10);
      sb.summary();
    end
    $display("TEST FAILED %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic bit all_done();
    for (int n = 0; n < N; n++) if (gen_issued[n] < gen_quota[n] || gen_open[n] != 0) return 1'b0;
    return sb.open_count() == 0;
  endfunction

  // Watchdog and progress
  always @(posedge clk[0]) begin
    if (!finished && cycle > max_cycles)
      fail($sformatf("watchdog after %0d cycles with %0d transactions open", cycle, sb.open_count()
           ));
    if (!finished && cycle != 0 && cycle % 1000 == 0)
      $display(
          "%0t cycle %0d: %0d reads and %0d writes done, %0d open",
          $time,
          cycle,
          sb.reads_done,
          sb.writes_done,
          sb.open_count()
      );
  end

  initial begin
    int unsigned quota;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    max_cycles = 64'(plusarg_uint("max_cycles", 50000));
    quota = plusarg_uint("quota", 10);
    model = new(MAP_BASE, MESH_X, MESH_Y, MESH_Z);
    sb = new(model);
    observer = sb;
    finished = 1'b0;
    cycle = 0;
    gen_enable = '0;
    for (int n = 0; n < N; n++) begin
      gen_quota[n]  = 0;
      gen_target[n] = '0;
      for (int m = 0; m < N; m++) gen_target[n][node_id(m)] = 1'b1;
    end
    por_n = '0;
    rst_n = '0;
    $display("test %s: bn_noc with %0d tiers, %0d requests per initiator", test_name, MESH_Z,
             quota);

    // Release reset, run a short random mix
    repeat (10) @(posedge clk[0]);
    #(PERIOD / 3);
    por_n = '1;
    rst_n = '1;
    repeat (plusarg_uint("start_delay", 200)) @(posedge clk[0]);
    for (int n = 0; n < N; n++) gen_quota[n] = quota;
    gen_enable = '1;
    while (!all_done()) @(posedge clk[0]);
    repeat (200) @(posedge clk[0]);
    sb.final_check();
    sb.summary();
    finished = 1'b1;
    if (sb.errors != 0)
      fail($sformatf("%0d scoreboard errors, first: %s", sb.errors, sb.first_error));
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
