+incdir+dv/top/mesh
-fno-inline
-f rtl/bn_tier.f
-f rtl/bn_chk.f
dv/common/bn_dv_pkg.sv
dv/model/bn_ref_pkg.sv
dv/model/bn_route_model_pkg.sv
dv/common/bn_route_legal_chk.sv
dv/common/bn_dv_binds.sv
dv/common/bn_clk_gen.sv
dv/common/bn_bond_model.sv
dv/common/bn_axi_init.sv
dv/common/bn_axi_slice.sv
dv/common/bn_axi_if_chk.sv
dv/common/bn_node_harness.sv
dv/common/bn_csr_map_pkg.sv
dv/common/bn_apb_driver.sv
dv/common/bn_apb_chk.sv
dv/model/bn_cost_model_pkg.sv
dv/common/bn_pctl_model.sv
dv/top/mesh/tb_mesh.sv
