+define+BN_ASAP7
rtl/bn_pkg.sv
rtl/lib/bn_ram_1r1w.sv
rtl/lib/bn_ram_macros.sv
rtl/lib/bn_clk_gate.sv
dv/formal/bn_fv_regfile.sv
dv/formal/bn_fv_ram.sv
