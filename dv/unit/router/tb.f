rtl/bn_pkg.sv
rtl/if/bn_link_if.sv
rtl/lib/bn_ram_1r1w.sv
rtl/lib/bn_ram_macros.sv
rtl/chk/bn_ram_1r1w_chk.sv
rtl/lib/bn_clk_gate.sv
rtl/lib/bn_late_mux.sv
rtl/lib/bn_due_count.sv
rtl/router/bn_router_pkg.sv
rtl/router/bn_route.sv
rtl/router/bn_cost_pick.sv
rtl/router/bn_cost_array.sv
rtl/router/bn_cost.sv
rtl/router/bn_alloc_rr.sv
rtl/router/bn_alloc.sv
rtl/router/bn_inport.sv
rtl/router/bn_xbar_out.sv
rtl/router/bn_router.sv
rtl/chk/bn_link_chk.sv
rtl/chk/bn_inport_chk.sv
rtl/chk/bn_alloc_chk.sv
rtl/chk/bn_xbar_out_chk.sv
rtl/chk/bn_cost_chk.sv
rtl/chk/bn_flow_chk.sv
rtl/chk/bn_flow_binds.sv
rtl/chk/bn_class_chk.sv
rtl/chk/bn_credit_chk.sv
rtl/chk/bn_credit_out_chk.sv
rtl/chk/bn_binds.sv
dv/common/bn_dv_pkg.sv
dv/model/bn_route_model_pkg.sv
dv/model/bn_cost_model_pkg.sv
dv/unit/router/tb_router.sv
dv/common/bn_chk_count.cpp
