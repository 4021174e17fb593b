[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24
multiclock on

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
read_slang -f dv/formal/xbar_out.f --top bn_fv_xbar_out
prep -top bn_fv_xbar_out
memory_map
opt -fast
opt_clean
stat

[files]
rtl rtl
dv/formal dv/formal
