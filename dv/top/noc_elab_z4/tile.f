-GMESH_X=2
-GMESH_Y=2
-GMESH_Z=4
-f dv/common/bn_tile_lib.f
dv/top/mesh/bn_sat_mon.sv
