+define+BN_FLIT_DATA_W=98
+define+BN_FLIT_SIDE_W=2
rtl/bn_pkg.sv
rtl/router/bn_router_pkg.sv
rtl/if/bn_link_if.sv
rtl/lib/bn_ram_1r1w.sv
rtl/lib/bn_ram_macros.sv
rtl/lib/bn_clk_gate.sv
rtl/lib/bn_late_mux.sv
rtl/lib/bn_sync2.sv
rtl/lib/bn_due_count.sv
rtl/lib/bn_sticky_hold.sv
rtl/router/bn_route.sv
rtl/router/bn_alloc_rr.sv
rtl/router/bn_alloc.sv
rtl/router/bn_inport.sv
rtl/router/bn_xbar_out.sv
rtl/router/bn_router.sv
rtl/vlink/bn_vlink.sv
rtl/vlink/bn_vlink_ctrl.sv
rtl/vlink/bn_vlink_rx.sv
rtl/vlink/bn_vlink_tx.sv
dv/formal/bn_fv_pkg.sv
dv/formal/bn_fv_cost_stub.sv
dv/formal/bn_fv_src.sv
dv/formal/bn_fv_sink.sv
dv/formal/bn_fv_link_mon.sv
dv/formal/bn_fv_progress.sv
dv/formal/bn_fv_mesh.sv
