-fno-inline
-f rtl/bn_noc.f
-f rtl/bn_chk.f
dv/top/noc_elab/noc_elab_harness.sv
dv/top/noc_elab/tb_noc_elab.sv
dv/top/noc_elab_z4/tb_noc_elab_z4.sv
dv/common/bn_chk_count.cpp
dv/top/mesh/bn_sat_mon.cpp
