-f dv/top/mesh/tb.f
dv/top/mesh_small/tb_mesh_small.sv
