-f rtl/bn_tier.f
rtl/top/bn_noc.sv
