-GMESH_X=2
-GMESH_Y=2
-GMESH_Z=2
-f dv/common/bn_tile_lib.f
