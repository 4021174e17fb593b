+define+BN_FLIT_DATA_W=98
+define+BN_FLIT_SIDE_W=2
rtl/bn_pkg.sv
rtl/router/bn_router_pkg.sv
rtl/lib/bn_clk_gate.sv
rtl/router/bn_xbar_out.sv
dv/formal/bn_fv_xbar_out.sv
