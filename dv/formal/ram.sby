[tasks]
horiz_prove prove horiz
vert_prove prove vert
vert_cover cover vert

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
multiclock on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v
horiz: read_slang -f dv/formal/ram.f --top bn_fv_ram -G DEPTH=20
vert: read_slang -f dv/formal/ram.f --top bn_fv_ram -G DEPTH=32
prep -top bn_fv_ram
memory_map
opt -fast
opt_clean
stat

[files]
rtl rtl
dv/formal dv/formal
