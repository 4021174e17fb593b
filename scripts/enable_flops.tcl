# Flops of the tile by clock gate, for the enable count
yosys -import

set nldm $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set work $::env(WORK)

# Read the tile as synthesis does, with the PDK clock gate and register-file macros as cells
read_liberty -lib $nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty -lib $nldm/$macro.lib
}
read_slang -D BN_ASAP7 -f rtl/bn_tile.f --top bn_tile
hierarchy -check -top bn_tile

# Lower to single-bit flops, keeping small arrays in flops as synthesis does
proc
opt_clean
memory
opt_clean
simplemap

# Keep only flops and clock gates, then write them out
select -set keep t:\$_*FF*_ t:\$_DFF*_ t:ICG*
delete t:* @keep %d
write_json $work/tile_flops.json
puts BN_FLOPS_DONE
