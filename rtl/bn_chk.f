rtl/chk/bn_chk_pkg.sv
rtl/chk/bn_alloc_chk.sv
rtl/chk/bn_csr_chk.sv
rtl/chk/bn_inport_chk.sv
rtl/chk/bn_link_chk.sv
rtl/chk/bn_ni_init_chk.sv
rtl/chk/bn_ni_tgt_chk.sv
rtl/chk/bn_ram_1p_chk.sv
rtl/chk/bn_ram_1r1w_chk.sv
rtl/chk/bn_recover_chk.sv
rtl/chk/bn_rst_seq_chk.sv
rtl/chk/bn_sync2_chk.sv
rtl/chk/bn_tile_chk.sv
rtl/chk/bn_vlink_chk.sv
rtl/chk/bn_xbar_out_chk.sv
rtl/chk/bn_cost_chk.sv
rtl/chk/bn_pwr_chk.sv
rtl/chk/bn_hold_chk.sv
rtl/chk/bn_flow_chk.sv
rtl/chk/bn_rsp_wait_chk.sv
rtl/chk/bn_tier_link_pair_chk.sv
rtl/chk/bn_tier_link_chk.sv
rtl/chk/bn_class_chk.sv
rtl/chk/bn_credit_chk.sv
rtl/chk/bn_credit_out_chk.sv
rtl/chk/bn_vlink_fill_chk.sv
rtl/chk/bn_binds.sv
rtl/chk/bn_flow_binds.sv
