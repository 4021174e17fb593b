// Target NI request issue

module bn_ni_tgt_req
  import bn_pkg::*;
  import bn_ni_tgt_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     rst_next_n,
    input  node_t                    node_i,
    input  cfg_t                     cfg_i,
    input  flit_t                    wr_flit,
    input  logic                     wr_valid,
    output logic                     wr_pop,
    input  rd_req_t                  rd_req,
    input  logic                     rd_valid,
    output logic                     rd_pop,
    output logic                     wctx_push,
    output ctx_t                     wctx_data,
    input  logic                     wctx_full,
    output logic                     rctx_push,
    output ctx_t                     rctx_data,
    input  logic                     rctx_full,
    output logic                     awvalid,
    input  logic                     awready,
    output logic    [AXI_ADDR_W-1:0] awaddr,
    output logic    [ AXI_LEN_W-1:0] awlen,
    output logic    [           2:0] awsize,
    output logic    [           1:0] awburst,
    output logic    [           3:0] awcache,
    output logic    [           2:0] awprot,
    output logic    [           3:0] awqos,
    output logic                     wvalid,
    input  logic                     wready,
    output logic    [AXI_DATA_W-1:0] wdata,
    output logic    [AXI_STRB_W-1:0] wstrb,
    output logic                     wlast,
    output logic                     arvalid,
    input  logic                     arready,
    output logic    [AXI_ADDR_W-1:0] araddr,
    output logic    [ AXI_LEN_W-1:0] arlen,
    output logic    [           2:0] arsize,
    output logic    [           1:0] arburst,
    output logic    [           3:0] arcache,
    output logic    [           2:0] arprot,
    output logic    [           3:0] arqos,
    output logic                     idle_o
);

  hdr_t wr_hdr;

  assign wr_hdr = hdr_t'(wr_flit.payload);

  // First-hop route fields for the responses
  port_mask_t wr_adm;
  port_e      wr_pick;
  port_mask_t rd_adm;
  port_e      rd_pick;

  bn_route u_wr_route (
      .node   (node_i),
      .dst    (wr_hdr.src),
      .in_port(PORT_LOCAL),
      .mode   (cfg_i.route_mode),
      .adm    (wr_adm),
      .pick   (wr_pick)
  );

  bn_route u_rd_route (
      .node   (node_i),
      .dst    (rd_req.src),
      .in_port(PORT_LOCAL),
      .mode   (cfg_i.route_mode),
      .adm    (rd_adm),
      .pick   (rd_pick)
  );

  // Contexts
  always_comb begin
    wctx_data.dst   = wr_hdr.src;
    wctx_data.tag   = wr_hdr.tag;
    wctx_data.epoch = wr_hdr.epoch;
    wctx_data.id    = wr_hdr.id;
    wctx_data.addr  = wr_hdr.addr;
    wctx_data.len   = wr_hdr.len;
    wctx_data.size  = wr_hdr.size;
    wctx_data.burst = wr_hdr.burst;
    wctx_data.adm   = wr_adm;
    wctx_data.pick  = wr_pick;
  end

  always_comb begin
    rctx_data.dst   = rd_req.src;
    rctx_data.tag   = rd_req.tag;
    rctx_data.epoch = rd_req.epoch;
    rctx_data.id    = rd_req.id;
    rctx_data.addr  = rd_req.addr;
    rctx_data.len   = rd_req.len;
    rctx_data.size  = rd_req.size;
    rctx_data.burst = rd_req.burst;
    rctx_data.adm   = rd_adm;
    rctx_data.pick  = rd_pick;
  end

  // Output registers take a new entry when empty or being accepted
  // Their valids are also cleared by the core reset's next value, so they are low from the first
  // reset cycle.
  logic valid_clear;
  logic aw_free;
  logic w_free;
  logic ar_free;

  assign valid_clear = !rst_n || !rst_next_n;
  assign aw_free = !awvalid || awready;
  assign w_free = !wvalid || wready;
  assign ar_free = !arvalid || arready;

  // Write depacketizer
  wr_state_e                 wr_state;
  logic      [AXI_LEN_W-1:0] wr_beat;
  logic      [AXI_LEN_W-1:0] wr_len;
  logic                      wr_is_head;
  logic                      aw_load;
  logic                      w_load;
  logic                      w_fill;
  logic                      w_last;
  logic                      wr_cut;

  assign wr_is_head = wr_flit.head && !wr_flit.poison;
  assign w_last     = (wr_beat == wr_len);

  always_comb begin
    aw_load = 1'b0;
    w_load  = 1'b0;
    w_fill  = 1'b0;
    wr_cut  = 1'b0;
    wr_pop  = 1'b0;
    case (wr_state)
      WR_HEAD: begin
        // Drop anything but a head; a stray poisoned tail closes nothing here
        if (wr_valid) begin
          if (!wr_is_head) begin
            wr_pop = 1'b1;
          end else if (aw_free && !wctx_full) begin
            aw_load = 1'b1;
            wr_pop  = 1'b1;
          end
        end
      end
      WR_DATA: begin
        if (wr_valid) begin
          if (wr_flit.poison) begin
            wr_cut = 1'b1;
            wr_pop = 1'b1;
          end else if (w_free) begin
            w_load = 1'b1;
            wr_pop = 1'b1;
          end
        end
      end
      WR_FILL: begin
        if (w_free) begin
          w_fill = 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state <= WR_HEAD;
      wr_beat  <= '0;
      wr_len   <= '0;
    end else begin
      if (aw_load) begin
        wr_state <= WR_DATA;
        wr_beat  <= '0;
        wr_len   <= wr_hdr.len;
      end
      if (wr_cut) begin
        wr_state <= WR_FILL;
      end
      if (w_load || w_fill) begin
        wr_beat <= wr_beat + 1'b1;
        if (w_last) begin
          wr_state <= WR_HEAD;
        end
      end
    end
  end

  assign wctx_push = aw_load;

  // Write address channel
  always_ff @(posedge clk) begin
    if (valid_clear) begin
      awvalid <= 1'b0;
    end else if (aw_free) begin
      awvalid <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      awaddr  <= wr_hdr.addr;
      awlen   <= wr_hdr.len;
      awsize  <= wr_hdr.size;
      awburst <= wr_hdr.burst;
      awcache <= wr_hdr.cache;
      awprot  <= wr_hdr.prot;
      awqos   <= wr_hdr.qos;
    end
  end

  // Write data channel; a cut burst is finished with empty beats
  always_ff @(posedge clk) begin
    if (valid_clear) begin
      wvalid <= 1'b0;
    end else if (w_free) begin
      wvalid <= w_load || w_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      wdata <= wr_flit.payload;
      wstrb <= wr_flit.side[AXI_STRB_W-1:0];
      wlast <= w_last;
    end else if (w_fill) begin
      wdata <= '0;
      wstrb <= '0;
      wlast <= w_last;
    end
  end

  // Read address channel
  logic ar_load;

  always_comb begin
    ar_load = 1'b0;
    rd_pop  = 1'b0;
    if (rd_valid) begin
      if (!rd_req.head || rd_req.poison) begin
        rd_pop = 1'b1;
      end else if (ar_free && !rctx_full) begin
        ar_load = 1'b1;
        rd_pop  = 1'b1;
      end
    end
  end

  assign rctx_push = ar_load;

  always_ff @(posedge clk) begin
    if (valid_clear) begin
      arvalid <= 1'b0;
    end else if (ar_free) begin
      arvalid <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      araddr  <= rd_req.addr;
      arlen   <= rd_req.len;
      arsize  <= rd_req.size;
      arburst <= rd_req.burst;
      arcache <= rd_req.cache;
      arprot  <= rd_req.prot;
      arqos   <= rd_req.qos;
    end
  end

  assign idle_o = (wr_state == WR_HEAD) && !awvalid && !wvalid && !arvalid;

  // Unused here
  logic unused;
  assign unused = ^{wr_hdr, wr_flit.tail, rd_req.tail, rd_req.ptype, cfg_i};

endmodule
