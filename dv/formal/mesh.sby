[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 60
multiclock on

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
read_slang -f dv/formal/mesh.f --top bn_fv_mesh
prep -top bn_fv_mesh
memory_map
opt -fast
opt_clean
stat

[files]
rtl rtl
dv/formal dv/formal
