-f rtl/bn_tier.f
-f rtl/bn_chk.f
dv/common/bn_dv_pkg.sv
dv/model/bn_ref_pkg.sv
dv/model/bn_route_model_pkg.sv
dv/common/bn_route_legal_chk.sv
dv/common/bn_dv_binds.sv
