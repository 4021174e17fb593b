`verilator_config

// Build the tile once and reuse it for all 64 nodes; the full mesh is too slow to verilate flat
hier_block -module "bn_tile"
