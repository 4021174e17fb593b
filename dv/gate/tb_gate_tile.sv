// Gate-level tile test from X

`timescale 1ns / 10ps

module tb_gate_tile;
  import bn_pkg::*;
  import bn_top_pkg::*;

  localparam real CLK_PERIOD = 2.5;
  localparam int unsigned WATCHDOG_CYCLES = 4000;
  localparam int unsigned RST_LEAD = 8;
  localparam int unsigned SLICE_WORDS = 64;
  localparam logic [AXI_ADDR_W-1:0] OWN_SLICE = 32'h8000_0000;
  localparam logic [AXI_ADDR_W-1:0] UNMAPPED = 32'h4000_0000;

  logic clk = 1'b0;
  logic por_n;
  logic rst_link_n;
  logic rst_n;
  logic rst_next_n;
  logic port_open_next;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  bit checking = 1'b0;

  // Initiator port
  logic s_awvalid;
  logic s_awready;
  logic [AXI_ID_W-1:0] s_awid;
  logic [AXI_ADDR_W-1:0] s_awaddr;
  logic [AXI_LEN_W-1:0] s_awlen;
  logic s_wvalid;
  logic s_wready;
  logic [AXI_DATA_W-1:0] s_wdata;
  logic [AXI_STRB_W-1:0] s_wstrb;
  logic s_wlast;
  logic s_bvalid;
  logic s_bready;
  logic [AXI_ID_W-1:0] s_bid;
  logic [1:0] s_bresp;
  logic s_arvalid;
  logic s_arready;
  logic [AXI_ID_W-1:0] s_arid;
  logic [AXI_ADDR_W-1:0] s_araddr;
  logic [AXI_LEN_W-1:0] s_arlen;
  logic s_rvalid;
  logic s_rready;
  logic [AXI_ID_W-1:0] s_rid;
  logic [AXI_DATA_W-1:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;

  // Slice port
  logic m_awvalid;
  logic m_awready;
  logic [AXI_ID_W-1:0] m_awid;
  logic [AXI_ADDR_W-1:0] m_awaddr;
  logic [AXI_LEN_W-1:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awlock;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [3:0] m_awqos;
  logic m_wvalid;
  logic m_wready;
  logic [AXI_DATA_W-1:0] m_wdata;
  logic [AXI_STRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid;
  logic m_bready;
  logic [AXI_ID_W-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_arvalid;
  logic m_arready;
  logic [AXI_ID_W-1:0] m_arid;
  logic [AXI_ADDR_W-1:0] m_araddr;
  logic [AXI_LEN_W-1:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arlock;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic [3:0] m_arqos;
  logic m_rvalid;
  logic m_rready;
  logic [AXI_ID_W-1:0] m_rid;
  logic [AXI_DATA_W-1:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;

  // Links and status
  link_fwd_t [NUM_HORIZ-1:0] fwd_out;
  link_bwd_t [NUM_HORIZ-1:0] bwd_out;
  bond_fwd_t up_fwd_o;
  bond_bwd_t up_bwd_o;
  bond_fwd_t down_fwd_o;
  bond_bwd_t down_bwd_o;
  logic pctl_off_req;
  logic pctl_off_ack;
  logic [ROUTED_W-1:0] routed;
  pwr_state_e pwr_state;
  logic idle;
  logic held;
  logic up_link_up;
  logic down_link_up;
  logic up_edge;
  logic down_edge;
  logic stale;
  logic decerr;
  logic poison;
  cfg_t cfg;

  always #(CLK_PERIOD / 2) clk = !clk;

  // Register reset values
  always_comb begin
    cfg.route_mode = MODE_BALANCED;
    cfg.sel_mode = SEL_COST;
    cfg.inject_hold = 1'b0;
    cfg.cost_decay_shift = 4'd4;
    cfg.cost_clamp = 8'd16;
    cfg.cost_hyst = 8'd1;
    cfg.gate_threshold = 16'd16;
    cfg.off_threshold = 24'd65536;
  end

  // Node (0, 0, 0) alone, with its East and North neighbors powered off
  // The tile takes its neighbors from its coordinates, so the two it expects show sleep high and
  // alive low, as a neighbor in Off does, and answer the tile's own sleep with hold a cycle
  // later. Up and Down are absent.
  link_fwd_t neighbor_off;
  link_bwd_t [NUM_HORIZ-1:0] neighbor_bwd;

  always_comb begin
    neighbor_off = '0;
    neighbor_off.sleep = 1'b1;
  end

  always @(posedge clk) begin
    neighbor_bwd <= '0;
    neighbor_bwd[DIR_EAST].hold <= (fwd_out[DIR_EAST].sleep === 1'b1);
    neighbor_bwd[DIR_NORTH].hold <= (fwd_out[DIR_NORTH].sleep === 1'b1);
  end

  bn_tile u_tile (
      .clk(clk),
      .por_n(por_n),
      .rst_link_n(rst_link_n),
      .rst_n(rst_n),
      .rst_next_n(rst_next_n),
      .node_i(6'd0),
      .cfg_i(cfg),
      .recover_i(1'b0),
      .port_open_next_i(port_open_next),
      .up_absent_i(1'b1),
      .down_absent_i(1'b1),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(3'd5),
      .s_awburst(BURST_INCR),
      .s_awlock(1'b0),
      .s_awcache(4'd0),
      .s_awprot(3'd0),
      .s_awqos(4'd0),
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
      .s_arsize(3'd5),
      .s_arburst(BURST_INCR),
      .s_arlock(1'b0),
      .s_arcache(4'd0),
      .s_arprot(3'd0),
      .s_arqos(4'd0),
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
      .east_fwd_i(neighbor_off),
      .east_bwd_o(bwd_out[DIR_EAST]),
      .east_fwd_o(fwd_out[DIR_EAST]),
      .east_bwd_i(neighbor_bwd[DIR_EAST]),
      .west_fwd_i('0),
      .west_bwd_o(bwd_out[DIR_WEST]),
      .west_fwd_o(fwd_out[DIR_WEST]),
      .west_bwd_i('0),
      .north_fwd_i(neighbor_off),
      .north_bwd_o(bwd_out[DIR_NORTH]),
      .north_fwd_o(fwd_out[DIR_NORTH]),
      .north_bwd_i(neighbor_bwd[DIR_NORTH]),
      .south_fwd_i('0),
      .south_bwd_o(bwd_out[DIR_SOUTH]),
      .south_fwd_o(fwd_out[DIR_SOUTH]),
      .south_bwd_i('0),
      .up_fwd_o(up_fwd_o),
      .up_bwd_i('0),
      .up_fwd_i('0),
      .up_bwd_o(up_bwd_o),
      .down_fwd_o(down_fwd_o),
      .down_bwd_i('0),
      .down_fwd_i('0),
      .down_bwd_o(down_bwd_o),
      .pctl_off_req_o(pctl_off_req),
      .pctl_off_ack_i(pctl_off_ack),
      .routed_o(routed),
      .pwr_state_o(pwr_state),
      .idle_o(idle),
      .held_o(held),
      .up_link_up_o(up_link_up),
      .down_link_up_o(down_link_up),
      .up_edge_o(up_edge),
      .down_edge_o(down_edge),
      .stale_o(stale),
      .decerr_o(decerr),
      .poison_o(poison)
  );

  // Answer the power controller request one cycle later
  always @(posedge clk) begin
    if (!por_n) begin
      pctl_off_ack <= 1'b0;
    end else begin
      pctl_off_ack <= pctl_off_req;
    end
  end

  // Slice with ready backpressure on every other cycle
  logic [AXI_DATA_W-1:0] slice_mem[SLICE_WORDS];
  logic [AXI_ADDR_W-1:0] slice_waddr;
  logic [AXI_ID_W-1:0] slice_wid;
  logic slice_aw_open;
  logic [AXI_ADDR_W-1:0] slice_raddr;
  logic [AXI_ID_W-1:0] slice_rid;
  logic [AXI_LEN_W-1:0] slice_rleft;
  logic slice_ar_open;

  function automatic int unsigned word_of(logic [AXI_ADDR_W-1:0] addr);
    return (addr >> 5) % SLICE_WORDS;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_awready <= 1'b0;
      m_wready <= 1'b0;
      m_bvalid <= 1'b0;
      m_arready <= 1'b0;
      m_rvalid <= 1'b0;
      slice_aw_open <= 1'b0;
      slice_ar_open <= 1'b0;
    end else begin
      m_awready <= !slice_aw_open && !m_awready && (cycle % 2 == 0);
      m_arready <= !slice_ar_open && !m_arready && (cycle % 2 == 1);
      m_wready  <= slice_aw_open && !m_bvalid && (cycle % 2 == 0);
      if (m_awvalid && m_awready) begin
        slice_aw_open <= 1'b1;
        slice_waddr <= m_awaddr;
        slice_wid <= m_awid;
      end
      if (m_wvalid && m_wready) begin
        for (int b = 0; b < AXI_STRB_W; b++) begin
          if (m_wstrb[b]) slice_mem[word_of(slice_waddr)][b*8+:8] <= m_wdata[b*8+:8];
        end
        slice_waddr <= slice_waddr + 32;
        if (m_wlast) begin
          m_bvalid <= 1'b1;
          m_bid <= slice_wid;
          m_bresp <= RESP_OKAY;
          m_wready <= 1'b0;
        end
      end
      if (m_bvalid && m_bready) begin
        m_bvalid <= 1'b0;
        slice_aw_open <= 1'b0;
      end
      if (m_arvalid && m_arready) begin
        slice_ar_open <= 1'b1;
        slice_raddr <= m_araddr;
        slice_rid <= m_arid;
        slice_rleft <= m_arlen;
      end
      if (slice_ar_open && (!m_rvalid || m_rready)) begin
        m_rvalid <= 1'b1;
        m_rid <= slice_rid;
        m_rdata <= slice_mem[word_of(slice_raddr)];
        m_rresp <= RESP_OKAY;
        m_rlast <= (slice_rleft == 0);
        slice_raddr <= slice_raddr + 32;
        slice_rleft <= slice_rleft - 1;
        if (slice_rleft == 0) slice_ar_open <= 1'b0;
      end else if (m_rvalid && m_rready) begin
        m_rvalid <= 1'b0;
      end
    end
  end

  // Check every control output each cycle once reset has ended
  task automatic expect_known(input string name, input logic [63:0] value, input int width);
    logic [63:0] mask;
    mask = (width >= 64) ? '1 : ((64'd1 << width) - 1);
    if ((^(value & mask)) === 1'bx) begin
      if (errors < 10) $display("ERROR cycle %0d: %s is %h after reset", cycle, name, value & mask);
      errors++;
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      expect_known("s_awready", 64'(s_awready), 1);
      expect_known("s_wready", 64'(s_wready), 1);
      expect_known("s_bvalid", 64'(s_bvalid), 1);
      expect_known("s_arready", 64'(s_arready), 1);
      expect_known("s_rvalid", 64'(s_rvalid), 1);
      expect_known("m_awvalid", 64'(m_awvalid), 1);
      expect_known("m_wvalid", 64'(m_wvalid), 1);
      expect_known("m_bready", 64'(m_bready), 1);
      expect_known("m_arvalid", 64'(m_arvalid), 1);
      expect_known("m_rready", 64'(m_rready), 1);
      for (int d = 0; d < NUM_HORIZ; d++) begin
        expect_known($sformatf("link %0d valid", d), 64'(fwd_out[d].valid), 1);
        expect_known($sformatf("link %0d cost.valid", d), 64'(fwd_out[d].cost.valid), 1);
        expect_known($sformatf("link %0d wake", d), 64'(fwd_out[d].wake), 1);
        expect_known($sformatf("link %0d alive", d), 64'(fwd_out[d].alive), 1);
        expect_known($sformatf("link %0d sleep", d), 64'(fwd_out[d].sleep), 1);
        expect_known($sformatf("link %0d credit", d), 64'(bwd_out[d].credit), NUM_VCS);
        expect_known($sformatf("link %0d ready", d), 64'(bwd_out[d].ready), 1);
        expect_known($sformatf("link %0d hold", d), 64'(bwd_out[d].hold), 1);
      end
      expect_known("up_fwd_o control", 64'({
                   up_fwd_o.alive, up_fwd_o.wake, up_fwd_o.sleep, up_fwd_o.wptr_gray}),
                   3 + VLINK_PTR_W);
      expect_known("down_fwd_o control", 64'({
                   down_fwd_o.alive, down_fwd_o.wake, down_fwd_o.sleep, down_fwd_o.wptr_gray}),
                   3 + VLINK_PTR_W);
      expect_known("up_bwd_o", 64'(up_bwd_o), $bits(bond_bwd_t));
      expect_known("down_bwd_o", 64'(down_bwd_o), $bits(bond_bwd_t));
      expect_known("pctl_off_req_o", 64'(pctl_off_req), 1);
      expect_known("status", 64'({
                   routed,
                   pwr_state,
                   idle,
                   held,
                   up_link_up,
                   down_link_up,
                   up_edge,
                   down_edge,
                   stale,
                   decerr,
                   poison
                   }), ROUTED_W + 12);
      if (s_bvalid) expect_known("s_bid, s_bresp", 64'({s_bid, s_bresp}), AXI_ID_W + 2);
      if (s_rvalid)
        expect_known("s_rid, s_rresp, s_rlast", 64'({s_rid, s_rresp, s_rlast}), AXI_ID_W + 3);
      if (m_awvalid)
        expect_known("m_aw fields", 64'({m_awid, m_awaddr, m_awlen}),
                     AXI_ID_W + AXI_ADDR_W + AXI_LEN_W);
      if (m_arvalid)
        expect_known("m_ar fields", 64'({m_arid, m_araddr, m_arlen}),
                     AXI_ID_W + AXI_ADDR_W + AXI_LEN_W);
      if (m_wvalid) expect_known("m_wlast", 64'(m_wlast), 1);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST FAILED gate_tile watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Initiator transfers
  function automatic logic [AXI_DATA_W-1:0] pattern(int unsigned beat);
    logic [AXI_DATA_W-1:0] bits;
    for (int w = 0; w < AXI_DATA_W / 32; w++) bits[w*32+:32] = 32'h5a00_0000 ^ (beat << 8) ^ w;
    return bits;
  endfunction

  task automatic write_burst(input logic [AXI_ADDR_W-1:0] addr, input int unsigned beats,
                             input logic [AXI_ID_W-1:0] id, output logic [1:0] resp);
    @(posedge clk);
    s_awvalid <= 1'b1;
    s_awid <= id;
    s_awaddr <= addr;
    s_awlen <= AXI_LEN_W'(beats - 1);
    do @(posedge clk); while (!s_awready);
    s_awvalid <= 1'b0;
    for (int beat = 0; beat < beats; beat++) begin
      s_wvalid <= 1'b1;
      s_wdata  <= pattern(beat);
      s_wstrb  <= '1;
      s_wlast  <= (beat == beats - 1);
      do @(posedge clk); while (!s_wready);
    end
    s_wvalid <= 1'b0;
    s_bready <= 1'b1;
    do @(posedge clk); while (!s_bvalid);
    s_bready <= 1'b0;
    resp = s_bresp;
    if (s_bid !== id) begin
      $display("ERROR: B with ID %0h, expected %0h", s_bid, id);
      errors++;
    end
  endtask

  task automatic read_burst(input logic [AXI_ADDR_W-1:0] addr, input int unsigned beats,
                            input logic [AXI_ID_W-1:0] id, input logic [1:0] expected_resp,
                            input bit check_data);
    @(posedge clk);
    s_arvalid <= 1'b1;
    s_arid <= id;
    s_araddr <= addr;
    s_arlen <= AXI_LEN_W'(beats - 1);
    do @(posedge clk); while (!s_arready);
    s_arvalid <= 1'b0;
    s_rready  <= 1'b1;
    for (int beat = 0; beat < beats; beat++) begin
      do @(posedge clk); while (!s_rvalid);
      if (s_rid !== id || s_rresp !== expected_resp || s_rlast !== (beat == beats - 1)) begin
        $display("ERROR: R beat %0d ID %0h resp %0d last %b, expected ID %0h resp %0d", beat,
                 s_rid, s_rresp, s_rlast, id, expected_resp);
        errors++;
      end
      if (check_data && s_rdata !== pattern(beat)) begin
        $display("ERROR: R beat %0d data %h, expected %h", beat, s_rdata, pattern(beat));
        errors++;
      end
    end
    s_rready <= 1'b0;
  endtask

  // Stimulus
  logic [1:0] resp;
  int unsigned idle_start;

  initial begin
    s_awvalid = 1'b0;
    s_wvalid = 1'b0;
    s_bready = 1'b0;
    s_arvalid = 1'b0;
    s_rready = 1'b0;
    s_awid = '0;
    s_awaddr = '0;
    s_awlen = '0;
    s_wdata = '0;
    s_wstrb = '0;
    s_wlast = 1'b0;
    s_arid = '0;
    s_araddr = '0;
    s_arlen = '0;

    // Reset from X as the tier sequencer drives it, link reset first
    $display("gate_tile: reset from X");
    por_n = 1'b0;
    rst_link_n = 1'b0;
    rst_n = 1'b1;
    rst_next_n = 1'b1;
    port_open_next = 1'b0;
    repeat (RST_LEAD - 1) @(posedge clk);
    rst_next_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2 * RST_LEAD - 1) @(posedge clk);
    rst_next_n <= 1'b1;
    port_open_next <= 1'b1;
    @(posedge clk);
    por_n <= 1'b1;
    rst_link_n <= 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    checking = 1'b1;
    $display("gate_tile: reset released at cycle %0d, checking control outputs", cycle);

    // Write a burst to the own slice, read it back, then read an unmapped address
    repeat (40) @(posedge clk);
    $display("gate_tile: write 4 beats to the own slice at cycle %0d", cycle);
    write_burst(OWN_SLICE + 32'h100, 4, 4'h3, resp);
    if (resp !== RESP_OKAY) begin
      $display("ERROR: write answered %0d, expected OKAY", resp);
      errors++;
    end
    $display("gate_tile: read it back at cycle %0d", cycle);
    read_burst(OWN_SLICE + 32'h100, 4, 4'h5, RESP_OKAY, 1'b1);
    $display("gate_tile: read an unmapped address at cycle %0d", cycle);
    read_burst(UNMAPPED, 2, 4'h6, RESP_DECERR, 1'b0);

    // Wait for the router clock gate, within the 2,000 idle cycles allowed, then read again
    idle_start = cycle;
    while (pwr_state !== PWR_GATED && cycle - idle_start < 2000) @(posedge clk);
    if (pwr_state !== PWR_GATED) begin
      $display("ERROR: router not clock gated 2,000 cycles after the last transfer");
      errors++;
    end
    $display("gate_tile: router gated %0d cycles after the last transfer, read again",
             cycle - idle_start);
    read_burst(OWN_SLICE + 32'h100, 4, 4'h7, RESP_OKAY, 1'b1);
    if (errors == 0) $display("TEST PASSED gate_tile");
    else $display("TEST FAILED gate_tile %0d errors", errors);
    $finish;
  end

endmodule
