-f rtl/bn_tile.f
-f rtl/bn_chk.f
dv/common/bn_dv_pkg.sv
dv/common/bn_pctl_model.sv
dv/common/bn_tile_bench.sv
dv/unit/tile_pwr/tb_tile_pwr.sv
dv/common/bn_chk_count.cpp
