-f rtl/bn_tile.f
rtl/csr/bn_csr_counter.sv
rtl/csr/bn_csr.sv
rtl/top/bn_rst_seq.sv
rtl/top/bn_recover.sv
rtl/top/bn_tier.sv
