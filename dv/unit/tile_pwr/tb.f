-f rtl/bn_tile.f
-f rtl/bn_chk.f
dv/unit/tile_pwr/tb_tile_pwr.sv
