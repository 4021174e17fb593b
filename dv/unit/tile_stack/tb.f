-f dv/unit/tile_pair/tb.f
dv/unit/tile_stack/tb_tile_stack.sv
