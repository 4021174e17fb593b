[tasks]
rsp_any bmc any
cover_any cover any
full_node0_eager full n0e
safety_node0 safety n0
cover_ninth_node0_eager ninth n0e lean
rsp_only_node0 deep deep22 n0r lean
rsp_whole_node0 deep deep30 n0r lean
cover_ninth_rsp_node0 ninth n0r lean
turns_prove turns
turns_cover turns

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 12
full: mode bmc
full: depth 18
safety: mode bmc
safety: depth 22
ninth: mode cover
ninth: depth 34
ninth: skip 27
deep: mode bmc
deep22: depth 22
deep30: depth 30
turns_prove: mode prove
turns_prove: depth 6
turns_cover: mode cover
turns_cover: depth 16
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc yices
full: abc bmc3
safety: smtbmc bitwuzla
ninth: smtbmc yices
deep: abc bmc3
turns: smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
any: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=64
n0: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=0
n0e: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=0 -G EAGER_ALL=1
n0r: read_slang -f dv/formal/router.f --top bn_fv_router -G NODE=0 -G RSP_ONLY=1
turns: read_slang -f dv/formal/router.f --top bn_fv_rsp_turns
~turns: prep -top bn_fv_router
turns: prep -top bn_fv_rsp_turns
memory_map
opt -fast
opt_clean
lean: flatten
lean: splitcells
lean: splitnets -driver
lean: opt_clean
lean: opt -fast
cover: chformal -cover -remove c:*chosen_ninth_leaves
ninth: chformal -cover -remove c:* c:*chosen_ninth_leaves %d
safety: chformal -assert -remove c:*chosen_progress
stat

[files]
rtl rtl
dv/formal dv/formal
