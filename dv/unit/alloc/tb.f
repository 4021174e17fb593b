rtl/bn_pkg.sv
rtl/lib/bn_clk_gate.sv
rtl/router/bn_alloc_rr.sv
rtl/router/bn_alloc.sv
rtl/chk/bn_alloc_chk.sv
dv/common/bn_dv_pkg.sv
dv/unit/alloc/tb_alloc.sv
