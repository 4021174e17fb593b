rtl/bn_pkg.sv
dv/model/bn_route_model_pkg.sv
rtl/router/bn_route.sv
dv/unit/route/tb_route.sv
