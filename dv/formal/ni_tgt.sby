[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
multiclock on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v
read_slang -f dv/formal/ni_tgt.f --top bn_fv_ni_tgt
prep -top bn_fv_ni_tgt
memory_map
opt -fast
opt_clean
stat

[files]
rtl rtl
dv/formal dv/formal
