`verilator_config

// Build the tile once for all 64 nodes, because the flat 4x4x4 mesh does not fit CI's time or memory
hier_block -module "bn_tile"
