[tasks]
rsp bmc
cover cover

[options]
bmc: mode bmc
bmc: depth 80
cover: mode cover
cover: depth 80
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
read_slang -f dv/formal/vlink.f --top bn_fv_vlink
prep -top bn_fv_vlink
memory_map
opt -fast
opt_clean
stat

[files]
rtl rtl
dv/formal dv/formal
