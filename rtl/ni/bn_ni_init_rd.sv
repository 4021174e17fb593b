// Initiator read slots

module bn_ni_init_rd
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

    // Read address channel
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arlock,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    input  logic [           3:0] arqos,

    // Read data channel
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,

    // Requests waiting for injection
    output logic rq_valid_o,
    output hdr_t rq_hdr_o,
    input  logic rq_pop_i,

    // Response data from the ejection port
    input logic                         data_valid_i,
    input logic [            TAG_W-1:0] data_slot_i,
    input logic [$clog2(MAX_BEATS)-1:0] data_beat_i,
    input logic [      FLIT_DATA_W-1:0] data_payload_i,
    input logic [                  1:0] data_resp_i,
    input logic                         data_tail_i,
    input logic                         cut_valid_i,
    input logic [            TAG_W-1:0] cut_slot_i,

    // Slot status for the ejection checks
    output logic [READ_SLOTS-1:0]               open_o,
    output logic [READ_SLOTS-1:0][AXI_ID_W-1:0] id_o,

    output logic decerr_o,
    output logic reroute_busy_o
);

  localparam int unsigned BEAT_W = $clog2(MAX_BEATS);
  localparam int unsigned QUEUE_PTR_W = TAG_W + 1;
  localparam int unsigned COUNT_W = BEAT_W + 1;

  // Slot table
  logic [READ_SLOTS-1:0] busy_q;
  logic [READ_SLOTS-1:0] injected_q;
  logic [READ_SLOTS-1:0] cut_q;
  logic [READ_SLOTS-1:0] hold_q;
  logic [READ_SLOTS-1:0][AXI_ID_W-1:0] id_q;
  logic [READ_SLOTS-1:0][AXI_LEN_W-1:0] last_q;
  logic [READ_SLOTS-1:0][COUNT_W-1:0] received_q;
  logic [READ_SLOTS-1:0][AXI_LEN_W-1:0] sent_q;
  logic [READ_SLOTS-1:0][1:0] cut_resp_q;
  logic [READ_SLOTS-1:0][MAX_BEATS-1:0][1:0] beat_resp_q;
  logic [READ_SLOTS-1:0] first;

  // Address decode
  node_t ar_node;
  axi_resp_e ar_resp;

  bn_ni_init_decode #(
      .MAP_BASE(MAP_BASE),
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .MESH_Z  (MESH_Z)
  ) u_decode (
      .addr(araddr),
      .len (arlen),
      .node(ar_node),
      .resp(ar_resp)
  );

  // Route the first hop on acceptance and keep it with the request. This keeps the route off the
  // path from the queue head to the header register.
  port_mask_t ar_adm;
  port_e ar_pick;

  bn_route u_route (
      .node   (node_i),
      .dst    (ar_node),
      .in_port(PORT_LOCAL),
      .mode   (mode_i),
      .adm    (ar_adm),
      .pick   (ar_pick)
  );

  // Pick the lowest free slot
  logic [TAG_W-1:0] alloc_slot;
  logic ar_fire;
  logic ar_error;

  logic [READ_SLOTS-1:0] alloc_onehot;
  logic free_any;

  bn_ni_init_slot_pick #(
      .SLOTS(READ_SLOTS)
  ) u_slot_pick (
      .busy_i    (busy_q),
      .free_any_o(free_any),
      .onehot_o  (alloc_onehot),
      .slot_o    (alloc_slot)
  );

  // Close AR from the first reset cycle with a flop of its own, so the reset net stays off
  // arready
  logic open_q;

  always_ff @(posedge clk) begin
    if (!rst_next_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign arready  = open_q && free_any;
  assign ar_fire  = arvalid && arready;
  assign ar_error = ar_resp != RESP_OKAY;

  // Injection queue
  logic [QUEUE_PTR_W-1:0] queue_wr_q;
  logic [QUEUE_PTR_W-1:0] queue_rd_q;
  logic [READ_SLOTS-1:0][TAG_W-1:0] queue_slot_q;
  node_t [READ_SLOTS-1:0] queue_dst_q;
  port_mask_t [READ_SLOTS-1:0] queue_adm_q;
  port_e [READ_SLOTS-1:0] queue_pick_q;
  logic [READ_SLOTS-1:0][AXI_ID_W-1:0] queue_id_q;
  logic [READ_SLOTS-1:0][AXI_ADDR_W-1:0] queue_addr_q;
  logic [READ_SLOTS-1:0][BEAT_W-1:0] queue_len_q;
  logic [READ_SLOTS-1:0][2:0] queue_size_q;
  logic [READ_SLOTS-1:0][1:0] queue_burst_q;
  logic [READ_SLOTS-1:0] queue_lock_q;
  logic [READ_SLOTS-1:0][3:0] queue_cache_q;
  logic [READ_SLOTS-1:0][2:0] queue_prot_q;
  logic [READ_SLOTS-1:0][3:0] queue_qos_q;
  logic queue_push;
  logic [TAG_W-1:0] queue_head;
  logic [TAG_W-1:0] rq_slot;

  assign queue_push = ar_fire && !ar_error;
  assign queue_head = queue_rd_q[TAG_W-1:0];
  assign rq_slot = queue_slot_q[queue_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (rq_pop_i) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
    end
  end

  // Reroute every queued request after a mode change
  logic [TAG_W-1:0] reroute_entry;
  logic reroute_active;
  port_mask_t reroute_adm;
  port_e reroute_pick;

  bn_ni_init_reroute #(
      .SLOTS(READ_SLOTS)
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
    if (queue_push) begin
      queue_slot_q[queue_wr_q[TAG_W-1:0]]  <= alloc_slot;
      queue_dst_q[queue_wr_q[TAG_W-1:0]]   <= ar_node;
      queue_adm_q[queue_wr_q[TAG_W-1:0]]   <= ar_adm;
      queue_pick_q[queue_wr_q[TAG_W-1:0]]  <= ar_pick;
      queue_id_q[queue_wr_q[TAG_W-1:0]]    <= arid;
      queue_addr_q[queue_wr_q[TAG_W-1:0]]  <= araddr;
      queue_len_q[queue_wr_q[TAG_W-1:0]]   <= arlen[BEAT_W-1:0];
      queue_size_q[queue_wr_q[TAG_W-1:0]]  <= arsize;
      queue_burst_q[queue_wr_q[TAG_W-1:0]] <= arburst;
      queue_lock_q[queue_wr_q[TAG_W-1:0]]  <= arlock;
      queue_cache_q[queue_wr_q[TAG_W-1:0]] <= arcache;
      queue_prot_q[queue_wr_q[TAG_W-1:0]]  <= arprot;
      queue_qos_q[queue_wr_q[TAG_W-1:0]]   <= arqos;
    end
  end

  // Present the oldest request
  assign rq_valid_o = queue_wr_q != queue_rd_q;

  always_comb begin
    rq_hdr_o       = '0;
    rq_hdr_o.ptype = PKT_RD_REQ;
    rq_hdr_o.dst   = queue_dst_q[queue_head];
    rq_hdr_o.adm   = queue_adm_q[queue_head];
    rq_hdr_o.pick  = queue_pick_q[queue_head];
    rq_hdr_o.tag   = rq_slot;
    rq_hdr_o.id    = queue_id_q[queue_head];
    rq_hdr_o.addr  = queue_addr_q[queue_head];
    rq_hdr_o.len   = AXI_LEN_W'(queue_len_q[queue_head]);
    rq_hdr_o.size  = queue_size_q[queue_head];
    rq_hdr_o.burst = queue_burst_q[queue_head];
    rq_hdr_o.lock  = queue_lock_q[queue_head];
    rq_hdr_o.cache = queue_cache_q[queue_head];
    rq_hdr_o.prot  = queue_prot_q[queue_head];
    rq_hdr_o.qos   = queue_qos_q[queue_head];
  end

  // Choose the next R beat among the oldest slot of every ID. A burst keeps R while its beats are
  // present, so bursts of different IDs interleave only where one waits for the network.
  logic [READ_SLOTS-1:0] beat_ready;
  logic r_space;
  logic pick_valid;
  logic [TAG_W-1:0] pick_slot;
  logic [READ_SLOTS-1:0] pick_onehot;
  logic pick_fire;
  logic pick_data;
  logic pick_last;
  logic [AXI_LEN_W-1:0] pick_beat;
  logic r_done;
  logic [TAG_W-1:0] rslot_q;

  logic [READ_SLOTS-1:0] has_data;
  logic [READ_SLOTS-1:0] at_last;
  logic [READ_SLOTS-1:0][1:0] next_resp;
  logic [AXI_ID_W-1:0] pick_id;
  logic [1:0] pick_resp;

  // Classify every slot's next beat ahead of the choice
  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      has_data[s] = sent_q[s] < AXI_LEN_W'(received_q[s]);
      at_last[s] = sent_q[s] == last_q[s];
      next_resp[s] = has_data[s] ? beat_resp_q[s][sent_q[s][BEAT_W-1:0]] : cut_resp_q[s];
      beat_ready[s] = busy_q[s] && first[s] &&
          (has_data[s] || (cut_q[s] && !(hold_q[s] && recovering_i)));
    end
  end

  assign r_space = !rvalid || rready;

  bn_ni_init_arb #(
      .N(READ_SLOTS)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (beat_ready),
      .advance     (r_space),
      .stay        (!pick_last),
      .grant_valid (pick_valid),
      .grant_onehot(pick_onehot),
      .grant_index (pick_slot)
  );

  // Select the winner's fields with the one-hot grant, which fans out far less than the index
  always_comb begin
    pick_data = 1'b0;
    pick_last = 1'b0;
    pick_beat = '0;
    pick_id   = '0;
    pick_resp = '0;
    for (int s = 0; s < READ_SLOTS; s++) begin
      pick_data = pick_data | (pick_onehot[s] && has_data[s]);
      pick_last = pick_last | (pick_onehot[s] && at_last[s]);
      pick_beat = pick_beat | ({AXI_LEN_W{pick_onehot[s]}} & sent_q[s]);
      pick_id   = pick_id | ({AXI_ID_W{pick_onehot[s]}} & id_q[s]);
      pick_resp = pick_resp | ({2{pick_onehot[s]}} & next_resp[s]);
    end
  end

  assign pick_fire = pick_valid && r_space;
  assign r_done    = rvalid && rready && rlast;

  // Per-ID release order
  bn_ni_init_order #(
      .SLOTS(READ_SLOTS),
      .IDS  (1 << AXI_ID_W)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (ar_fire),
      .alloc_id     (arid),
      .alloc_slot   (alloc_slot),
      .release_valid(pick_fire && pick_last),
      .release_slot (pick_onehot),
      .first_o      (first)
  );

  // Update the slot table
  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_slot
    logic alloc_here;
    logic inject_here;
    logic data_here;
    logic tail_here;
    logic cut_here;
    logic pick_here;

    assign alloc_here  = ar_fire && alloc_onehot[s];
    assign inject_here = rq_pop_i && (rq_slot == TAG_W'(s));
    assign data_here   = data_valid_i && (data_slot_i == TAG_W'(s));
    assign tail_here   = data_here && data_tail_i;
    assign cut_here    = cut_valid_i && (cut_slot_i == TAG_W'(s));
    assign pick_here   = pick_fire && pick_onehot[s];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q[s]     <= 1'b0;
        injected_q[s] <= 1'b0;
        cut_q[s]      <= 1'b0;
        hold_q[s]     <= 1'b0;
        id_q[s]       <= '0;
        last_q[s]     <= '0;
        received_q[s] <= '0;
        sent_q[s]     <= '0;
        cut_resp_q[s] <= RESP_OKAY;
      end else begin
        if (alloc_here) begin
          busy_q[s]     <= 1'b1;
          injected_q[s] <= 1'b0;
          cut_q[s]      <= ar_error;
          hold_q[s]     <= 1'b0;
          id_q[s]       <= arid;
          last_q[s]     <= arlen;
          received_q[s] <= '0;
          sent_q[s]     <= '0;
          cut_resp_q[s] <= ar_resp;
        end

        if (inject_here) begin
          injected_q[s] <= 1'b1;
        end

        if (data_here) begin
          received_q[s] <= received_q[s] + 1'b1;
        end

        // A tail short of the burst leaves the missing beats as SLVERR
        if (tail_here || cut_here) begin
          cut_q[s]      <= 1'b1;
          cut_resp_q[s] <= RESP_SLVERR;
        end

        // Abort what the network still owes, keeping the beats already received
        if (abort_i) begin
          if (busy_q[s] && (injected_q[s] || inject_here) && !cut_q[s] && !tail_here && !cut_here)
          begin
            cut_q[s]      <= 1'b1;
            cut_resp_q[s] <= RESP_SLVERR;
            hold_q[s]     <= 1'b1;
          end else begin
            hold_q[s] <= 1'b0;
          end
        end

        if (pick_here) begin
          sent_q[s] <= sent_q[s] + 1'b1;
        end

        // Free the slot only when its last beat is taken, so that at most READ_SLOTS reads are
        // outstanding on the port
        if (r_done && (rslot_q == TAG_W'(s))) begin
          busy_q[s] <= 1'b0;
        end
      end
    end

    // Beat responses are data, qualified by the received count
    always_ff @(posedge clk) begin
      if (data_here) begin
        beat_resp_q[s][data_beat_i] <= data_resp_i;
      end
    end

    assign open_o[s] = busy_q[s] && injected_q[s] && !cut_q[s];
    assign id_o[s]   = id_q[s];
  end

  // Read data storage, slot by beat
  logic [AXI_DATA_W-1:0] ram_rd_data;

  bn_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(READ_SLOTS * MAX_BEATS)
  ) u_data (
      .clk    (clk),
      .wr_en  (data_valid_i),
      .wr_addr({data_slot_i, data_beat_i}),
      .wr_data(data_payload_i),
      .rd_en  (pick_fire && pick_data),
      .rd_addr({pick_slot, pick_beat[BEAT_W-1:0]}),
      .rd_data(ram_rd_data)
  );

  // R output register; the RAM output is its data stage
  logic rvalid_q;
  logic [AXI_ID_W-1:0] rid_q;
  logic [1:0] rresp_q;
  logic rlast_q;
  logic rzero_q;

  // Clear the register with the core reset's next value too, so rvalid is low from the first
  // reset cycle
  always_ff @(posedge clk) begin
    if (!rst_n || !rst_next_n) begin
      rvalid_q <= 1'b0;
      rid_q    <= '0;
      rresp_q  <= RESP_OKAY;
      rlast_q  <= 1'b0;
      rzero_q  <= 1'b1;
      rslot_q  <= '0;
    end else if (r_space) begin
      rvalid_q <= pick_valid;
      if (pick_valid) begin
        rslot_q <= pick_slot;
        rid_q   <= pick_id;
        rresp_q <= pick_resp;
        rlast_q <= pick_last;
        rzero_q <= !pick_data;
      end
    end
  end

  assign rvalid = rvalid_q;
  assign rid    = rid_q;
  assign rresp  = rresp_q;
  assign rlast  = rlast_q;
  assign rdata  = rzero_q ? '0 : ram_rd_data;

  // Count unmapped reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decerr_o <= 1'b0;
    end else begin
      decerr_o <= ar_fire && (ar_resp == RESP_DECERR);
    end
  end

endmodule
