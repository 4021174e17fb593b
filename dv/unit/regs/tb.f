dv/common/bn_csr_map_pkg.sv
dv/unit/regs/tb_regs.sv
