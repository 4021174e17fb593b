rtl/bn_pkg.sv
rtl/router/bn_route.sv
dv/formal/bn_fv_route.sv
