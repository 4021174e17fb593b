rtl/bn_pkg.sv
rtl/if/bn_apb_if.sv
rtl/csr/bn_csr_counter.sv
rtl/csr/bn_csr.sv
rtl/chk/bn_csr_chk.sv
rtl/chk/bn_binds.sv
dv/common/bn_csr_map_pkg.sv
dv/unit/regs/tb_regs.sv
