+define+BN_ASAP7
rtl/lib/bn_ram_1r1w.sv
rtl/lib/bn_ram_macros.sv
rtl/lib/bn_ram_1p.sv
rtl/lib/bn_sync2.sv
rtl/chk/bn_sync2_chk.sv
rtl/chk/bn_ram_1r1w_chk.sv
rtl/chk/bn_ram_1p_chk.sv
dv/unit/lib/tb_lib_macros.sv
dv/unit/lib/tb_lib_ram_check.sv
dv/unit/lib/tb_lib.sv
