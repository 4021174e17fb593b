// Target network interface

module bn_ni_tgt
  import bn_pkg::*;
  import bn_ni_tgt_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             rst_next_n,
    input  node_t            node_i,
    input  cfg_t             cfg_i,
           bn_axi_if.manager axi,
           bn_link_if.rx     from_router,
           bn_link_if.tx     to_router,
    output logic             idle_o
);

  localparam int unsigned RCTX_COUNT_W = $clog2(RD_CTX_DEPTH + 1);
  localparam int unsigned WCTX_COUNT_W = $clog2(WR_CTX_DEPTH + 1);

  // Hold the ports closed from the first reset cycle to the first cycle after reset
  // The core reset's next value clears the flop at the same edge as the core reset, so the reset
  // net stays off bready, rready and the link ready.
  logic run;

  always_ff @(posedge clk) begin
    if (!rst_n || !rst_next_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  // Ejection buffers and credit return
  flit_t wr_flit;
  logic wr_valid;
  logic wr_pop;
  rd_req_t rd_req;
  logic rd_valid;
  logic rd_pop;
  logic eject_idle;
  logic hold_q;

  bn_ni_tgt_eject u_eject (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run),
      .from_router(from_router),
      .hold_i     (hold_q),
      .wr_flit    (wr_flit),
      .wr_valid   (wr_valid),
      .wr_pop     (wr_pop),
      .rd_req     (rd_req),
      .rd_valid   (rd_valid),
      .rd_pop     (rd_pop),
      .idle_o     (eject_idle)
  );

  // Request issue toward the slice
  logic wctx_push;
  ctx_t wctx_data;
  logic wctx_full;
  logic rctx_push;
  ctx_t rctx_data;
  logic rctx_full;
  logic req_idle;

  bn_ni_tgt_req u_req (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_next_n(rst_next_n),
      .node_i    (node_i),
      .cfg_i     (cfg_i),
      .wr_flit   (wr_flit),
      .wr_valid  (wr_valid),
      .wr_pop    (wr_pop),
      .rd_req    (rd_req),
      .rd_valid  (rd_valid),
      .rd_pop    (rd_pop),
      .wctx_push (wctx_push),
      .wctx_data (wctx_data),
      .wctx_full (wctx_full),
      .rctx_push (rctx_push),
      .rctx_data (rctx_data),
      .rctx_full (rctx_full),
      .awvalid   (axi.awvalid),
      .awready   (axi.awready),
      .awaddr    (axi.awaddr),
      .awlen     (axi.awlen),
      .awsize    (axi.awsize),
      .awburst   (axi.awburst),
      .awcache   (axi.awcache),
      .awprot    (axi.awprot),
      .awqos     (axi.awqos),
      .wvalid    (axi.wvalid),
      .wready    (axi.wready),
      .wdata     (axi.wdata),
      .wstrb     (axi.wstrb),
      .wlast     (axi.wlast),
      .arvalid   (axi.arvalid),
      .arready   (axi.arready),
      .araddr    (axi.araddr),
      .arlen     (axi.arlen),
      .arsize    (axi.arsize),
      .arburst   (axi.arburst),
      .arcache   (axi.arcache),
      .arprot    (axi.arprot),
      .arqos     (axi.arqos),
      .idle_o    (req_idle)
  );

  // Outstanding requests, oldest first
  ctx_t                    wctx_head;
  logic                    wctx_empty;
  logic                    wctx_pop;
  logic [WCTX_COUNT_W-1:0] wctx_count;
  ctx_t                    rctx_head;
  logic                    rctx_empty;
  logic                    rctx_pop;
  logic [RCTX_COUNT_W-1:0] rctx_count;

  bn_ni_tgt_fifo #(
      .WIDTH($bits(ctx_t)),
      .DEPTH(WR_CTX_DEPTH)
  ) u_wctx (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wctx_push),
      .push_data(wctx_data),
      .pop      (wctx_pop),
      .head     (wctx_head),
      .empty    (wctx_empty),
      .full     (wctx_full),
      .count    (wctx_count)
  );

  bn_ni_tgt_fifo #(
      .WIDTH($bits(ctx_t)),
      .DEPTH(RD_CTX_DEPTH)
  ) u_rctx (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rctx_push),
      .push_data(rctx_data),
      .pop      (rctx_pop),
      .head     (rctx_head),
      .empty    (rctx_empty),
      .full     (rctx_full),
      .count    (rctx_count)
  );

  // Responses toward the router
  // A new packet also waits while the answer to the router's last sleep is still high.
  logic rsp_idle;
  logic open_q;

  bn_ni_tgt_rsp u_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .hold_i    (from_router.sleep),
      .node_i    (node_i),
      .wctx_head (wctx_head),
      .wctx_empty(wctx_empty),
      .wctx_pop  (wctx_pop),
      .rctx_head (rctx_head),
      .rctx_empty(rctx_empty),
      .rctx_pop  (rctx_pop),
      .bvalid    (axi.bvalid),
      .bready    (axi.bready),
      .bresp     (axi.bresp),
      .rvalid    (axi.rvalid),
      .rready    (axi.rready),
      .rdata     (axi.rdata),
      .rresp     (axi.rresp),
      .rlast     (axi.rlast),
      .to_router (to_router),
      .idle_o    (rsp_idle)
  );

  // Answer the router's sleep once no response packet is under way and no credit is on its way
  // The answer stays until the sleep falls, because ejection credits keep going back after it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (to_router.valid) begin
      open_q <= !to_router.flit.tail;
    end
  end

  bn_sticky_hold u_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .sleep_i(from_router.sleep),
      .ready_i(!open_q && !to_router.valid && (from_router.credit == '0)),
      .hold_o (hold_q)
  );

  // Use one ID and issue exclusive accesses as normal ones
  assign axi.awid = '0;
  assign axi.awlock = 1'b0;
  assign axi.arid = '0;
  assign axi.arlock = 1'b0;

  assign idle_o = run && eject_idle && req_idle && wctx_empty && rctx_empty && rsp_idle;

  // Unused here
  logic unused;
  assign unused = ^{wctx_count, rctx_count, axi.bid, axi.rid};

endmodule
