[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
read_slang -f dv/formal/alloc.f --top bn_fv_alloc
prep -top bn_fv_alloc
opt -fast
stat

[files]
rtl rtl
dv/formal dv/formal
