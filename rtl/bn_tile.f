rtl/bn_pkg.sv
rtl/router/bn_router_pkg.sv
rtl/ni/bn_ni_tgt_pkg.sv
rtl/top/bn_top_pkg.sv
rtl/if/bn_link_if.sv
rtl/if/bn_axi_if.sv
rtl/if/bn_apb_if.sv
rtl/if/bn_pctl_if.sv
rtl/lib/bn_ram_1r1w.sv
rtl/lib/bn_ram_macros.sv
rtl/lib/bn_ram_1p.sv
rtl/lib/bn_clk_gate.sv
rtl/lib/bn_late_mux.sv
rtl/lib/bn_sync2.sv
rtl/lib/bn_rst_sync.sv
rtl/lib/bn_iso_clamp.sv
rtl/lib/bn_due_count.sv
rtl/lib/bn_sticky_hold.sv
rtl/router/bn_alloc.sv
rtl/router/bn_alloc_rr.sv
rtl/router/bn_inport.sv
rtl/router/bn_route.sv
rtl/router/bn_cost_pick.sv
rtl/router/bn_cost_array.sv
rtl/router/bn_cost.sv
rtl/router/bn_router.sv
rtl/router/bn_xbar_out.sv
rtl/pwr/bn_pwr.sv
rtl/pwr/bn_link_iso.sv
rtl/vlink/bn_vlink.sv
rtl/vlink/bn_vlink_ctrl.sv
rtl/vlink/bn_vlink_rx.sv
rtl/vlink/bn_vlink_tx.sv
rtl/ni/bn_ni_init.sv
rtl/ni/bn_ni_init_arb.sv
rtl/ni/bn_ni_init_decode.sv
rtl/ni/bn_ni_init_eject.sv
rtl/ni/bn_ni_init_inject.sv
rtl/ni/bn_ni_init_order.sv
rtl/ni/bn_ni_init_reroute.sv
rtl/ni/bn_ni_init_slot_pick.sv
rtl/ni/bn_ni_init_rd.sv
rtl/ni/bn_ni_init_wr.sv
rtl/ni/bn_ni_tgt.sv
rtl/ni/bn_ni_tgt_eject.sv
rtl/ni/bn_ni_tgt_fifo.sv
rtl/ni/bn_ni_tgt_req.sv
rtl/ni/bn_ni_tgt_rsp.sv
rtl/top/bn_tile.sv
