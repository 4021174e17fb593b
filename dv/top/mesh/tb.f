+incdir+dv/top/mesh
-fno-inline
-f dv/common/bn_tile_lib.f
dv/common/bn_clk_gen.sv
dv/common/bn_bond_model.sv
dv/common/bn_axi_init.sv
dv/common/bn_axi_slice.sv
dv/common/bn_axi_if_chk.sv
dv/common/bn_dev_rst_sync.sv
dv/common/bn_node_harness.sv
dv/common/bn_csr_map_pkg.sv
dv/common/bn_apb_driver.sv
dv/common/bn_apb_chk.sv
dv/model/bn_cost_model_pkg.sv
dv/common/bn_pctl_model.sv
dv/top/mesh/tb_mesh.sv
dv/common/bn_chk_count.cpp
dv/top/mesh/bn_sat_mon.cpp
