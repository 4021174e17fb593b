[tasks]
horiz_prove prove horiz
vert_prove prove vert
local_prove prove local
horiz_cover cover horiz
vert_cover cover vert
local_cover cover local
vert_return_prove prove vert_return
horiz_read_prove prove horiz_read
vert_read_prove prove vert_read
local_read_prove prove local_read

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30
multiclock on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clock.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v
horiz: read_slang -f dv/formal/inport.f --top bn_fv_inport
vert: read_slang -f dv/formal/inport.f --top bn_fv_inport -G DEPTH=8 -G CREDIT_REG=0
local: read_slang -f dv/formal/inport.f --top bn_fv_inport -G SPLIT=1
vert_return: read_slang -f dv/formal/inport.f --top bn_fv_inport -G DEPTH=8 -G CREDIT_REG=0 -G CHECK_RETURN=1
horiz_read: read_slang -f dv/formal/inport.f --top bn_fv_inport -G CHECK_READ=1
vert_read: read_slang -f dv/formal/inport.f --top bn_fv_inport -G DEPTH=8 -G CREDIT_REG=0 -G CHECK_READ=1
local_read: read_slang -f dv/formal/inport.f --top bn_fv_inport -G SPLIT=1 -G CHECK_READ=1
prep -top bn_fv_inport
memory_map
opt -fast
opt_clean
stat

[files]
rtl rtl
dv/formal dv/formal
