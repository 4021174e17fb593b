+define+BN_FLIT_DATA_W=98
+define+BN_FLIT_SIDE_W=2
rtl/bn_pkg.sv
rtl/lib/bn_ram_1r1w.sv
rtl/lib/bn_ram_macros.sv
rtl/lib/bn_clk_gate.sv
rtl/lib/bn_late_mux.sv
rtl/lib/bn_due_count.sv
rtl/router/bn_route.sv
rtl/router/bn_inport.sv
dv/formal/bn_fv_inport.sv
