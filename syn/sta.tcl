# Slow-corner timing of the synthesized tile or tier, data pins only

set nldm $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [lsort [glob $nldm/asap7sc7p5t_*_RVT_SS_nldm_*]] {
  read_liberty $lib
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $nldm/$macro.lib
}

foreach model [expr {[info exists ::env(MODELS)] ? $::env(MODELS) : ""}] {
  read_liberty $model
}

read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# Put buffer trees into the reset nets, and time asynchronous clears by recovery and removal
source [file join [file dirname [info script]] reset_tree.tcl]
bn_reset_trees
set sta_recovery_removal_checks_enabled 1

# List the ten worst paths, then the ten worst between registers and each worst in full
# A unit without registers (bn_route) has no paths between registers.
set registers [llength [all_registers]]
puts "ten worst setup paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format summary -digits 1
set reg_to_reg [list -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if {$registers > 0} {
  puts "ten worst register to register paths"
  report_checks -path_delay max {*}$reg_to_reg -group_path_count 10 -endpoint_path_count 1 \
    -format summary -digits 1
}
report_checks -path_delay max -fields {fanout} -digits 1
if {$registers > 0} {
  report_checks -path_delay max {*}$reg_to_reg -fields {fanout} -digits 1
}

# Write the worst endpoints for sorting by unit
if {[info exists ::env(PATHS)]} {
  report_checks -path_delay max -group_path_count 2000 -endpoint_path_count 1 -format summary \
    -digits 1 > $::env(PATHS)
  if {$registers > 0} {
    report_checks -path_delay max {*}$reg_to_reg -group_path_count 2000 -endpoint_path_count 1 \
      -format summary -digits 1 >> $::env(PATHS)
  }
}

# List the worst paths through the reset nets, by setup and by recovery, and show each in full
if {[llength $bn_reset_drivers] > 0} {
  puts "worst reset paths"
  report_checks -path_delay max -through $bn_reset_drivers -format summary -digits 1
  puts ""
  report_checks -path_delay max -through $bn_reset_drivers -fields {fanout} -digits 1
}

# Compare the reset arrival at every tile model with the tile's input delay for its reset pins
if {[info exists ::env(MODELS)]} {
  set tile_rows [list]
  set table [open $budget_file r]
  foreach line [split [read $table] "\n"] {
    set fields [split $line "\t"]
    if {[lindex $fields 0] eq "bn_tile" && [lindex $fields 2] eq "input"} {
      lappend tile_rows $fields
    }
  }
  close $table
  set worst ""
  foreach pin [get_pins -quiet -hierarchical {*/por_n */rst_link_n */rst_n}] {
    if {[get_property [lindex [get_cells -of_objects $pin] 0] ref_name] ne "bn_tile"} {
      continue
    }
    set budget ""
    foreach pass {named rest} {
      foreach row $tile_rows {
        if {$budget eq "" && ([lindex $row 1] eq "*") == ($pass eq "rest")
            && [bn_port_in_group [$pin port_name] [lindex $row 1]]} {
          set budget [lindex $row 3]
        }
      }
    }
    sta::redirect_string_begin
    report_arrival -digits 1 $pin
    set text [sta::redirect_string_end]
    foreach {all early late} [regexp -all -inline {([-0-9.]+):([-0-9.]+)} $text] {
      if {$worst eq "" || $budget - $late < [lindex $worst 0]} {
        set worst [list [expr {$budget - $late}] $late $budget [get_full_name $pin]]
      }
    }
  }
  if {$worst eq ""} {
    error "no reset pin of a tile model found"
  }
  lassign $worst margin late budget name
  puts [format "reset arrival at the tiles %.1f ps at %s, against the tile's %s ps, margin %.1f ps" \
    $late $name $budget $margin]
}

# List endpoints that no check reaches
check_setup -verbose -unconstrained_endpoints -no_clock -loops

report_worst_slack -max -digits 1
report_wns -digits 1
report_tns -digits 1

# Write a timing model of the block for the level above
if {[info exists ::env(MODEL)]} {
  write_timing_model -library_name $::env(TOP)_model -cell_name $::env(TOP) $::env(MODEL)
}
puts BN_STA_DONE
