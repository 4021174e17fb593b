-GMESH_X=4
-GMESH_Y=4
-GMESH_Z=4
-f dv/common/bn_tile_lib.f
dv/top/mesh/bn_sat_mon.sv
