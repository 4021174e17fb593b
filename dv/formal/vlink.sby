[tasks]
rsp_phase0 bmc p0
rsp_half bmc phalf
rsp_skew bmc pskew
bond_skew bmc pskewb
rsp_drift bmc pdrift
cover_phase0 cover p0
cover_half cover phalf
fill_phase0 fill f0
fill_half fill fhalf
fill_skew_phase0 fill fskew0
fill_skew_half fill fskewhalf
fill_drift fill fdrift
fill_reached_skew fcover fskewhalf
fill_reached_phase0 fcover f0
fill_reached_half fcover fhalf
prove_phase0 prove i0
prove_half prove ihalf
cover_induct_phase0 cover i0

[options]
bmc: mode bmc
bmc: depth 64
cover: mode cover
cover: depth 64
fill: mode bmc
fill: depth 80
fcover: mode cover
fcover: depth 80
prove: mode prove
prove: depth 16
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc yices
fill: abc bmc3
fcover: smtbmc yices
prove: smtbmc yices

[script]
read_verilog -formal dv/formal/bn_fv_clocks.v dv/formal/bn_fv_anyseq.v dv/formal/bn_fv_anyconst.v dv/formal/bn_fv_delay.v
p0: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=0
phalf: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=1
pskew: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=1 -G SKEW=1
pskewb: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=1 -G SKEW=1
pdrift: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G DRIFT=1
f0: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=0 -G FILL_ONLY=1 -G FILL_MAX=5
fhalf: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=1 -G FILL_ONLY=1 -G FILL_MAX=4
fskew0: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=0 -G FILL_ONLY=1 -G SKEW=1 -G FILL_MAX=5
fskewhalf: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=1 -G FILL_ONLY=1 -G SKEW=1
i0: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=0 -G INDUCT=1 -G FILL_MAX=5
ihalf: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G PHASE=1 -G INDUCT=1 -G FILL_MAX=4
fdrift: read_slang -f dv/formal/vlink.f --top bn_fv_vlink -G DRIFT=1 -G FILL_ONLY=1
prep -top bn_fv_vlink
memory_map
opt -fast
opt_clean
fill: chformal -assert -remove c:* c:*fifo_fill %d
cover: chformal -cover -remove c:*fifo_fill_reached
fcover: chformal -cover -remove c:* c:*fifo_fill_reached %d
prove: chformal -assert -remove c:*u_in_mon.* c:*u_out_mon.* c:*u_progress.*
p0: chformal -assert -remove c:*_bond c:*fifo_no_overwrite
phalf: chformal -assert -remove c:*_bond c:*fifo_no_overwrite
pskew: chformal -assert -remove c:*_bond c:*fifo_no_overwrite
stat

[files]
rtl rtl
dv/formal dv/formal
