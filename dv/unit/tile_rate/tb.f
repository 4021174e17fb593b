-f rtl/bn_tile.f
-f rtl/bn_chk.f
dv/common/bn_dv_pkg.sv
dv/common/bn_clk_gen.sv
dv/common/bn_pctl_model.sv
dv/unit/tile_rate/bn_rate_pkg.sv
dv/unit/tile_rate/bn_rate_port.sv
dv/unit/tile_rate/bn_rate_link_mon.sv
dv/unit/tile_rate/bn_rate_bond_mon.sv
dv/unit/tile_rate/bn_rate_tile.sv
dv/unit/tile_rate/tb_tile_rate.sv
dv/common/bn_chk_count.cpp
