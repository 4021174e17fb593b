-f rtl/bn_tile.f
rtl/top/bn_rst_seq.sv
rtl/top/bn_recover.sv
-f rtl/bn_chk.f
dv/common/bn_dv_pkg.sv
dv/common/bn_pctl_model.sv
dv/common/bn_tile_bench.sv
dv/unit/tile_pair/tb_tile_pair.sv
dv/common/bn_chk_count.cpp
