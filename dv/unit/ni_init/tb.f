rtl/bn_pkg.sv
rtl/if/bn_link_if.sv
rtl/if/bn_axi_if.sv
rtl/lib/bn_ram_1r1w.sv
rtl/lib/bn_ram_macros.sv
rtl/lib/bn_ram_1p.sv
rtl/lib/bn_due_count.sv
rtl/lib/bn_sticky_hold.sv
rtl/router/bn_route.sv
rtl/ni/bn_ni_init_decode.sv
rtl/ni/bn_ni_init_order.sv
rtl/ni/bn_ni_init_reroute.sv
rtl/ni/bn_ni_init_slot_pick.sv
rtl/ni/bn_ni_init_rd.sv
rtl/ni/bn_ni_init_wr.sv
rtl/ni/bn_ni_init_inject.sv
rtl/ni/bn_ni_init_eject.sv
rtl/ni/bn_ni_init_arb.sv
rtl/ni/bn_ni_init.sv
dv/model/bn_route_model_pkg.sv
dv/unit/ni_init/bn_ni_init_port_chk.sv
dv/unit/ni_init/tb_ni_init.sv
