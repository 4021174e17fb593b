[tasks]
rsp_any bmc any
cover_any cover any

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
any: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=64
prep -top bn_fv_router
memory_map
opt -fast
opt_clean
stat

[files]
rtl rtl
dv/formal dv/formal
