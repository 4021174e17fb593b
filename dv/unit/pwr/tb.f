rtl/bn_pkg.sv
rtl/pwr/bn_pwr.sv
dv/common/bn_dv_pkg.sv
dv/common/bn_pctl_model.sv
dv/unit/pwr/tb_pwr.sv
