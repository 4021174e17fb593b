[tasks]
prove
cover
switch_prove switch
switch_cover switch

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
switch_prove: mode prove
switch_prove: depth 8
switch_cover: mode cover
switch_cover: depth 30
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
~switch: read_slang -f dv/formal/alloc.f --top bn_fv_alloc
switch: read_slang -f dv/formal/alloc.f --top bn_fv_alloc -G SWITCH_BOUND=1
prep -top bn_fv_alloc
opt -fast
cover: chformal -cover -remove c:*alloc_cover_sa_won_late
switch_cover: chformal -cover -remove c:* c:*alloc_cover_sa_won_late %d
stat

[files]
rtl rtl
dv/formal dv/formal
