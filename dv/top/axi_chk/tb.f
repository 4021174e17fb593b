rtl/bn_pkg.sv
dv/common/bn_dv_pkg.sv
dv/common/bn_axi_if_chk.sv
dv/top/axi_chk/tb_axi_chk.sv
