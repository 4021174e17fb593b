-fno-inline
-f rtl/bn_noc.f
-f rtl/bn_chk.f
dv/common/bn_dv_pkg.sv
dv/model/bn_ref_pkg.sv
dv/common/bn_clk_gen.sv
dv/common/bn_axi_init.sv
dv/common/bn_axi_slice.sv
dv/common/bn_axi_if_chk.sv
dv/common/bn_dev_rst_sync.sv
dv/common/bn_node_harness.sv
dv/top/noc/tb_noc.sv
dv/common/bn_chk_count.cpp
