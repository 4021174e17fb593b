# Routing check and corner timing of one routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc

# Read the constraints again from the source, so a routed unit can be retimed under new port budgets
read_sdc $::env(SDC_FILE)
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Report setup and hold at both corners
set setup_wc [sta::worst_slack -corner WC -max]
set setup_bc [sta::worst_slack -corner BC -max]
set hold_wc [sta::worst_slack -corner WC -min]
set hold_bc [sta::worst_slack -corner BC -min]
set met [expr {min($setup_wc, $setup_bc, $hold_wc, $hold_bc) >= 0 ? "yes" : "no"}]

report_checks -path_delay max -corner WC -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -digits 1

puts "unrouted_nets $unrouted"
puts [format "wns_wc %.1f" [sta::worst_negative_slack -corner WC -max]]
puts [format "tns_wc %.1f" [sta::total_negative_slack -corner WC -max]]
puts [format "setup_wc %.1f" $setup_wc]
puts [format "setup_bc %.1f" $setup_bc]
puts [format "hold_wc %.1f" $hold_wc]
puts [format "hold_bc %.1f" $hold_bc]
puts "met $met"
puts BN_SIGNOFF_DONE
