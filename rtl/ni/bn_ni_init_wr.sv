// Initiator write slots and staging

module bn_ni_init_wr
  import bn_pkg::*;
#(
    parameter logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT,
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT
) (
    input logic        clk,
    input logic        rst_n,
    input logic        rst_next_n,
    input node_t       node_i,
    input route_mode_e mode_i,
    input logic        recovering_i,
    input logic        abort_i,

    // Write address channel
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awlock,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic [           3:0] awqos,

    // Write data channel
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,

    // Write response channel
    output logic                bvalid,
    input  logic                bready,
    output logic [AXI_ID_W-1:0] bid,
    output logic [         1:0] bresp,

    // Staged bursts waiting for injection
    output logic                         wq_valid_o,
    output logic                         wq_error_o,
    output hdr_t                         wq_hdr_o,
    input  logic                         wq_pop_i,
    input  logic                         stage_rd_en_i,
    input  logic [$clog2(MAX_BEATS)-1:0] stage_rd_beat_i,
    input  logic                         stage_done_i,
    output logic [      FLIT_DATA_W-1:0] stage_rd_data_o,
    output logic [      FLIT_SIDE_W-1:0] stage_rd_side_o,

    // Write responses from the ejection port
    input logic             done_valid_i,
    input logic [TAG_W-1:0] done_slot_i,
    input logic [      1:0] done_resp_i,

    // Slot status for the ejection checks
    output logic [WRITE_SLOTS-1:0]               open_o,
    output logic [WRITE_SLOTS-1:0][AXI_ID_W-1:0] id_o,

    output logic pending_o,
    output logic decerr_o,
    output logic reroute_busy_o
);

  localparam int unsigned BEAT_W = $clog2(MAX_BEATS);
  localparam int unsigned QUEUE_PTR_W = TAG_W + 1;
  localparam int unsigned STAGE_W = AXI_STRB_W + AXI_DATA_W;

  // Slot table
  logic [WRITE_SLOTS-1:0] busy_q;
  logic [WRITE_SLOTS-1:0] injected_q;
  logic [WRITE_SLOTS-1:0] done_q;
  logic [WRITE_SLOTS-1:0] hold_q;
  logic [WRITE_SLOTS-1:0][AXI_ID_W-1:0] id_q;
  logic [WRITE_SLOTS-1:0][1:0] resp_q;
  logic [WRITE_SLOTS-1:0] first;

  // Address decode
  node_t aw_node;
  axi_resp_e aw_resp;

  bn_ni_init_decode #(
      .MAP_BASE(MAP_BASE),
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .MESH_Z  (MESH_Z)
  ) u_decode (
      .addr(awaddr),
      .len (awlen),
      .node(aw_node),
      .resp(aw_resp)
  );

  // Route the first hop on acceptance and keep it with the request. This keeps the route off the
  // path from the queue head to the header register.
  port_mask_t aw_adm;
  port_e aw_pick;

  bn_route u_route (
      .node   (node_i),
      .dst    (aw_node),
      .in_port(PORT_LOCAL),
      .mode   (mode_i),
      .adm    (aw_adm),
      .pick   (aw_pick)
  );

  // Pick the lowest free slot
  logic [TAG_W-1:0] alloc_slot;
  logic aw_fire;

  logic [WRITE_SLOTS-1:0] alloc_onehot;
  logic free_any;

  bn_ni_init_slot_pick #(
      .SLOTS(WRITE_SLOTS)
  ) u_slot_pick (
      .busy_i    (busy_q),
      .free_any_o(free_any),
      .onehot_o  (alloc_onehot),
      .slot_o    (alloc_slot)
  );

  // Close AW and W from the first reset cycle with a flop of their own, so the reset net stays
  // off awready and wready
  logic open_q;

  always_ff @(posedge clk) begin
    if (!rst_next_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // A burst answered by the NI frees its slot before it leaves the queue, so the queue can fill
  logic queue_full;

  assign awready = open_q && free_any && !queue_full;
  assign aw_fire = awvalid && awready;

  // Burst queue in AW order, read by the W stage and then by injection
  logic [QUEUE_PTR_W-1:0] queue_wr_q;
  logic [QUEUE_PTR_W-1:0] queue_stage_q;
  logic [QUEUE_PTR_W-1:0] queue_inject_q;
  logic [WRITE_SLOTS-1:0][TAG_W-1:0] queue_slot_q;
  node_t [WRITE_SLOTS-1:0] queue_dst_q;
  port_mask_t [WRITE_SLOTS-1:0] queue_adm_q;
  port_e [WRITE_SLOTS-1:0] queue_pick_q;
  logic [WRITE_SLOTS-1:0][1:0] queue_resp_q;
  logic [WRITE_SLOTS-1:0][AXI_ID_W-1:0] queue_id_q;
  logic [WRITE_SLOTS-1:0][AXI_ADDR_W-1:0] queue_addr_q;
  logic [WRITE_SLOTS-1:0][AXI_LEN_W-1:0] queue_len_q;
  logic [WRITE_SLOTS-1:0][2:0] queue_size_q;
  logic [WRITE_SLOTS-1:0][1:0] queue_burst_q;
  logic [WRITE_SLOTS-1:0] queue_lock_q;
  logic [WRITE_SLOTS-1:0][3:0] queue_cache_q;
  logic [WRITE_SLOTS-1:0][2:0] queue_prot_q;
  logic [WRITE_SLOTS-1:0][3:0] queue_qos_q;

  assign queue_full = (queue_wr_q[TAG_W] != queue_inject_q[TAG_W]) &&
      (queue_wr_q[TAG_W-1:0] == queue_inject_q[TAG_W-1:0]);

  // Reroute every queued request after a mode change
  logic [TAG_W-1:0] reroute_entry;
  logic reroute_active;
  port_mask_t reroute_adm;
  port_e reroute_pick;

  bn_ni_init_reroute #(
      .SLOTS(WRITE_SLOTS)
  ) u_reroute (
      .clk     (clk),
      .rst_n   (rst_n),
      .node_i  (node_i),
      .mode_i  (mode_i),
      .dst_i   (queue_dst_q[reroute_entry]),
      .entry_o (reroute_entry),
      .active_o(reroute_active),
      .adm_o   (reroute_adm),
      .pick_o  (reroute_pick),
      .busy_o  (reroute_busy_o)
  );

  // Store requests; a new request overrides the sweep on its own entry
  always_ff @(posedge clk) begin
    if (reroute_active) begin
      queue_adm_q[reroute_entry]  <= reroute_adm;
      queue_pick_q[reroute_entry] <= reroute_pick;
    end
    if (aw_fire) begin
      queue_slot_q[queue_wr_q[TAG_W-1:0]]  <= alloc_slot;
      queue_dst_q[queue_wr_q[TAG_W-1:0]]   <= aw_node;
      queue_adm_q[queue_wr_q[TAG_W-1:0]]   <= aw_adm;
      queue_pick_q[queue_wr_q[TAG_W-1:0]]  <= aw_pick;
      queue_resp_q[queue_wr_q[TAG_W-1:0]]  <= aw_resp;
      queue_id_q[queue_wr_q[TAG_W-1:0]]    <= awid;
      queue_addr_q[queue_wr_q[TAG_W-1:0]]  <= awaddr;
      queue_len_q[queue_wr_q[TAG_W-1:0]]   <= awlen;
      queue_size_q[queue_wr_q[TAG_W-1:0]]  <= awsize;
      queue_burst_q[queue_wr_q[TAG_W-1:0]] <= awburst;
      queue_lock_q[queue_wr_q[TAG_W-1:0]]  <= awlock;
      queue_cache_q[queue_wr_q[TAG_W-1:0]] <= awcache;
      queue_prot_q[queue_wr_q[TAG_W-1:0]]  <= awprot;
      queue_qos_q[queue_wr_q[TAG_W-1:0]]   <= awqos;
    end
  end

  // W stage
  logic [TAG_W-1:0] stage_entry;
  logic stage_error;
  logic [AXI_LEN_W-1:0] w_beat_q;
  logic w_fill_q;
  logic [1:0] half_full_q;
  logic w_fire;
  logic w_end;

  assign stage_entry = queue_stage_q[TAG_W-1:0];
  assign stage_error = queue_resp_q[stage_entry] != RESP_OKAY;

  assign wready = open_q && (queue_stage_q != queue_wr_q) && (stage_error || !half_full_q[w_fill_q]);
  assign w_fire = wvalid && wready;
  assign w_end = w_fire && (w_beat_q == queue_len_q[stage_entry]);

  // Injection side of the queue
  logic [TAG_W-1:0] inject_entry;
  logic inject_half_q;
  logic [TAG_W-1:0] inject_slot;

  assign inject_entry = queue_inject_q[TAG_W-1:0];
  assign inject_slot  = queue_slot_q[inject_entry];
  assign wq_valid_o   = queue_inject_q != queue_stage_q;
  assign wq_error_o   = queue_resp_q[inject_entry] != RESP_OKAY;

  always_comb begin
    wq_hdr_o         = '0;
    wq_hdr_o.ptype   = PKT_WR_REQ;
    wq_hdr_o.dst     = queue_dst_q[inject_entry];
    wq_hdr_o.adm     = queue_adm_q[inject_entry];
    wq_hdr_o.pick    = queue_pick_q[inject_entry];
    wq_hdr_o.ordered = 1'b1;
    wq_hdr_o.tag     = inject_slot;
    wq_hdr_o.id      = queue_id_q[inject_entry];
    wq_hdr_o.addr    = queue_addr_q[inject_entry];
    wq_hdr_o.len     = queue_len_q[inject_entry];
    wq_hdr_o.size    = queue_size_q[inject_entry];
    wq_hdr_o.burst   = queue_burst_q[inject_entry];
    wq_hdr_o.lock    = queue_lock_q[inject_entry];
    wq_hdr_o.cache   = queue_cache_q[inject_entry];
    wq_hdr_o.prot    = queue_prot_q[inject_entry];
    wq_hdr_o.qos     = queue_qos_q[inject_entry];
  end

  // Queue pointers and staging halves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_q     <= '0;
      queue_stage_q  <= '0;
      queue_inject_q <= '0;
      w_beat_q       <= '0;
      w_fill_q       <= 1'b0;
      half_full_q    <= '0;
      inject_half_q  <= 1'b0;
    end else begin
      if (aw_fire) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end

      if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      if (w_end) begin
        w_beat_q      <= '0;
        queue_stage_q <= queue_stage_q + 1'b1;
        if (!stage_error) begin
          half_full_q[w_fill_q] <= 1'b1;
          w_fill_q              <= !w_fill_q;
        end
      end

      if (wq_pop_i) begin
        queue_inject_q <= queue_inject_q + 1'b1;
      end

      if (stage_done_i) begin
        half_full_q[inject_half_q] <= 1'b0;
        inject_half_q              <= !inject_half_q;
      end
    end
  end

  // Staging storage for two bursts, half by beat
  logic [STAGE_W-1:0] stage_rd_data;

  bn_ram_1r1w #(
      .WIDTH(STAGE_W),
      .DEPTH(2 * MAX_BEATS)
  ) u_stage (
      .clk    (clk),
      .wr_en  (w_fire && !stage_error),
      .wr_addr({w_fill_q, w_beat_q[BEAT_W-1:0]}),
      .wr_data({wstrb, wdata}),
      .rd_en  (stage_rd_en_i),
      .rd_addr({inject_half_q, stage_rd_beat_i}),
      .rd_data(stage_rd_data)
  );

  assign stage_rd_data_o = stage_rd_data[AXI_DATA_W-1:0];
  assign stage_rd_side_o = stage_rd_data[STAGE_W-1:AXI_DATA_W];

  // Choose the next B among the oldest slot of every ID
  logic [WRITE_SLOTS-1:0] b_ready;
  logic b_space;
  logic pick_valid;
  logic [TAG_W-1:0] pick_slot;
  logic [WRITE_SLOTS-1:0] pick_onehot;
  logic pick_fire;
  logic b_done;
  logic [TAG_W-1:0] bslot_q;

  always_comb begin
    for (int s = 0; s < WRITE_SLOTS; s++) begin
      b_ready[s] = busy_q[s] && first[s] && done_q[s] && !(hold_q[s] && recovering_i);
    end
  end

  assign b_space = !bvalid || bready;

  bn_ni_init_arb #(
      .N(WRITE_SLOTS)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (b_ready),
      .advance     (b_space),
      .stay        (1'b0),
      .grant_valid (pick_valid),
      .grant_onehot(pick_onehot),
      .grant_index (pick_slot)
  );

  assign pick_fire = pick_valid && b_space;

  // Select the winner's fields with the one-hot grant
  logic [AXI_ID_W-1:0] pick_id;
  logic [1:0] pick_resp;

  always_comb begin
    pick_id   = '0;
    pick_resp = '0;
    for (int s = 0; s < WRITE_SLOTS; s++) begin
      pick_id   = pick_id | ({AXI_ID_W{pick_onehot[s]}} & id_q[s]);
      pick_resp = pick_resp | ({2{pick_onehot[s]}} & resp_q[s]);
    end
  end
  assign b_done = bvalid && bready;

  // Per-ID release order
  bn_ni_init_order #(
      .SLOTS(WRITE_SLOTS),
      .IDS  (1 << AXI_ID_W)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (aw_fire),
      .alloc_id     (awid),
      .alloc_slot   (alloc_slot),
      .release_valid(pick_fire),
      .release_slot (pick_onehot),
      .first_o      (first)
  );

  // Update the slot table
  logic [TAG_W-1:0] stage_slot;
  logic inject_fire;

  assign stage_slot  = queue_slot_q[stage_entry];
  assign inject_fire = wq_pop_i && !wq_error_o;

  for (genvar s = 0; s < WRITE_SLOTS; s++) begin : g_slot
    logic alloc_here;
    logic inject_here;
    logic error_here;
    logic done_here;

    assign alloc_here  = aw_fire && alloc_onehot[s];
    assign inject_here = inject_fire && (inject_slot == TAG_W'(s));
    assign error_here  = w_end && stage_error && (stage_slot == TAG_W'(s));
    assign done_here   = done_valid_i && (done_slot_i == TAG_W'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q[s]     <= 1'b0;
        injected_q[s] <= 1'b0;
        done_q[s]     <= 1'b0;
        hold_q[s]     <= 1'b0;
        id_q[s]       <= '0;
        resp_q[s]     <= RESP_OKAY;
      end else begin
        if (alloc_here) begin
          busy_q[s]     <= 1'b1;
          injected_q[s] <= 1'b0;
          done_q[s]     <= 1'b0;
          hold_q[s]     <= 1'b0;
          id_q[s]       <= awid;
          resp_q[s]     <= RESP_OKAY;
        end

        if (inject_here) begin
          injected_q[s] <= 1'b1;
        end

        if (error_here) begin
          done_q[s] <= 1'b1;
          resp_q[s] <= queue_resp_q[stage_entry];
        end

        if (done_here) begin
          done_q[s] <= 1'b1;
          resp_q[s] <= done_resp_i;
        end

        // Abort what the network still owes
        if (abort_i) begin
          if (busy_q[s] && (injected_q[s] || inject_here) && !done_q[s] && !done_here) begin
            done_q[s] <= 1'b1;
            resp_q[s] <= RESP_SLVERR;
            hold_q[s] <= 1'b1;
          end else begin
            hold_q[s] <= 1'b0;
          end
        end

        // Free the slot only when its B is taken, so that at most WRITE_SLOTS writes are
        // outstanding on the port
        if (b_done && (bslot_q == TAG_W'(s))) begin
          busy_q[s] <= 1'b0;
        end
      end
    end

    assign open_o[s] = busy_q[s] && injected_q[s] && !done_q[s];
    assign id_o[s]   = id_q[s];
  end

  // B output register
  logic bvalid_q;
  logic [AXI_ID_W-1:0] bid_q;
  logic [1:0] bresp_q;

  // Clear the register with the core reset's next value too, so bvalid is low from the first
  // reset cycle
  always_ff @(posedge clk) begin
    if (!rst_n || !rst_next_n) begin
      bvalid_q <= 1'b0;
      bid_q    <= '0;
      bresp_q  <= RESP_OKAY;
      bslot_q  <= '0;
    end else if (b_space) begin
      bvalid_q <= pick_valid;
      if (pick_valid) begin
        bslot_q <= pick_slot;
        bid_q   <= pick_id;
        bresp_q <= pick_resp;
      end
    end
  end

  assign bvalid = bvalid_q;
  assign bid    = bid_q;
  assign bresp  = bresp_q;

  // Bursts not yet injected
  assign pending_o = queue_inject_q != queue_wr_q;

  // Count unmapped writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decerr_o <= 1'b0;
    end else begin
      decerr_o <= aw_fire && (aw_resp == RESP_DECERR);
    end
  end

  // WLAST is implied by AWLEN
  logic unused;
  assign unused = wlast;

endmodule
