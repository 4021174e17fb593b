[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_anyconst.v
read_slang -f dv/formal/route.f --top bn_fv_route
prep -top bn_fv_route
opt -fast
stat

[files]
rtl rtl
dv/formal dv/formal
