[tasks]
rsp_node0 bmc node0
rsp_node21 bmc node21
cover_node0 cover node0
cover_node21 cover node21

[options]
bmc: mode bmc
node0: depth 15
node21: depth 15
cover: mode cover
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
node0: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=0
node21: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=21
prep -top bn_fv_router
memory_map
opt -fast
opt_clean
stat

[files]
rtl rtl
dv/formal dv/formal
