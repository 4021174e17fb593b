// Checker binds for the tile and tier

bind bn_rst_seq bn_rst_seq_chk #(
    .RST_LEAD(RST_LEAD)
) u_bn_rst_seq_chk (
    .clk       (clk),
    .por_n     (por_n),
    .rst_link_n(rst_link_n),
    .rst_n     (rst_n)
);

bind bn_recover bn_recover_chk #(
    .QUIET_CYCLES(QUIET_CYCLES)
) u_bn_recover_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .recover_o        (recover_o),
    .reset_seen       (reset_seen),
    .neighbor_left    (neighbor_left),
    .neighbor_in_reset(up_in_reset || down_in_reset),
    .quiet_count      (8'(quiet_count_q)),
    .mode_known       (mode_known_i),
    .mode_adopt       (mode_adopt_o),
    .mode_default     (mode_default_o),
    .mode_match       (mode_match_o),
    .mode_agree       (mode_known_i && up_agrees && down_agrees)
);

bind bn_csr bn_csr_chk u_bn_csr_chk (
    .clk          (clk),
    .por_n        (por_n),
    .rst_n        (rst_n),
    .psel         (apb.psel),
    .penable      (apb.penable),
    .pwrite       (apb.pwrite),
    .paddr        (apb.paddr),
    .pstrb        (apb.pstrb),
    .prdata       (apb.prdata),
    .pready       (apb.pready),
    .pslverr      (apb.pslverr),
    .all_held_idle(all_held_idle_i),
    .mode_write   (write_ok && word == WORD_MODE),
    .mode_adopt   (rst_n && mode_adopt_i),
    .mode_default (rst_n && mode_default_i),
    .mode_known   (mode_known_q),
    .mode_match   (mode_match_i),
    .cfg          (cfg_o)
);

bind bn_tile bn_tile_chk u_bn_tile_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_open_next_i(port_open_next_i),
    .s_awready       (s_awready),
    .s_wready        (s_wready),
    .s_bvalid        (s_bvalid),
    .s_arready       (s_arready),
    .s_rvalid        (s_rvalid),
    .m_awvalid       (m_awvalid),
    .m_wvalid        (m_wvalid),
    .m_bready        (m_bready),
    .m_arvalid       (m_arvalid),
    .m_rready        (m_rready),
    .reset_copy      ({u_vlink_down.router_live, u_vlink_up.router_live} == {2{router_rst_n}}),
    .vlink_offer     ({
      down_out.valid || down_out.cost.valid || down_ahead.valid || (down_in.credit != '0),
      up_out.valid || up_out.cost.valid || up_ahead.valid || (up_in.credit != '0)
    }),
    .router_en       (router_en),
    .vlink_en        ({u_vlink_down.link_en, u_vlink_up.link_en}),
    .idle_o          (idle_o)
);

bind bn_tile bn_rsp_wait_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y),
    .MESH_Z(MESH_Z)
) u_bn_rsp_wait_chk (
    .clk(clk),
    .rst_n(router_rst_n),
    .tile_rst_n(rst_n),
    .link_rst_n(rst_link_n),
    .node(node_i),
    .in_valid({
      r_in_down.valid,
      r_in_up.valid,
      in_link[3].valid,
      in_link[2].valid,
      in_link[1].valid,
      in_link[0].valid,
      r_from_tgt.valid
    }),
    .in_vc({
      r_in_down.vc,
      r_in_up.vc,
      in_link[3].vc,
      in_link[2].vc,
      in_link[1].vc,
      in_link[0].vc,
      r_from_tgt.vc
    }),
    .in_flit({
      r_in_down.flit,
      r_in_up.flit,
      in_link[3].flit,
      in_link[2].flit,
      in_link[1].flit,
      in_link[0].flit,
      r_from_tgt.flit
    }),
    .out_valid({
      r_out_down.valid,
      r_out_up.valid,
      out_link[3].valid,
      out_link[2].valid,
      out_link[1].valid,
      out_link[0].valid,
      r_to_init.valid
    }),
    .out_vc({
      r_out_down.vc,
      r_out_up.vc,
      out_link[3].vc,
      out_link[2].vc,
      out_link[1].vc,
      out_link[0].vc,
      r_to_init.vc
    }),
    .out_flit({
      r_out_down.flit,
      r_out_up.flit,
      out_link[3].flit,
      out_link[2].flit,
      out_link[1].flit,
      out_link[0].flit,
      r_to_init.flit
    }),
    .pwr_state(pwr_state_o),
    .sleep(sleep),
    .present(present),
    .link_up(link_up),
    .far_sleep(far_sleep),
    .far_hold(far_hold),
    .ni_alive(tgt_to_router.alive && router_to_init.ready)
);

bind bn_pwr bn_pwr_chk u_bn_pwr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq           (4'(seq_q)),
    .idle_i        (idle_i),
    .arrive_i      (arrive_i),
    .wake_i        (wake_i),
    .wake_pending  (wake_pending_q),
    .hold_all_i    (hold_all_i),
    .hold_none_i   (hold_none_i),
    .sleep_o       (sleep_o),
    .links_on_o    (links_on_o),
    .router_en_o   (router_en_o),
    .arrive_en_o   (arrive_en_o),
    .router_rst_n_o(router_rst_n_o),
    .iso_o         (iso_o),
    .iso_copies_same(iso_copy_o == {ISO_COPIES{iso_o}}),
    .vlink_copies_same(vlink_on_o == {VLINK_COPIES{links_on_o}}),
    .link_copies_same(links_on_copy_o == {LINK_COPIES{links_on_o}}),
    .sleep_copies_same((sleep_copy_o == {SLEEP_COPIES{sleep_o}})
        && (vlink_sleep_o == {VLINK_COPIES{sleep_o}})),
    .state_o       (2'(state_o)),
    .pctl_off_req_o(pctl_off_req_o),
    .pctl_off_ack_i(pctl_off_ack_i)
);

// Link protocol on every horizontal output and on both network interface injection links
bind bn_tile bn_link_chk #(
    .DEPTH(bn_pkg::DEPTH_HORIZ)
) u_east_link_chk (
    .clk      (clk),
    .rst_n    (rst_n && links_on && far_ready_q[bn_pkg::PORT_EAST]),
    .valid    (east_fwd_o.valid),
    .vc       (east_fwd_o.vc),
    .flit     (east_fwd_o.flit),
    .credit   (east_bwd_i.credit),
    .occupancy('0)
);

bind bn_tile bn_link_chk #(
    .DEPTH(bn_pkg::DEPTH_HORIZ)
) u_west_link_chk (
    .clk      (clk),
    .rst_n    (rst_n && links_on && far_ready_q[bn_pkg::PORT_WEST]),
    .valid    (west_fwd_o.valid),
    .vc       (west_fwd_o.vc),
    .flit     (west_fwd_o.flit),
    .credit   (west_bwd_i.credit),
    .occupancy('0)
);

bind bn_tile bn_link_chk #(
    .DEPTH(bn_pkg::DEPTH_HORIZ)
) u_north_link_chk (
    .clk      (clk),
    .rst_n    (rst_n && links_on && far_ready_q[bn_pkg::PORT_NORTH]),
    .valid    (north_fwd_o.valid),
    .vc       (north_fwd_o.vc),
    .flit     (north_fwd_o.flit),
    .credit   (north_bwd_i.credit),
    .occupancy('0)
);

bind bn_tile bn_link_chk #(
    .DEPTH(bn_pkg::DEPTH_HORIZ)
) u_south_link_chk (
    .clk      (clk),
    .rst_n    (rst_n && links_on && far_ready_q[bn_pkg::PORT_SOUTH]),
    .valid    (south_fwd_o.valid),
    .vc       (south_fwd_o.vc),
    .flit     (south_fwd_o.flit),
    .credit   (south_bwd_i.credit),
    .occupancy('0)
);

bind bn_tile bn_link_chk #(
    .DEPTH  (bn_pkg::DEPTH_LOCAL),
    .VC_USED(4'b0011)
) u_init_link_chk (
    .clk      (clk),
    .rst_n    (rst_n && init_to_router.ready),
    .valid    (init_to_router.valid),
    .vc       (init_to_router.vc),
    .flit     (init_to_router.flit),
    .credit   (init_to_router.credit),
    .occupancy('0)
);

bind bn_tile bn_link_chk #(
    .DEPTH  (bn_pkg::DEPTH_LOCAL),
    .VC_USED(4'b1100)
) u_tgt_link_chk (
    .clk      (clk),
    .rst_n    (rst_n && tgt_to_router.ready),
    .valid    (tgt_to_router.valid),
    .vc       (tgt_to_router.vc),
    .flit     (tgt_to_router.flit),
    .credit   (tgt_to_router.credit),
    .occupancy('0)
);

// Sleep and hold on every horizontal link and on both network interface injection links
bind bn_tile bn_hold_chk u_east_hold_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .far_alive(far_alive_q[bn_pkg::PORT_EAST]),
    .far_sleep(far_sleep_q[bn_pkg::PORT_EAST]),
    .hold     (hold_q[bn_top_pkg::DIR_EAST]),
    .sent     (east_fwd_o.valid || east_fwd_o.cost.valid),
    .credit   (east_bwd_o.credit != '0)
);

bind bn_tile bn_hold_chk u_west_hold_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .far_alive(far_alive_q[bn_pkg::PORT_WEST]),
    .far_sleep(far_sleep_q[bn_pkg::PORT_WEST]),
    .hold     (hold_q[bn_top_pkg::DIR_WEST]),
    .sent     (west_fwd_o.valid || west_fwd_o.cost.valid),
    .credit   (west_bwd_o.credit != '0)
);

bind bn_tile bn_hold_chk u_north_hold_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .far_alive(far_alive_q[bn_pkg::PORT_NORTH]),
    .far_sleep(far_sleep_q[bn_pkg::PORT_NORTH]),
    .hold     (hold_q[bn_top_pkg::DIR_NORTH]),
    .sent     (north_fwd_o.valid || north_fwd_o.cost.valid),
    .credit   (north_bwd_o.credit != '0)
);

bind bn_tile bn_hold_chk u_south_hold_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .far_alive(far_alive_q[bn_pkg::PORT_SOUTH]),
    .far_sleep(far_sleep_q[bn_pkg::PORT_SOUTH]),
    .hold     (hold_q[bn_top_pkg::DIR_SOUTH]),
    .sent     (south_fwd_o.valid || south_fwd_o.cost.valid),
    .credit   (south_bwd_o.credit != '0)
);

bind bn_tile bn_hold_chk u_init_hold_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .far_alive(router_to_init.alive),
    .far_sleep(router_to_init.sleep),
    .hold     (router_to_init.hold),
    .sent     (init_to_router.valid),
    .credit   (router_to_init.credit != '0)
);

bind bn_tile bn_hold_chk u_tgt_hold_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .far_alive(router_to_tgt.alive),
    .far_sleep(router_to_tgt.sleep),
    .hold     (router_to_tgt.hold),
    .sent     (tgt_to_router.valid),
    .credit   (router_to_tgt.credit != '0)
);

bind bn_router bn_class_chk u_bn_class_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tx_valid),
    .vc   (tx_vc),
    .flit (tx_flit)
);

bind bn_vlink_tx bn_vlink_fill_chk u_bn_vlink_fill_chk (
    .clk      (aon_clk),
    .rst_n    (rst_n),
    .up       (up_i),
    .wptr     (wptr),
    .rptr_sync(rptr_sync)
);

bind bn_inport bn_credit_chk #(
    .DEPTH(DEPTH)
) u_bn_credit_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .credit    (credit_link),
    .write     (vc_write),
    .restart   (restart_i),
    .count     (count_q),
    .owed      (owed_q),
    .credit_reg(credit_q)
);

bind bn_xbar_out bn_credit_out_chk u_bn_credit_out_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ready    (ready_i),
    .credit   (credit_i),
    .out_valid(out_valid_o),
    .out_vc   (out_vc_o),
    .count    (count_q),
    .s2_valid (s2_valid_q),
    .s2_vc    (s2_vc_q),
    .reg_valid(out_valid_q),
    .reg_vc   (out_vc_q)
);
