// Two-tile power tests

module tb_tile_pair #(
    parameter bit VERTICAL = 1'b0
);
  import bn_pkg::*;
  import bn_top_pkg::*;
  import bn_dv_pkg::*;

  // Tile 1 sits East of tile 0, or above it across the bond
  localparam int unsigned PAIR_X = VERTICAL ? 1 : 2;
  localparam int unsigned PAIR_Z = VERTICAL ? 2 : 1;
  localparam logic [31:0] SLICE_STRIDE = VERTICAL ? 32'h0100_0000 : 32'h0010_0000;

  logic clk = 1'b0;
  logic por_n;
  logic rst_link_n;
  logic rst_n;
  logic recover_i = 1'b0;
  logic port_open_i;

  node_t node_i[2];
  cfg_t cfg_i[2];
  logic s_awvalid[2];
  logic s_awready[2];
  logic [AXI_ID_W-1:0] s_awid[2];
  logic [AXI_ADDR_W-1:0] s_awaddr[2];
  logic [AXI_LEN_W-1:0] s_awlen[2];
  logic [2:0] s_awsize[2];
  logic [1:0] s_awburst[2];
  logic s_awlock[2];
  logic [3:0] s_awcache[2];
  logic [2:0] s_awprot[2];
  logic [3:0] s_awqos[2];
  logic s_wvalid[2];
  logic s_wready[2];
  logic [AXI_DATA_W-1:0] s_wdata[2];
  logic [AXI_STRB_W-1:0] s_wstrb[2];
  logic s_wlast[2];
  logic s_bvalid[2];
  logic s_bready[2];
  logic [AXI_ID_W-1:0] s_bid[2];
  logic [1:0] s_bresp[2];
  logic s_arvalid[2];
  logic s_arready[2];
  logic [AXI_ID_W-1:0] s_arid[2];
  logic [AXI_ADDR_W-1:0] s_araddr[2];
  logic [AXI_LEN_W-1:0] s_arlen[2];
  logic [2:0] s_arsize[2];
  logic [1:0] s_arburst[2];
  logic s_arlock[2];
  logic [3:0] s_arcache[2];
  logic [2:0] s_arprot[2];
  logic [3:0] s_arqos[2];
  logic s_rvalid[2];
  logic s_rready[2];
  logic [AXI_ID_W-1:0] s_rid[2];
  logic [AXI_DATA_W-1:0] s_rdata[2];
  logic [1:0] s_rresp[2];
  logic s_rlast[2];
  logic m_awvalid[2];
  logic m_awready[2];
  logic [AXI_ID_W-1:0] m_awid[2];
  logic [AXI_ADDR_W-1:0] m_awaddr[2];
  logic [AXI_LEN_W-1:0] m_awlen[2];
  logic [2:0] m_awsize[2];
  logic [1:0] m_awburst[2];
  logic m_awlock[2];
  logic [3:0] m_awcache[2];
  logic [2:0] m_awprot[2];
  logic [3:0] m_awqos[2];
  logic m_wvalid[2];
  logic m_wready[2];
  logic [AXI_DATA_W-1:0] m_wdata[2];
  logic [AXI_STRB_W-1:0] m_wstrb[2];
  logic m_wlast[2];
  logic m_bvalid[2];
  logic m_bready[2];
  logic [AXI_ID_W-1:0] m_bid[2];
  logic [1:0] m_bresp[2];
  logic m_arvalid[2];
  logic m_arready[2];
  logic [AXI_ID_W-1:0] m_arid[2];
  logic [AXI_ADDR_W-1:0] m_araddr[2];
  logic [AXI_LEN_W-1:0] m_arlen[2];
  logic [2:0] m_arsize[2];
  logic [1:0] m_arburst[2];
  logic m_arlock[2];
  logic [3:0] m_arcache[2];
  logic [2:0] m_arprot[2];
  logic [3:0] m_arqos[2];
  logic m_rvalid[2];
  logic m_rready[2];
  logic [AXI_ID_W-1:0] m_rid[2];
  logic [AXI_DATA_W-1:0] m_rdata[2];
  logic [1:0] m_rresp[2];
  logic m_rlast[2];
  link_fwd_t east_fwd_i[2];
  link_bwd_t east_bwd_o[2];
  link_fwd_t east_fwd_o[2];
  link_bwd_t east_bwd_i[2];
  link_fwd_t west_fwd_i[2];
  link_bwd_t west_bwd_o[2];
  link_fwd_t west_fwd_o[2];
  link_bwd_t west_bwd_i[2];
  link_fwd_t north_fwd_i[2];
  link_bwd_t north_bwd_o[2];
  link_fwd_t north_fwd_o[2];
  link_bwd_t north_bwd_i[2];
  link_fwd_t south_fwd_i[2];
  link_bwd_t south_bwd_o[2];
  link_fwd_t south_fwd_o[2];
  link_bwd_t south_bwd_i[2];
  bond_fwd_t up_fwd_o[2];
  bond_bwd_t up_bwd_i[2];
  bond_fwd_t up_fwd_i[2];
  bond_bwd_t up_bwd_o[2];
  bond_fwd_t down_fwd_o[2];
  bond_bwd_t down_bwd_i[2];
  bond_fwd_t down_fwd_i[2];
  bond_bwd_t down_bwd_o[2];
  logic pctl_off_req_o[2];
  logic pctl_off_ack_i[2];
  logic [ROUTED_W-1:0] routed_o[2];
  pwr_state_e pwr_state_o[2];
  logic idle_o[2];
  logic held_o[2];
  logic up_link_up_o[2];
  logic down_link_up_o[2];
  logic up_edge_o[2];
  logic down_edge_o[2];
  logic stale_o[2];
  logic decerr_o[2];
  logic poison_o[2];

  always #1250 clk = !clk;
  assign port_open_i = rst_n && rst_link_n;

  for (genvar i = 0; i < 2; i++) begin : g_tile
    logic up_absent_i;
    logic down_absent_i;

    assign up_absent_i   = !VERTICAL || (i == 1);
    assign down_absent_i = !VERTICAL || (i == 0);

    bn_tile #(
        .MESH_X(PAIR_X),
        .MESH_Y(1),
        .MESH_Z(PAIR_Z)
    ) u_tile (
      .clk(clk),
      .por_n(por_n),
      .rst_link_n(rst_link_n),
      .rst_n(rst_n),
      .node_i(node_i[i]),
      .cfg_i(cfg_i[i]),
      .recover_i(recover_i),
      .port_open_i(port_open_i),
      .up_absent_i(up_absent_i),
      .down_absent_i(down_absent_i),
      .s_awvalid(s_awvalid[i]),
      .s_awready(s_awready[i]),
      .s_awid(s_awid[i]),
      .s_awaddr(s_awaddr[i]),
      .s_awlen(s_awlen[i]),
      .s_awsize(s_awsize[i]),
      .s_awburst(s_awburst[i]),
      .s_awlock(s_awlock[i]),
      .s_awcache(s_awcache[i]),
      .s_awprot(s_awprot[i]),
      .s_awqos(s_awqos[i]),
      .s_wvalid(s_wvalid[i]),
      .s_wready(s_wready[i]),
      .s_wdata(s_wdata[i]),
      .s_wstrb(s_wstrb[i]),
      .s_wlast(s_wlast[i]),
      .s_bvalid(s_bvalid[i]),
      .s_bready(s_bready[i]),
      .s_bid(s_bid[i]),
      .s_bresp(s_bresp[i]),
      .s_arvalid(s_arvalid[i]),
      .s_arready(s_arready[i]),
      .s_arid(s_arid[i]),
      .s_araddr(s_araddr[i]),
      .s_arlen(s_arlen[i]),
      .s_arsize(s_arsize[i]),
      .s_arburst(s_arburst[i]),
      .s_arlock(s_arlock[i]),
      .s_arcache(s_arcache[i]),
      .s_arprot(s_arprot[i]),
      .s_arqos(s_arqos[i]),
      .s_rvalid(s_rvalid[i]),
      .s_rready(s_rready[i]),
      .s_rid(s_rid[i]),
      .s_rdata(s_rdata[i]),
      .s_rresp(s_rresp[i]),
      .s_rlast(s_rlast[i]),
      .m_awvalid(m_awvalid[i]),
      .m_awready(m_awready[i]),
      .m_awid(m_awid[i]),
      .m_awaddr(m_awaddr[i]),
      .m_awlen(m_awlen[i]),
      .m_awsize(m_awsize[i]),
      .m_awburst(m_awburst[i]),
      .m_awlock(m_awlock[i]),
      .m_awcache(m_awcache[i]),
      .m_awprot(m_awprot[i]),
      .m_awqos(m_awqos[i]),
      .m_wvalid(m_wvalid[i]),
      .m_wready(m_wready[i]),
      .m_wdata(m_wdata[i]),
      .m_wstrb(m_wstrb[i]),
      .m_wlast(m_wlast[i]),
      .m_bvalid(m_bvalid[i]),
      .m_bready(m_bready[i]),
      .m_bid(m_bid[i]),
      .m_bresp(m_bresp[i]),
      .m_arvalid(m_arvalid[i]),
      .m_arready(m_arready[i]),
      .m_arid(m_arid[i]),
      .m_araddr(m_araddr[i]),
      .m_arlen(m_arlen[i]),
      .m_arsize(m_arsize[i]),
      .m_arburst(m_arburst[i]),
      .m_arlock(m_arlock[i]),
      .m_arcache(m_arcache[i]),
      .m_arprot(m_arprot[i]),
      .m_arqos(m_arqos[i]),
      .m_rvalid(m_rvalid[i]),
      .m_rready(m_rready[i]),
      .m_rid(m_rid[i]),
      .m_rdata(m_rdata[i]),
      .m_rresp(m_rresp[i]),
      .m_rlast(m_rlast[i]),
      .east_fwd_i(east_fwd_i[i]),
      .east_bwd_o(east_bwd_o[i]),
      .east_fwd_o(east_fwd_o[i]),
      .east_bwd_i(east_bwd_i[i]),
      .west_fwd_i(west_fwd_i[i]),
      .west_bwd_o(west_bwd_o[i]),
      .west_fwd_o(west_fwd_o[i]),
      .west_bwd_i(west_bwd_i[i]),
      .north_fwd_i(north_fwd_i[i]),
      .north_bwd_o(north_bwd_o[i]),
      .north_fwd_o(north_fwd_o[i]),
      .north_bwd_i(north_bwd_i[i]),
      .south_fwd_i(south_fwd_i[i]),
      .south_bwd_o(south_bwd_o[i]),
      .south_fwd_o(south_fwd_o[i]),
      .south_bwd_i(south_bwd_i[i]),
      .up_fwd_o(up_fwd_o[i]),
      .up_bwd_i(up_bwd_i[i]),
      .up_fwd_i(up_fwd_i[i]),
      .up_bwd_o(up_bwd_o[i]),
      .down_fwd_o(down_fwd_o[i]),
      .down_bwd_i(down_bwd_i[i]),
      .down_fwd_i(down_fwd_i[i]),
      .down_bwd_o(down_bwd_o[i]),
      .pctl_off_req_o(pctl_off_req_o[i]),
      .pctl_off_ack_i(pctl_off_ack_i[i]),
      .routed_o(routed_o[i]),
      .pwr_state_o(pwr_state_o[i]),
      .idle_o(idle_o[i]),
      .held_o(held_o[i]),
      .up_link_up_o(up_link_up_o[i]),
      .down_link_up_o(down_link_up_o[i]),
      .up_edge_o(up_edge_o[i]),
      .down_edge_o(down_edge_o[i]),
      .stale_o(stale_o[i]),
      .decerr_o(decerr_o[i]),
      .poison_o(poison_o[i])
    );

    // Tie off the edges that face nothing
    assign north_fwd_i[i] = '0;
    assign north_bwd_i[i] = '0;
    assign south_fwd_i[i] = '0;
    assign south_bwd_i[i] = '0;
    assign node_i[i] = VERTICAL ? '{z: COORD_W'(i), y: '0, x: '0} : '{z: '0, y: '0, x: COORD_W'(i)};

    // Power controller
    logic powered;
    int unsigned offs, ons, aborts, pctl_errors;

    bn_pctl_model u_pctl (
        .clk(clk),
        .rst_n(rst_n),
        .index_i(i),
        .seed_i(1),
        .off_req(pctl_off_req_o[i]),
        .off_ack(pctl_off_ack_i[i]),
        .powered(powered),
        .off_count(offs),
        .on_count(ons),
        .abort_count(aborts),
        .errors(pctl_errors)
    );

    // Slice: one beat at a time, reads return what was written or the address
    logic [AXI_DATA_W-1:0] mem[logic [31:0]];
    logic [31:0] rd_addr_q;
    logic [31:0] wr_addr_q;
    logic rd_pending = 1'b0;
    logic wr_pending = 1'b0;

    assign m_arready[i] = !rd_pending && !m_rvalid[i];
    assign m_awready[i] = !wr_pending && !m_bvalid[i];
    assign m_wready[i] = wr_pending && !m_bvalid[i];

    always @(posedge clk) begin
      if (!rst_n) begin
        rd_pending <= 1'b0;
        wr_pending <= 1'b0;
        m_rvalid[i] <= 1'b0;
        m_bvalid[i] <= 1'b0;
      end else begin
        if (m_arvalid[i] && m_arready[i]) begin
          rd_addr_q  <= m_araddr[i];
          rd_pending <= 1'b1;
        end
        if (rd_pending && !m_rvalid[i]) begin
          m_rvalid[i] <= 1'b1;
          m_rdata[i] <= mem.exists(rd_addr_q) ? mem[rd_addr_q] : {8{rd_addr_q}};
          m_rlast[i] <= 1'b1;
          m_rid[i] <= '0;
          m_rresp[i] <= 2'b00;
          rd_pending <= 1'b0;
        end else if (m_rvalid[i] && m_rready[i]) begin
          m_rvalid[i] <= 1'b0;
        end
        if (m_awvalid[i] && m_awready[i]) begin
          wr_addr_q  <= m_awaddr[i];
          wr_pending <= 1'b1;
        end
        if (m_wvalid[i] && m_wready[i]) begin
          mem[wr_addr_q] = m_wdata[i];
          wr_pending <= 1'b0;
          m_bvalid[i] <= 1'b1;
          m_bid[i] <= '0;
          m_bresp[i] <= 2'b00;
        end else if (m_bvalid[i] && m_bready[i]) begin
          m_bvalid[i] <= 1'b0;
        end
      end
    end

    // Initiator port idle values
    initial begin
      s_awvalid[i] = 1'b0;
      s_wvalid[i] = 1'b0;
      s_arvalid[i] = 1'b0;
      s_bready[i] = 1'b1;
      s_rready[i] = 1'b1;
      s_awid[i] = '0;
      s_arid[i] = '0;
      s_awlen[i] = '0;
      s_arlen[i] = '0;
      s_awsize[i] = 3'd5;
      s_arsize[i] = 3'd5;
      s_awburst[i] = 2'b01;
      s_arburst[i] = 2'b01;
      s_awlock[i] = 1'b0;
      s_arlock[i] = 1'b0;
      s_awcache[i] = '0;
      s_arcache[i] = '0;
      s_awprot[i] = '0;
      s_arprot[i] = '0;
      s_awqos[i] = '0;
      s_arqos[i] = '0;
      s_wstrb[i] = '1;
      s_wlast[i] = 1'b1;
    end
  end

  // Wire tile 0's East port to tile 1's West port, or its Up bond to tile 1's Down bond. Both
  // tiers run on one clock, so the bond is crossed at phase 0.
  if (VERTICAL) begin : g_bond
    assign down_fwd_i[1] = up_fwd_o[0];
    assign up_bwd_i[0]   = down_bwd_o[1];
    assign up_fwd_i[0]   = down_fwd_o[1];
    assign down_bwd_i[1] = up_bwd_o[0];
    assign down_fwd_i[0] = '0;
    assign down_bwd_i[0] = '0;
    assign up_fwd_i[1]   = '0;
    assign up_bwd_i[1]   = '0;
    assign west_fwd_i[1] = '0;
    assign east_bwd_i[0] = '0;
    assign east_fwd_i[0] = '0;
    assign west_bwd_i[1] = '0;
  end else begin : g_plane
    assign west_fwd_i[1] = east_fwd_o[0];
    assign east_bwd_i[0] = west_bwd_o[1];
    assign east_fwd_i[0] = west_fwd_o[1];
    assign west_bwd_i[1] = east_bwd_o[0];
    assign up_fwd_i[0]   = '0;
    assign up_bwd_i[0]   = '0;
    assign up_fwd_i[1]   = '0;
    assign up_bwd_i[1]   = '0;
    assign down_fwd_i[0] = '0;
    assign down_bwd_i[0] = '0;
    assign down_fwd_i[1] = '0;
    assign down_bwd_i[1] = '0;
  end
  assign west_fwd_i[0] = '0;
  assign west_bwd_i[0] = '0;
  assign east_fwd_i[1] = '0;
  assign east_bwd_i[1] = '0;

  int cycles = 0;
  int errors = 0;
  string test_name;
  bn_rand rng;

  always @(posedge clk) cycles++;

  function automatic logic [31:0] slice_addr(int tile, int offset);
    return MAP_BASE_DEFAULT + SLICE_STRIDE * 32'(tile) + 32'(offset);
  endfunction

  function automatic bit is_off(int tile);
    return pwr_state_o[tile] == PWR_OFF;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // One read from a tile's initiator port; the data must be what the slice holds
  task automatic do_read(int tile, logic [31:0] addr, logic [AXI_DATA_W-1:0] expect_data,
                         output int lat);
    int start = cycles;
    int guard = 0;
    @(negedge clk);
    s_arvalid[tile] = 1'b1;
    s_araddr[tile]  = addr;
    do @(posedge clk); while (!s_arready[tile]);
    @(negedge clk);
    s_arvalid[tile] = 1'b0;
    do begin
      @(posedge clk);
      guard++;
    end while (!s_rvalid[tile] && guard < 5000);
    lat = cycles - start;
    if (!s_rvalid[tile] || s_rdata[tile] !== expect_data || s_rresp[tile] !== 2'b00) begin
      errors++;
      $display("[%0d] ERROR tile %0d read %h: valid %b resp %0d", cycles, tile, addr,
               s_rvalid[tile], s_rresp[tile]);
    end
  endtask

  // One single-beat write from a tile's initiator port
  task automatic do_write(int tile, logic [31:0] addr, logic [AXI_DATA_W-1:0] data);
    int guard = 0;
    @(negedge clk);
    s_awvalid[tile] = 1'b1;
    s_awaddr[tile]  = addr;
    s_wvalid[tile]  = 1'b1;
    s_wdata[tile]   = data;
    fork
      begin
        do @(posedge clk); while (!s_awready[tile]);
        @(negedge clk);
        s_awvalid[tile] = 1'b0;
      end
      begin
        do @(posedge clk); while (!s_wready[tile]);
        @(negedge clk);
        s_wvalid[tile] = 1'b0;
      end
    join
    do begin
      @(posedge clk);
      guard++;
    end while (!s_bvalid[tile] && guard < 5000);
    if (!s_bvalid[tile] || s_bresp[tile] !== 2'b00) begin
      errors++;
      $display("[%0d] ERROR tile %0d write %h: valid %b resp %0d", cycles, tile, addr,
               s_bvalid[tile], s_bresp[tile]);
    end
  endtask

  task automatic reset_pair();
    por_n = 1'b0;
    rst_link_n = 1'b0;
    rst_n = 1'b0;
    wait_cycles(10);
    @(negedge clk);
    por_n = 1'b1;
    rst_link_n = 1'b1;
    rst_n = 1'b1;
  endtask

  task automatic set_thresholds(int tile, int gate, int off);
    cfg_i[tile] = '{
        route_mode: MODE_BALANCED,
        sel_mode: SEL_COST,
        inject_hold: 1'b0,
        cost_decay_shift: 4'd4,
        cost_clamp: 8'd16,
        cost_hyst: 8'd1,
        gate_threshold: 16'(gate),
        off_threshold: 24'(off)
    };
  endtask

  task automatic wait_state(int tile, pwr_state_e target, int limit, string what);
    int waited = 0;
    while (pwr_state_o[tile] != target && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (pwr_state_o[tile] != target) begin
      errors++;
      $display("[%0d] ERROR %s: tile %0d in state %0d", cycles, what, tile, pwr_state_o[tile]);
    end
  endtask

  function automatic logic tile_sleep(int tile);
    return (tile == 0) ? g_tile[0].u_tile.sleep : g_tile[1].u_tile.sleep;
  endfunction

  // Wait for the cycle in which a tile raises sleep
  task automatic wait_sleep_rise(int tile, int limit);
    int waited = 0;
    logic was;
    do begin
      was = tile_sleep(tile);
      wait_cycles(1);
      waited++;
    end while (!(!was && tile_sleep(tile)) && waited < limit);
    if (waited >= limit) begin
      errors++;
      $display("[%0d] ERROR tile %0d never raised sleep", cycles, tile);
    end
  endtask

  // Both tiles drain together, then each reads the other's slice in the same cycle
  task automatic run_abort_both();
    int lat0, lat1;
    set_thresholds(0, 8, 40);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int delay = 0; delay < 10; delay++) begin
      wait_sleep_rise(0, 3000);
      wait_cycles(delay);
      $display("[%0d] both read at %0d cycles after the drain, states %0d %0d", cycles, delay,
               pwr_state_o[0], pwr_state_o[1]);
      fork
        do_read(0, slice_addr(1, delay * 64), {8{slice_addr(1, delay * 64)}}, lat0);
        do_read(1, slice_addr(0, delay * 64), {8{slice_addr(0, delay * 64)}}, lat1);
      join
      $display("[%0d] reads done in %0d and %0d cycles", cycles, lat0, lat1);
    end
  endtask

  // A flit sent toward a router in the cycles around its drain
  task automatic run_in_flight();
    int lat;
    set_thresholds(0, 8, 0);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int delay = 0; delay < 12; delay++) begin
      wait_state(1, PWR_GATED, 3000, "tile 1 to gated");
      // The drain comes OFF_THRESHOLD - GATE_THRESHOLD cycles after gating
      wait_cycles(20 + delay);
      do_write(0, slice_addr(1, 4096 + delay * 64), {8{32'(delay) ^ 32'h5a5a_0000}});
      do_read(0, slice_addr(1, 4096 + delay * 64), {8{32'(delay) ^ 32'h5a5a_0000}}, lat);
      $display("[%0d] write and read at %0d cycles after gating, state of tile 1 %0d", cycles,
               20 + delay, pwr_state_o[1]);
    end
  endtask

  // One tile wakes beside a neighbor that is draining
  task automatic run_wake_beside_drain();
    int lat;
    set_thresholds(0, 8, 120);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int delay = 0; delay < 16; delay++) begin
      wait_state(1, PWR_OFF, 3000, "tile 1 to off");
      wait_state(0, PWR_GATED, 3000, "tile 0 to gated");
      wait_cycles(90 + delay);
      do_read(1, slice_addr(0, 8192 + delay * 64), {8{slice_addr(0, 8192 + delay * 64)}}, lat);
      $display("[%0d] tile 1 woken at %0d cycles after tile 0 gated: read in %0d cycles", cycles,
               90 + delay, lat);
    end
  endtask

  // A clock-gated neighbor sees a router go off and come back
  task automatic run_gated_neighbor();
    int lat;
    set_thresholds(0, 8, 0);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int round = 0; round < 4; round++) begin
      wait_state(1, PWR_OFF, 3000, "tile 1 to off");
      if (pwr_state_o[0] != PWR_GATED) begin
        errors++;
        $display("[%0d] ERROR tile 0 not gated while tile 1 is off", cycles);
      end
      wait_cycles(5 * round);
      fork
        do_read(0, slice_addr(1, round * 64), {8{slice_addr(1, round * 64)}}, lat);
        do_read(1, slice_addr(0, round * 64), {8{slice_addr(0, round * 64)}}, lat);
      join
      $display("[%0d] round %0d: traffic both ways done", cycles, round);
    end
  endtask

  // Both off; a write from one to the other wakes only the two of them in turn
  task automatic run_both_off();
    int lat;
    bit woke_first = 1'b0;
    set_thresholds(0, 8, 40);
    set_thresholds(1, 8, 40);
    reset_pair();
    for (int round = 0; round < 3; round++) begin
      wait_state(0, PWR_OFF, 3000, "tile 0 to off");
      wait_state(1, PWR_OFF, 3000, "tile 1 to off");
      wait_cycles(10);
      fork
        do_write(0, slice_addr(1, 12288 + round * 64), {8{32'hc0de_0000 + 32'(round)}});
        begin
          while (pwr_state_o[0] != PWR_ACTIVE) wait_cycles(1);
          if (pwr_state_o[1] == PWR_OFF || pwr_state_o[1] == PWR_WAKING) woke_first = 1'b1;
          $display("[%0d] tile 0 Active with tile 1 in state %0d", cycles, pwr_state_o[1]);
        end
      join
      do_read(0, slice_addr(1, 12288 + round * 64), {8{32'hc0de_0000 + 32'(round)}}, lat);
    end
    if (!woke_first) begin
      errors++;
      $display("ERROR tile 0 never reached Active before tile 1 was up");
    end
  endtask

  initial begin
    int pctl_total;
    string scenario;
    if (!$value$plusargs("test=%s", test_name)) test_name = "pair_abort_both";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    rng = new(64'(plusarg_uint("seed", 1)));
    $display("test %s, tile 1 %s tile 0", test_name, VERTICAL ? "above" : "East of");
    case (scenario)
      "pair_in_flight": run_in_flight();
      "pair_wake_beside_drain": run_wake_beside_drain();
      "pair_gated_neighbor": run_gated_neighbor();
      "pair_both_off": run_both_off();
      default: run_abort_both();
    endcase
    pctl_total = g_tile[0].pctl_errors + g_tile[1].pctl_errors;
    $display("controllers: tile 0 %0d offs, tile 1 %0d offs, %0d errors", g_tile[0].offs,
             g_tile[1].offs, pctl_total);
    errors += pctl_total;
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #(2500 * 60000);
    $display("TEST FAILED %s watchdog", test_name);
    $finish;
  end

endmodule
