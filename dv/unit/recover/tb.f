rtl/bn_pkg.sv
rtl/lib/bn_sync2.sv
rtl/lib/bn_rst_sync.sv
rtl/top/bn_rst_seq.sv
rtl/top/bn_recover.sv
rtl/chk/bn_sync2_chk.sv
rtl/chk/bn_rst_seq_chk.sv
rtl/chk/bn_recover_chk.sv
rtl/chk/bn_binds.sv
dv/unit/recover/tb_recover.sv
