# Tile power at the slow corner from simulated activity

set nldm $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [lsort [glob $nldm/asap7sc7p5t_*_RVT_SS_nldm_*]] {
  read_liberty $lib
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $nldm/$macro.lib
}

read_verilog $::env(NETLIST)
link_design bn_tile
read_sdc $::env(SDC)

# Annotate the activity and count the pins that took it from the VCD
read_vcd -scope $::env(SCOPE) $::env(VCD)
sta::redirect_string_begin
report_activity_annotation
set annotation [sta::redirect_string_end]
puts $annotation
set annotated 0
foreach line [split $annotation "\n"] {
  if {[regexp {^\s*vcd\s+(\d+)} $line -> count]} {
    set annotated $count
  }
}
puts "BN_ANNOTATED $annotated"

report_power -digits 4
puts BN_POWER_DONE
