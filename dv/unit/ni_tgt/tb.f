rtl/bn_pkg.sv
rtl/if/bn_axi_if.sv
rtl/if/bn_link_if.sv
rtl/lib/bn_ram_1r1w.sv
rtl/lib/bn_ram_macros.sv
rtl/lib/bn_due_count.sv
rtl/lib/bn_sticky_hold.sv
rtl/router/bn_route.sv
rtl/ni/bn_ni_tgt_pkg.sv
rtl/ni/bn_ni_tgt_fifo.sv
rtl/ni/bn_ni_tgt_eject.sv
rtl/ni/bn_ni_tgt_req.sv
rtl/ni/bn_ni_tgt_rsp.sv
rtl/ni/bn_ni_tgt.sv
rtl/chk/bn_ram_1r1w_chk.sv
rtl/chk/bn_ni_tgt_chk.sv
dv/common/bn_dv_pkg.sv
dv/model/bn_route_model_pkg.sv
dv/common/bn_axi_slice.sv
dv/common/bn_axi_if_chk.sv
dv/unit/ni_tgt/tb_ni_tgt.sv
