[tasks]
rsp_any bmc any
cover_any cover any
deep_node0 deep node0
deep_node1 deep node1
deep_node4 deep node4
deep_node5 deep node5
deep_node16 deep node16
deep_node17 deep node17
deep_node20 deep node20
deep_node21 deep node21

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12
deep: mode bmc
deep: depth 16
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc yices
deep: abc bmc3

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
any: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=64
node0: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=0
node1: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=1
node4: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=4
node5: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=5
node16: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=16
node17: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=17
node20: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=20
node21: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=21
prep -top bn_fv_router
memory_map
opt -fast
opt_clean
stat

[files]
rtl rtl
dv/formal dv/formal
