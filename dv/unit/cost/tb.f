--x-assign unique
--x-initial unique
rtl/bn_pkg.sv
rtl/router/bn_route.sv
rtl/router/bn_cost_pick.sv
rtl/lib/bn_clk_gate.sv
rtl/router/bn_cost_array.sv
rtl/router/bn_cost.sv
rtl/chk/bn_cost_chk.sv
dv/common/bn_dv_pkg.sv
dv/model/bn_route_model_pkg.sv
dv/model/bn_cost_model_pkg.sv
dv/unit/cost/tb_cost.sv
