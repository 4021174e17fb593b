dv/coverage/bn_cover_ni_init.sv
dv/coverage/bn_cover_ni_tgt.sv
dv/coverage/bn_cover_inport.sv
dv/coverage/bn_cover_xbar_out.sv
dv/coverage/bn_cover_vlink.sv
dv/coverage/bn_cover_recover.sv
dv/coverage/bn_cover_vlink_rx.sv
dv/coverage/bn_cover_binds.sv
