// Per-node AXI models

module bn_node_harness
  import bn_pkg::*;
  import bn_dv_pkg::*;
(
    input logic clk,
    input logic pin_rst_n,
    input int unsigned node_i,
    input int unsigned init_seed_i,
    input int unsigned slice_seed_i,
    input int unsigned index_i,

    // Generator controls and status
    input logic enable,
    input int unsigned quota,
    input logic [NUM_NODES-1:0] target_mask,
    output int unsigned issued,
    output int unsigned open_count,
    output int unsigned reads_open,
    output int unsigned writes_open,
    output int unsigned reads_peak,
    output int unsigned writes_peak,

    // Tile initiator port
    output logic s_awvalid,
    input logic s_awready,
    output logic [AXI_ID_W-1:0] s_awid,
    output logic [AXI_ADDR_W-1:0] s_awaddr,
    output logic [AXI_LEN_W-1:0] s_awlen,
    output logic [2:0] s_awsize,
    output logic [1:0] s_awburst,
    output logic s_awlock,
    output logic [3:0] s_awcache,
    output logic [2:0] s_awprot,
    output logic [3:0] s_awqos,
    output logic s_wvalid,
    input logic s_wready,
    output logic [AXI_DATA_W-1:0] s_wdata,
    output logic [AXI_STRB_W-1:0] s_wstrb,
    output logic s_wlast,
    input logic s_bvalid,
    output logic s_bready,
    input logic [AXI_ID_W-1:0] s_bid,
    input logic [1:0] s_bresp,
    output logic s_arvalid,
    input logic s_arready,
    output logic [AXI_ID_W-1:0] s_arid,
    output logic [AXI_ADDR_W-1:0] s_araddr,
    output logic [AXI_LEN_W-1:0] s_arlen,
    output logic [2:0] s_arsize,
    output logic [1:0] s_arburst,
    output logic s_arlock,
    output logic [3:0] s_arcache,
    output logic [2:0] s_arprot,
    output logic [3:0] s_arqos,
    input logic s_rvalid,
    output logic s_rready,
    input logic [AXI_ID_W-1:0] s_rid,
    input logic [AXI_DATA_W-1:0] s_rdata,
    input logic [1:0] s_rresp,
    input logic s_rlast,

    // Tile slice port
    input logic m_awvalid,
    output logic m_awready,
    input logic [AXI_ID_W-1:0] m_awid,
    input logic [AXI_ADDR_W-1:0] m_awaddr,
    input logic [AXI_LEN_W-1:0] m_awlen,
    input logic [2:0] m_awsize,
    input logic [1:0] m_awburst,
    input logic m_awlock,
    input logic [3:0] m_awcache,
    input logic [2:0] m_awprot,
    input logic [3:0] m_awqos,
    input logic m_wvalid,
    output logic m_wready,
    input logic [AXI_DATA_W-1:0] m_wdata,
    input logic [AXI_STRB_W-1:0] m_wstrb,
    input logic m_wlast,
    output logic m_bvalid,
    input logic m_bready,
    output logic [AXI_ID_W-1:0] m_bid,
    output logic [1:0] m_bresp,
    input logic m_arvalid,
    output logic m_arready,
    input logic [AXI_ID_W-1:0] m_arid,
    input logic [AXI_ADDR_W-1:0] m_araddr,
    input logic [AXI_LEN_W-1:0] m_arlen,
    input logic [2:0] m_arsize,
    input logic [1:0] m_arburst,
    input logic m_arlock,
    input logic [3:0] m_arcache,
    input logic [2:0] m_arprot,
    input logic [3:0] m_arqos,
    output logic m_rvalid,
    input logic m_rready,
    output logic [AXI_ID_W-1:0] m_rid,
    output logic [AXI_DATA_W-1:0] m_rdata,
    output logic [1:0] m_rresp,
    output logic m_rlast
);

  bn_axi_if s_axi ();
  bn_axi_if m_axi ();

  // Connect the generator side
  assign s_awvalid = s_axi.awvalid;
  assign s_axi.awready = s_awready;
  assign s_awid = s_axi.awid;
  assign s_awaddr = s_axi.awaddr;
  assign s_awlen = s_axi.awlen;
  assign s_awsize = s_axi.awsize;
  assign s_awburst = s_axi.awburst;
  assign s_awlock = s_axi.awlock;
  assign s_awcache = s_axi.awcache;
  assign s_awprot = s_axi.awprot;
  assign s_awqos = s_axi.awqos;
  assign s_wvalid = s_axi.wvalid;
  assign s_axi.wready = s_wready;
  assign s_wdata = s_axi.wdata;
  assign s_wstrb = s_axi.wstrb;
  assign s_wlast = s_axi.wlast;
  assign s_axi.bvalid = s_bvalid;
  assign s_bready = s_axi.bready;
  assign s_axi.bid = s_bid;
  assign s_axi.bresp = s_bresp;
  assign s_arvalid = s_axi.arvalid;
  assign s_axi.arready = s_arready;
  assign s_arid = s_axi.arid;
  assign s_araddr = s_axi.araddr;
  assign s_arlen = s_axi.arlen;
  assign s_arsize = s_axi.arsize;
  assign s_arburst = s_axi.arburst;
  assign s_arlock = s_axi.arlock;
  assign s_arcache = s_axi.arcache;
  assign s_arprot = s_axi.arprot;
  assign s_arqos = s_axi.arqos;
  assign s_axi.rvalid = s_rvalid;
  assign s_rready = s_axi.rready;
  assign s_axi.rid = s_rid;
  assign s_axi.rdata = s_rdata;
  assign s_axi.rresp = s_rresp;
  assign s_axi.rlast = s_rlast;

  // Connect the slice side
  assign m_axi.awvalid = m_awvalid;
  assign m_awready = m_axi.awready;
  assign m_axi.awid = m_awid;
  assign m_axi.awaddr = m_awaddr;
  assign m_axi.awlen = m_awlen;
  assign m_axi.awsize = m_awsize;
  assign m_axi.awburst = m_awburst;
  assign m_axi.awlock = m_awlock;
  assign m_axi.awcache = m_awcache;
  assign m_axi.awprot = m_awprot;
  assign m_axi.awqos = m_awqos;
  assign m_axi.wvalid = m_wvalid;
  assign m_wready = m_axi.wready;
  assign m_axi.wdata = m_wdata;
  assign m_axi.wstrb = m_wstrb;
  assign m_axi.wlast = m_wlast;
  assign m_bvalid = m_axi.bvalid;
  assign m_axi.bready = m_bready;
  assign m_bid = m_axi.bid;
  assign m_bresp = m_axi.bresp;
  assign m_axi.arvalid = m_arvalid;
  assign m_arready = m_axi.arready;
  assign m_axi.arid = m_arid;
  assign m_axi.araddr = m_araddr;
  assign m_axi.arlen = m_arlen;
  assign m_axi.arsize = m_arsize;
  assign m_axi.arburst = m_arburst;
  assign m_axi.arlock = m_arlock;
  assign m_axi.arcache = m_arcache;
  assign m_axi.arprot = m_arprot;
  assign m_axi.arqos = m_arqos;
  assign m_rvalid = m_axi.rvalid;
  assign m_axi.rready = m_rready;
  assign m_rid = m_axi.rid;
  assign m_rdata = m_axi.rdata;
  assign m_rresp = m_axi.rresp;
  assign m_rlast = m_axi.rlast;

  // Take the tier's reset pin through the devices' own synchronizer
  logic rst_n;

  bn_dev_rst_sync u_rst_sync (
      .clk(clk),
      .pin_rst_n(pin_rst_n),
      .rst_n(rst_n)
  );

  bn_axi_init #(
      .ID_FROM_PORT(1'b1)
  ) u_init (
      .node_i(node_i),
      .seed_i(init_seed_i),
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .quota(quota),
      .target_mask(target_mask),
      .issued(issued),
      .open_count(open_count),
      .axi(s_axi.manager)
  );

  bn_axi_slice #(
      .ID_FROM_PORT(1'b1)
  ) u_slice (
      .slice_id_i(node_i),
      .seed_i(slice_seed_i),
      .clk(clk),
      .rst_n(rst_n),
      .axi(m_axi.subordinate)
  );

  bn_axi_if_chk #(
      .NAME("initiator port"),
      .ID_FROM_PORT(1'b1),
      .RESET_IDLE_LAG(1)
  ) u_s_chk (
      .index_i(index_i),
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(s_awvalid),
      .awready(s_awready),
      .awid(s_awid),
      .awaddr(s_awaddr),
      .awlen(s_awlen),
      .awsize(s_awsize),
      .awburst(s_awburst),
      .awlock(s_awlock),
      .awcache(s_awcache),
      .awprot(s_awprot),
      .awqos(s_awqos),
      .wvalid(s_wvalid),
      .wready(s_wready),
      .wdata(s_wdata),
      .wstrb(s_wstrb),
      .wlast(s_wlast),
      .bvalid(s_bvalid),
      .bready(s_bready),
      .bid(s_bid),
      .bresp(s_bresp),
      .arvalid(s_arvalid),
      .arready(s_arready),
      .arid(s_arid),
      .araddr(s_araddr),
      .arlen(s_arlen),
      .arsize(s_arsize),
      .arburst(s_arburst),
      .arlock(s_arlock),
      .arcache(s_arcache),
      .arprot(s_arprot),
      .arqos(s_arqos),
      .rvalid(s_rvalid),
      .rready(s_rready),
      .rid(s_rid),
      .rdata(s_rdata),
      .rresp(s_rresp),
      .rlast(s_rlast)
  );

  bn_axi_if_chk #(
      .NAME("slice port"),
      .ID_FROM_PORT(1'b1),
      .CHECK_ZERO_ID_LOCK(1'b1),
      .RESET_IDLE_LAG(1)
  ) u_m_chk (
      .index_i(index_i),
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .awid(m_awid),
      .awaddr(m_awaddr),
      .awlen(m_awlen),
      .awsize(m_awsize),
      .awburst(m_awburst),
      .awlock(m_awlock),
      .awcache(m_awcache),
      .awprot(m_awprot),
      .awqos(m_awqos),
      .wvalid(m_wvalid),
      .wready(m_wready),
      .wdata(m_wdata),
      .wstrb(m_wstrb),
      .wlast(m_wlast),
      .bvalid(m_bvalid),
      .bready(m_bready),
      .bid(m_bid),
      .bresp(m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid(m_arid),
      .araddr(m_araddr),
      .arlen(m_arlen),
      .arsize(m_arsize),
      .arburst(m_arburst),
      .arlock(m_arlock),
      .arcache(m_arcache),
      .arprot(m_arprot),
      .arqos(m_arqos),
      .rvalid(m_rvalid),
      .rready(m_rready),
      .rid(m_rid),
      .rdata(m_rdata),
      .rresp(m_rresp),
      .rlast(m_rlast)
  );

  // Count slots in use at the initiator port
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open <= reads_open + 32'(s_arvalid && s_arready) - 32'(s_rvalid && s_rready && s_rlast);
      writes_open <= writes_open + 32'(s_awvalid && s_awready) - 32'(s_bvalid && s_bready);
    end
  end

  always @(posedge clk) begin
    if (reads_open > reads_peak) reads_peak <= reads_open;
    if (writes_open > writes_peak) writes_peak <= writes_open;
  end

  initial begin
    reads_peak  = 0;
    writes_peak = 0;
  end

endmodule
