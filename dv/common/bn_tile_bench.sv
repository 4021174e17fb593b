// Tile with one-beat port models

module bn_tile_bench
  import bn_pkg::*;
  import bn_top_pkg::*;
  import bn_dv_pkg::*;
#(
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT,
    parameter int unsigned ANSWER_LIMIT = 5000
) (
    input logic clk,
    input logic por_n,
    input logic rst_link_n,
    input logic rst_n,
    input logic rst_next_n,
    input node_t node_i,
    input cfg_t cfg_i,
    input logic recover_i,
    input logic port_open_next_i,
    input logic up_absent_i,
    input logic down_absent_i,
    input int unsigned index_i,

    // Plane links
    input  link_fwd_t east_fwd_i,
    output link_bwd_t east_bwd_o,
    output link_fwd_t east_fwd_o,
    input  link_bwd_t east_bwd_i,
    input  link_fwd_t west_fwd_i,
    output link_bwd_t west_bwd_o,
    output link_fwd_t west_fwd_o,
    input  link_bwd_t west_bwd_i,
    input  link_fwd_t north_fwd_i,
    output link_bwd_t north_bwd_o,
    output link_fwd_t north_fwd_o,
    input  link_bwd_t north_bwd_i,
    input  link_fwd_t south_fwd_i,
    output link_bwd_t south_bwd_o,
    output link_fwd_t south_fwd_o,
    input  link_bwd_t south_bwd_i,

    // Bond
    output bond_fwd_t up_fwd_o,
    input  bond_bwd_t up_bwd_i,
    input  bond_fwd_t up_fwd_i,
    output bond_bwd_t up_bwd_o,
    output bond_fwd_t down_fwd_o,
    input  bond_bwd_t down_bwd_i,
    input  bond_fwd_t down_fwd_i,
    output bond_bwd_t down_bwd_o,

    // Power controller and status
    output logic pctl_off_req_o,
    output logic pctl_off_ack_o,
    output int unsigned pctl_off_count_o,
    output int unsigned pctl_on_count_o,
    output int unsigned pctl_errors_o,
    output pwr_state_e pwr_state_o,
    output logic idle_o
);

  localparam int unsigned BEAT_REPEAT = AXI_DATA_W / AXI_ADDR_W;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  bn_axi_if init_axi ();
  bn_axi_if slice_axi ();

  bn_tile #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_tile (
      .clk(clk),
      .por_n(por_n),
      .rst_link_n(rst_link_n),
      .rst_n(rst_n),
      .rst_next_n(rst_next_n),
      .node_i(node_i),
      .cfg_i(cfg_i),
      .recover_i(recover_i),
      .port_open_next_i(port_open_next_i),
      .up_absent_i(up_absent_i),
      .down_absent_i(down_absent_i),
      .s_awvalid(init_axi.awvalid),
      .s_awready(init_axi.awready),
      .s_awid(init_axi.awid),
      .s_awaddr(init_axi.awaddr),
      .s_awlen(init_axi.awlen),
      .s_awsize(init_axi.awsize),
      .s_awburst(init_axi.awburst),
      .s_awlock(init_axi.awlock),
      .s_awcache(init_axi.awcache),
      .s_awprot(init_axi.awprot),
      .s_awqos(init_axi.awqos),
      .s_wvalid(init_axi.wvalid),
      .s_wready(init_axi.wready),
      .s_wdata(init_axi.wdata),
      .s_wstrb(init_axi.wstrb),
      .s_wlast(init_axi.wlast),
      .s_bvalid(init_axi.bvalid),
      .s_bready(init_axi.bready),
      .s_bid(init_axi.bid),
      .s_bresp(init_axi.bresp),
      .s_arvalid(init_axi.arvalid),
      .s_arready(init_axi.arready),
      .s_arid(init_axi.arid),
      .s_araddr(init_axi.araddr),
      .s_arlen(init_axi.arlen),
      .s_arsize(init_axi.arsize),
      .s_arburst(init_axi.arburst),
      .s_arlock(init_axi.arlock),
      .s_arcache(init_axi.arcache),
      .s_arprot(init_axi.arprot),
      .s_arqos(init_axi.arqos),
      .s_rvalid(init_axi.rvalid),
      .s_rready(init_axi.rready),
      .s_rid(init_axi.rid),
      .s_rdata(init_axi.rdata),
      .s_rresp(init_axi.rresp),
      .s_rlast(init_axi.rlast),
      .m_awvalid(slice_axi.awvalid),
      .m_awready(slice_axi.awready),
      .m_awid(slice_axi.awid),
      .m_awaddr(slice_axi.awaddr),
      .m_awlen(slice_axi.awlen),
      .m_awsize(slice_axi.awsize),
      .m_awburst(slice_axi.awburst),
      .m_awlock(slice_axi.awlock),
      .m_awcache(slice_axi.awcache),
      .m_awprot(slice_axi.awprot),
      .m_awqos(slice_axi.awqos),
      .m_wvalid(slice_axi.wvalid),
      .m_wready(slice_axi.wready),
      .m_wdata(slice_axi.wdata),
      .m_wstrb(slice_axi.wstrb),
      .m_wlast(slice_axi.wlast),
      .m_bvalid(slice_axi.bvalid),
      .m_bready(slice_axi.bready),
      .m_bid(slice_axi.bid),
      .m_bresp(slice_axi.bresp),
      .m_arvalid(slice_axi.arvalid),
      .m_arready(slice_axi.arready),
      .m_arid(slice_axi.arid),
      .m_araddr(slice_axi.araddr),
      .m_arlen(slice_axi.arlen),
      .m_arsize(slice_axi.arsize),
      .m_arburst(slice_axi.arburst),
      .m_arlock(slice_axi.arlock),
      .m_arcache(slice_axi.arcache),
      .m_arprot(slice_axi.arprot),
      .m_arqos(slice_axi.arqos),
      .m_rvalid(slice_axi.rvalid),
      .m_rready(slice_axi.rready),
      .m_rid(slice_axi.rid),
      .m_rdata(slice_axi.rdata),
      .m_rresp(slice_axi.rresp),
      .m_rlast(slice_axi.rlast),
      .east_fwd_i(east_fwd_i),
      .east_bwd_o(east_bwd_o),
      .east_fwd_o(east_fwd_o),
      .east_bwd_i(east_bwd_i),
      .west_fwd_i(west_fwd_i),
      .west_bwd_o(west_bwd_o),
      .west_fwd_o(west_fwd_o),
      .west_bwd_i(west_bwd_i),
      .north_fwd_i(north_fwd_i),
      .north_bwd_o(north_bwd_o),
      .north_fwd_o(north_fwd_o),
      .north_bwd_i(north_bwd_i),
      .south_fwd_i(south_fwd_i),
      .south_bwd_o(south_bwd_o),
      .south_fwd_o(south_fwd_o),
      .south_bwd_i(south_bwd_i),
      .up_fwd_o(up_fwd_o),
      .up_bwd_i(up_bwd_i),
      .up_fwd_i(up_fwd_i),
      .up_bwd_o(up_bwd_o),
      .down_fwd_o(down_fwd_o),
      .down_bwd_i(down_bwd_i),
      .down_fwd_i(down_fwd_i),
      .down_bwd_o(down_bwd_o),
      .pctl_off_req_o(pctl_off_req_o),
      .pctl_off_ack_i(pctl_off_ack_o),
      .routed_o(),
      .pwr_state_o(pwr_state_o),
      .idle_o(idle_o),
      .held_o(),
      .up_link_up_o(),
      .down_link_up_o(),
      .up_edge_o(),
      .down_edge_o(),
      .stale_o(),
      .decerr_o(),
      .poison_o()
  );

  // Power controller
  logic pctl_powered;
  int unsigned pctl_aborts;

  bn_pctl_model u_pctl (
      .clk(clk),
      .rst_n(rst_n),
      .index_i(index_i),
      .seed_i(1),
      .off_req(pctl_off_req_o),
      .off_ack(pctl_off_ack_o),
      .powered(pctl_powered),
      .off_count(pctl_off_count_o),
      .on_count(pctl_on_count_o),
      .abort_count(pctl_aborts),
      .errors(pctl_errors_o)
  );

  // Slice: one beat at a time, reads return what was written or the address
  data_t mem[addr_t];
  addr_t rd_addr_q;
  addr_t wr_addr_q;
  logic rd_pending;
  logic wr_pending;

  assign slice_axi.arready = !rd_pending && !slice_axi.rvalid;
  assign slice_axi.awready = !wr_pending && !slice_axi.bvalid;
  assign slice_axi.wready  = wr_pending && !slice_axi.bvalid;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending <= 1'b0;
      wr_pending <= 1'b0;
      slice_axi.rvalid <= 1'b0;
      slice_axi.bvalid <= 1'b0;
    end else begin
      if (slice_axi.arvalid && slice_axi.arready) begin
        rd_addr_q  <= slice_axi.araddr;
        rd_pending <= 1'b1;
      end
      if (rd_pending && !slice_axi.rvalid) begin
        slice_axi.rvalid <= 1'b1;
        slice_axi.rdata <= mem.exists(rd_addr_q) ? mem[rd_addr_q] : {BEAT_REPEAT{rd_addr_q}};
        slice_axi.rlast <= 1'b1;
        slice_axi.rid <= '0;
        slice_axi.rresp <= RESP_OKAY;
        rd_pending <= 1'b0;
      end else if (slice_axi.rvalid && slice_axi.rready) begin
        slice_axi.rvalid <= 1'b0;
      end
      if (slice_axi.awvalid && slice_axi.awready) begin
        wr_addr_q  <= slice_axi.awaddr;
        wr_pending <= 1'b1;
      end
      if (slice_axi.wvalid && slice_axi.wready) begin
        mem[wr_addr_q] = slice_axi.wdata;
        wr_pending <= 1'b0;
        slice_axi.bvalid <= 1'b1;
        slice_axi.bid <= '0;
        slice_axi.bresp <= RESP_OKAY;
      end else if (slice_axi.bvalid && slice_axi.bready) begin
        slice_axi.bvalid <= 1'b0;
      end
    end
  end

  // Initiator port idle values
  int unsigned cycle = 0;

  always @(posedge clk) cycle++;

  initial begin
    init_axi.awvalid = 1'b0;
    init_axi.wvalid = 1'b0;
    init_axi.arvalid = 1'b0;
    init_axi.bready = 1'b1;
    init_axi.rready = 1'b1;
    init_axi.awid = '0;
    init_axi.arid = '0;
    init_axi.awaddr = '0;
    init_axi.araddr = '0;
    init_axi.awlen = '0;
    init_axi.arlen = '0;
    init_axi.awsize = BEAT_SIZE;
    init_axi.arsize = BEAT_SIZE;
    init_axi.awburst = BURST_INCR;
    init_axi.arburst = BURST_INCR;
    init_axi.awlock = 1'b0;
    init_axi.arlock = 1'b0;
    init_axi.awcache = '0;
    init_axi.arcache = '0;
    init_axi.awprot = '0;
    init_axi.arprot = '0;
    init_axi.awqos = '0;
    init_axi.arqos = '0;
    init_axi.wdata = '0;
    init_axi.wstrb = '1;
    init_axi.wlast = 1'b1;
  end

  // Present one read address and return once it is accepted
  task automatic send_read(input addr_t addr);
    @(negedge clk);
    init_axi.arvalid = 1'b1;
    init_axi.araddr  = addr;
    do @(posedge clk); while (!init_axi.arready);
    @(negedge clk);
    init_axi.arvalid = 1'b0;
  endtask

  // One single-beat read. Latency counts from the call to the cycle that shows RVALID.
  task automatic read(input addr_t addr, output data_t data, output logic [1:0] resp,
                      output int unsigned latency, output bit answered);
    int unsigned start;
    int unsigned waited;
    start  = cycle;
    waited = 0;
    send_read(addr);
    do begin
      @(posedge clk);
      waited++;
    end while (!init_axi.rvalid && waited < ANSWER_LIMIT);
    latency = cycle - start;
    answered = init_axi.rvalid;
    data = init_axi.rdata;
    resp = init_axi.rresp;
  endtask

  // One single-beat write
  task automatic write(input addr_t addr, input data_t data, output logic [1:0] resp,
                       output bit answered);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    init_axi.awvalid = 1'b1;
    init_axi.awaddr  = addr;
    init_axi.wvalid  = 1'b1;
    init_axi.wdata   = data;
    fork
      begin
        do @(posedge clk); while (!init_axi.awready);
        @(negedge clk);
        init_axi.awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (!init_axi.wready);
        @(negedge clk);
        init_axi.wvalid = 1'b0;
      end
    join
    do begin
      @(posedge clk);
      waited++;
    end while (!init_axi.bvalid && waited < ANSWER_LIMIT);
    answered = init_axi.bvalid;
    resp = init_axi.bresp;
  endtask

endmodule
