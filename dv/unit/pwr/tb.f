rtl/bn_pkg.sv
rtl/pwr/bn_pwr.sv
rtl/chk/bn_pwr_chk.sv
rtl/chk/bn_binds.sv
dv/common/bn_dv_pkg.sv
dv/common/bn_pctl_model.sv
dv/unit/pwr/tb_pwr.sv
