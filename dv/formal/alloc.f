rtl/bn_pkg.sv
rtl/lib/bn_clk_gate.sv
rtl/router/bn_alloc_rr.sv
rtl/router/bn_alloc.sv
dv/formal/bn_fv_alloc.sv
