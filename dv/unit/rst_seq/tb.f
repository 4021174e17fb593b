rtl/bn_pkg.sv
rtl/lib/bn_rst_sync.sv
rtl/top/bn_rst_seq.sv
rtl/chk/bn_rst_seq_chk.sv
rtl/chk/bn_binds.sv
dv/unit/rst_seq/tb_rst_seq.sv
