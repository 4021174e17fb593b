+incdir+dv/top/mesh
-fno-inline
-MAKEFLAGS OPT_FAST=-O1
-MAKEFLAGS OPT_SLOW=-O0
-f rtl/bn_tier.f
-f rtl/bn_chk.f
dv/common/bn_dv_pkg.sv
dv/model/bn_ref_pkg.sv
dv/common/bn_clk_gen.sv
dv/common/bn_bond_model.sv
dv/common/bn_axi_init.sv
dv/common/bn_axi_slice.sv
dv/common/bn_axi_if_chk.sv
dv/common/bn_pctl_model.sv
dv/top/mesh/tb_mesh.sv
