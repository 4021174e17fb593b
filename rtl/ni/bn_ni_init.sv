// Initiator network interface

module bn_ni_init
  import bn_pkg::*;
#(
    parameter logic [AXI_ADDR_W-1:0] MAP_BASE = MAP_BASE_DEFAULT,
    parameter int unsigned MESH_X = MESH_X_DEFAULT,
    parameter int unsigned MESH_Y = MESH_Y_DEFAULT,
    parameter int unsigned MESH_Z = MESH_Z_DEFAULT
) (
    input logic  clk,
    input logic  rst_n,
    input logic  rst_next_n,
    input logic  por_n,
    input node_t node_i,
    input cfg_t  cfg_i,

    bn_axi_if.subordinate axi,
    bn_link_if.tx         to_router,
    bn_link_if.rx         from_router,

    input  logic recover_i,
    output logic idle_o,
    output logic held_o,
    output logic stale_o,
    output logic decerr_o,
    output logic poison_o
);

  localparam int unsigned DECERR_OWED_W = 4;

  // Recovery edge and epoch
  logic recover_q;
  logic abort;
  logic [EPOCH_W-1:0] epoch_q;

  // Leave reset as if recovery had already been entered. The recovery controller also resets
  // into recovery, so a reset alone must not read as a new entry and abort or move the epoch.
  // The flop is set from the core reset's next value as well, so no edge is found in any reset
  // cycle, the first one included.
  always_ff @(posedge clk) begin
    if (!rst_n || !rst_next_n) begin
      recover_q <= 1'b1;
    end else begin
      recover_q <= recover_i;
    end
  end

  assign abort = recover_i && !recover_q;

  // The epoch survives a functional reset, so late responses of the old epoch stay stale
  always_ff @(posedge clk) begin
    if (!por_n) begin
      epoch_q <= '0;
    end else if (abort) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  // Link status
  logic link_up_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= 1'b1;
    end
  end

  assign to_router.cost = '0;
  assign to_router.alive = link_up_q;
  assign to_router.sleep = 1'b0;
  assign from_router.ready = link_up_q;

  // Read side
  logic rq_valid;
  hdr_t rq_hdr;
  logic rq_pop;
  logic data_valid;
  logic [TAG_W-1:0] data_slot;
  logic [$clog2(MAX_BEATS)-1:0] data_beat;
  logic [FLIT_DATA_W-1:0] data_payload;
  logic [1:0] data_resp;
  logic data_tail;
  logic cut_valid;
  logic [TAG_W-1:0] cut_slot;
  logic [READ_SLOTS-1:0] read_open;
  logic [READ_SLOTS-1:0][AXI_ID_W-1:0] read_id;
  logic read_decerr;
  logic read_reroute;

  bn_ni_init_rd #(
      .MAP_BASE(MAP_BASE),
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .MESH_Z  (MESH_Z)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_next_n    (rst_next_n),
      .node_i        (node_i),
      .mode_i        (cfg_i.route_mode),
      .recovering_i  (recover_q),
      .abort_i       (abort),
      .arvalid       (axi.arvalid),
      .arready       (axi.arready),
      .arid          (axi.arid),
      .araddr        (axi.araddr),
      .arlen         (axi.arlen),
      .arsize        (axi.arsize),
      .arburst       (axi.arburst),
      .arlock        (axi.arlock),
      .arcache       (axi.arcache),
      .arprot        (axi.arprot),
      .arqos         (axi.arqos),
      .rvalid        (axi.rvalid),
      .rready        (axi.rready),
      .rid           (axi.rid),
      .rdata         (axi.rdata),
      .rresp         (axi.rresp),
      .rlast         (axi.rlast),
      .rq_valid_o    (rq_valid),
      .rq_hdr_o      (rq_hdr),
      .rq_pop_i      (rq_pop),
      .data_valid_i  (data_valid),
      .data_slot_i   (data_slot),
      .data_beat_i   (data_beat),
      .data_payload_i(data_payload),
      .data_resp_i   (data_resp),
      .data_tail_i   (data_tail),
      .cut_valid_i   (cut_valid),
      .cut_slot_i    (cut_slot),
      .open_o        (read_open),
      .id_o          (read_id),
      .decerr_o      (read_decerr),
      .reroute_busy_o(read_reroute)
  );

  // Write side
  logic wq_valid;
  logic wq_error;
  hdr_t wq_hdr;
  logic wq_pop;
  logic stage_rd_en;
  logic [$clog2(MAX_BEATS)-1:0] stage_rd_beat;
  logic stage_done;
  logic [FLIT_DATA_W-1:0] stage_rd_data;
  logic [FLIT_SIDE_W-1:0] stage_rd_side;
  logic done_valid;
  logic [TAG_W-1:0] done_slot;
  logic [1:0] done_resp;
  logic [WRITE_SLOTS-1:0] write_open;
  logic [WRITE_SLOTS-1:0][AXI_ID_W-1:0] write_id;
  logic write_pending;
  logic write_decerr;
  logic write_reroute;

  bn_ni_init_wr #(
      .MAP_BASE(MAP_BASE),
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .MESH_Z  (MESH_Z)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_next_n     (rst_next_n),
      .node_i         (node_i),
      .mode_i         (cfg_i.route_mode),
      .recovering_i   (recover_q),
      .abort_i        (abort),
      .awvalid        (axi.awvalid),
      .awready        (axi.awready),
      .awid           (axi.awid),
      .awaddr         (axi.awaddr),
      .awlen          (axi.awlen),
      .awsize         (axi.awsize),
      .awburst        (axi.awburst),
      .awlock         (axi.awlock),
      .awcache        (axi.awcache),
      .awprot         (axi.awprot),
      .awqos          (axi.awqos),
      .wvalid         (axi.wvalid),
      .wready         (axi.wready),
      .wdata          (axi.wdata),
      .wstrb          (axi.wstrb),
      .wlast          (axi.wlast),
      .bvalid         (axi.bvalid),
      .bready         (axi.bready),
      .bid            (axi.bid),
      .bresp          (axi.bresp),
      .wq_valid_o     (wq_valid),
      .wq_error_o     (wq_error),
      .wq_hdr_o       (wq_hdr),
      .wq_pop_i       (wq_pop),
      .stage_rd_en_i  (stage_rd_en),
      .stage_rd_beat_i(stage_rd_beat),
      .stage_done_i   (stage_done),
      .stage_rd_data_o(stage_rd_data),
      .stage_rd_side_o(stage_rd_side),
      .done_valid_i   (done_valid),
      .done_slot_i    (done_slot),
      .done_resp_i    (done_resp),
      .open_o         (write_open),
      .id_o           (write_id),
      .pending_o      (write_pending),
      .decerr_o       (write_decerr),
      .reroute_busy_o (write_reroute)
  );

  // Injection
  // A new packet also waits while the answer to the router's last sleep is still high.
  logic hold_q;
  logic inject_hold;
  logic inject_busy;

  assign inject_hold = recover_i || cfg_i.inject_hold || read_reroute || write_reroute;

  bn_ni_init_inject u_inject (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_i         (node_i),
      .epoch_i        (epoch_q),
      .hold_i         (inject_hold || !to_router.ready || from_router.sleep),
      .rq_valid_i     (rq_valid),
      .rq_hdr_i       (rq_hdr),
      .rq_pop_o       (rq_pop),
      .wq_valid_i     (wq_valid),
      .wq_error_i     (wq_error),
      .wq_hdr_i       (wq_hdr),
      .wq_pop_o       (wq_pop),
      .stage_rd_en_o  (stage_rd_en),
      .stage_rd_beat_o(stage_rd_beat),
      .stage_done_o   (stage_done),
      .stage_rd_data_i(stage_rd_data),
      .stage_rd_side_i(stage_rd_side),
      .flit_valid_o   (to_router.valid),
      .flit_vc_o      (to_router.vc),
      .flit_o         (to_router.flit),
      .credit_i       (to_router.credit),
      .clear_i        (!to_router.ready),
      .busy_o         (inject_busy)
  );

  // Ejection
  logic eject_idle;

  bn_ni_init_eject u_eject (
      .clk             (clk),
      .rst_n           (rst_n),
      .epoch_i         (epoch_q),
      .abort_i         (abort),
      .flit_valid_i    (from_router.valid),
      .flit_vc_i       (from_router.vc),
      .flit_i          (from_router.flit),
      .credit_o        (from_router.credit),
      .router_alive_i  (from_router.alive),
      .router_sleep_i  (from_router.sleep),
      .router_restart_i(!from_router.alive),
      .read_open_i     (read_open),
      .read_id_i       (read_id),
      .write_open_i    (write_open),
      .write_id_i      (write_id),
      .data_valid_o    (data_valid),
      .data_slot_o     (data_slot),
      .data_beat_o     (data_beat),
      .data_payload_o  (data_payload),
      .data_resp_o     (data_resp),
      .data_tail_o     (data_tail),
      .cut_valid_o     (cut_valid),
      .cut_slot_o      (cut_slot),
      .done_valid_o    (done_valid),
      .done_slot_o     (done_slot),
      .done_resp_o     (done_resp),
      .idle_o          (eject_idle),
      .stale_o         (stale_o),
      .poison_o        (poison_o)
  );

  // Wake the router while a request is at the port or waits to be injected
  assign to_router.wake = axi.arvalid || axi.awvalid
      || (!inject_hold && (rq_valid || write_pending));

  // Answer the router's sleep once no packet is under way and no credit is on its way
  // The answer stays until the sleep falls, because ejection credits keep going back after it.
  bn_sticky_hold u_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .sleep_i(from_router.sleep),
      .ready_i(!inject_busy && (from_router.credit == '0)),
      .hold_o (hold_q)
  );

  assign from_router.hold = hold_q;

  // Status. Requests that wait behind a hold count as idle, because they enter the network only
  // after the hold with the epoch and mode of that time, and recovery must not wait on an initiator
  // that keeps issuing.
  assign held_o = inject_hold && !inject_busy;
  assign idle_o = (inject_hold || (!rq_valid && !write_pending)) && !inject_busy && eject_idle;

  // Spread a read and a write DECERR of one cycle over two pulses. The backlog saturates, so a
  // long run of unmapped requests on both channels at once loses counts instead of wrapping.
  localparam logic [DECERR_OWED_W:0] DECERR_OWED_MAX = {1'b0, {DECERR_OWED_W{1'b1}}};

  logic [DECERR_OWED_W-1:0] decerr_owed_q;
  logic [  DECERR_OWED_W:0] decerr_owed;

  assign decerr_owed = {1'b0, decerr_owed_q} + (DECERR_OWED_W + 1)'(read_decerr) +
      (DECERR_OWED_W + 1)'(write_decerr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decerr_owed_q <= '0;
      decerr_o      <= 1'b0;
    end else begin
      decerr_o <= decerr_owed != '0;
      if (decerr_owed == '0) begin
        decerr_owed_q <= '0;
      end else if (decerr_owed > DECERR_OWED_MAX) begin
        decerr_owed_q <= DECERR_OWED_MAX[DECERR_OWED_W-1:0];
      end else begin
        decerr_owed_q <= DECERR_OWED_W'(decerr_owed - 1'b1);
      end
    end
  end

  // Unused configuration fields
  logic unused;
  assign unused = ^{cfg_i.sel_mode, cfg_i.cost_decay_shift, cfg_i.cost_clamp, cfg_i.cost_hyst,
                    cfg_i.gate_threshold, cfg_i.off_threshold, from_router.cost,
                    from_router.wake};

endmodule
