rtl/bn_pkg.sv
rtl/if/bn_link_if.sv
rtl/lib/bn_ram_1r1w.sv
rtl/ni/bn_ni_tgt_pkg.sv
rtl/ni/bn_ni_tgt_fifo.sv
rtl/ni/bn_ni_tgt_rsp.sv
dv/formal/bn_fv_ni_tgt.sv
