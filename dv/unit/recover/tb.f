rtl/bn_pkg.sv
rtl/lib/bn_sync2.sv
rtl/top/bn_recover.sv
rtl/chk/bn_sync2_chk.sv
rtl/chk/bn_recover_chk.sv
rtl/chk/bn_binds.sv
dv/unit/recover/tb_recover.sv
