-f rtl/bn_tile.f
rtl/top/bn_rst_seq.sv
rtl/top/bn_recover.sv
rtl/top/bn_tier.sv
