# Flops of the tile by clock gate, for the enable count

set nldm $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set work $::env(WORK)
set file_list [expr {[info exists ::env(FILE_LIST)] ? $::env(FILE_LIST) : "rtl/bn_tile.f"}]

# Read the tile as synthesis does, with the PDK clock gate and register-file macros as cells
foreach lib [lsort [glob $nldm/asap7sc7p5t_*_RVT_SS_nldm_*]] {
  yosys read_liberty -lib $lib
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  yosys read_liberty -lib $nldm/$macro.lib
}
yosys read_slang -D BN_ASAP7 -f $file_list --top bn_tile
yosys hierarchy -check -top bn_tile

# Lower to single-bit flops, keeping small arrays in flops as synthesis does
yosys proc
yosys opt_clean
yosys memory
yosys opt_clean
yosys simplemap

# Keep only flops and clock gates, then write them out
yosys select -set keep t:\$_*FF*_ t:\$_DFF*_ t:ICG*
yosys delete t:* @keep %d
yosys write_json $work/tile_flops.json
yosys log BN_FLOPS_DONE
