# Tile and tile unit timing constraints, 400 MHz tier clock (ASAP7 units are ps)

# The flow reads the synthesis target from a line of exactly this form
set clk_period 2500

# Give a unit without a clock port (bn_route) a virtual clock, so its ports keep the same budgets
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clk_period $clock_ports
} else {
  create_clock -name clk -period $clk_period
}
set_clock_uncertainty 50 [get_clocks clk]

# Measure every port delay from the clock at a register of this block
# The register that drives or takes a port in the next block sits on the same balanced tree, so
# once the clock is propagated its insertion delay is on both sides. Measured from the clock port
# instead, every input would show the whole tree as a hold violation. Before clock tree synthesis
# the reference adds nothing.
set reference [list]
set register_clocks [all_registers -edge_triggered -clock_pins]
if {[llength $clock_ports] > 0 && [llength $register_clocks] > 0} {
  set reference [list -reference_pin [lindex $register_clocks 0]]
}

# Find this block's rows in the budget table
# The flow copies this file into its results folder, so the table is found beside the flow
# configuration when there is one. BN_BUDGETS names another table, such as the one with the port
# names of the units kept as modules in the tile netlist.
if {[info exists ::env(BN_BUDGETS)]} {
  set budget_file $::env(BN_BUDGETS)
} elseif {[info exists ::env(DESIGN_CONFIG)]} {
  set budget_file [file join [file dirname $::env(DESIGN_CONFIG)] budgets.tsv]
} else {
  set budget_file [file join [file dirname [info script]] budgets.tsv]
}
set block [expr {[info exists ::env(DESIGN_NICKNAME)] ? $::env(DESIGN_NICKNAME) : "bn_tile"}]
set budget_rows [list]
set table [open $budget_file r]
foreach line [split [read $table] "\n"] {
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  set fields [split $line "\t"]
  if {[lindex $fields 0] eq $block} {
    lappend budget_rows $fields
  }
}
close $table
if {[llength $budget_rows] == 0} {
  error "no port budgets for $block in $budget_file"
}

# Give every port except the clock its maximum and minimum delay
# Named groups (a port, or a bit range such as credit_i[27:20]) come first, then a row named *
# takes the remaining ports of its direction.
# A row marked static is a false path instead. The straps node_i, up_absent_i, down_absent_i and
# tier_id, and the unit pins fed by nothing else, may change only while por_n is asserted, and the
# tier holds every reset for at least 16 cycles after por_n is released, so no register samples
# them while they move. The unit timing that reads this file keeps the list in bn_static_ports.
proc bn_port_in_group {name group} {
  if {$group eq "*" || $name eq $group} {
    return 1
  }
  if {![regexp {^(.*)\[([0-9]+)\]$} $name -> base index]} {
    return 0
  }
  if {$base eq $group} {
    return 1
  }
  return [expr {[regexp {^(.*)\[([0-9]+):([0-9]+)\]$} $group -> group_base high low]
    && $base eq $group_base && $index >= $low && $index <= $high}]
}
set data_inputs [all_inputs]
if {[llength $clock_ports] > 0} {
  set data_inputs [delete_from_list $data_inputs $clock_ports]
}
set bn_static_ports [list]
set pending(input) $data_inputs
set pending(output) [all_outputs]
foreach pass {named rest} {
  foreach row $budget_rows {
    lassign $row unit group direction delay_max delay_min
    if {($group eq "*") != ($pass eq "rest")} {
      continue
    }
    set ports [list]
    set others [list]
    foreach port $pending($direction) {
      if {[bn_port_in_group [get_full_name $port] $group]} {
        lappend ports $port
      } else {
        lappend others $port
      }
    }
    if {[llength $ports] == 0} {
      if {$group ne "*"} {
        error "budget group $group ($direction) matches no port of $block"
      }
      continue
    }
    if {$delay_max eq "static"} {
      if {$direction eq "input"} {
        set_false_path -from $ports
        lappend bn_static_ports {*}$ports
      } else {
        set_false_path -to $ports
      }
    } elseif {$direction eq "input"} {
      set_input_delay -max $delay_max -clock clk {*}$reference $ports
      set_input_delay -min $delay_min -clock clk {*}$reference $ports
    } else {
      set_output_delay -max $delay_max -clock clk {*}$reference $ports
      set_output_delay -min $delay_min -clock clk {*}$reference $ports
    }
    set pending($direction) $others
  }
}
foreach direction {input output} {
  if {[llength $pending($direction)] > 0} {
    error "no budget for $block $direction [get_full_name [lindex $pending($direction) 0]]"
  }
}

# The bond ports keep these budgets without an exception. The far tier's read pointer
# (up_bwd_i, down_bwd_i) selects the crossing FIFO entry that the far tier captures one of its
# own cycles later, so that round trip is one period at any phase.

# Drive every data input from a small buffer
# A unit port is driven in the tile by a cell of another unit, whose size is not known here, so
# each input sees the slew of a two-finger buffer rather than an ideal edge.
set bn_driving_cell BUFx2_ASAP7_75t_R
if {[llength $data_inputs] > 0} {
  set_driving_cell -lib_cell $bn_driving_cell -pin Y $data_inputs
}

# Load every output with the tile's fanout of its net
# Each row of loads.tsv gives the load in fF that a port group drives in the tile, and a row named
# * takes the rest of the block's outputs. Rows for another block do not apply. The unit timing
# that reads this file keeps the applied loads in bn_output_loads.
if {[info exists ::env(BN_LOADS)]} {
  set load_file $::env(BN_LOADS)
} elseif {[info exists ::env(DESIGN_CONFIG)]} {
  set load_file [file join [file dirname $::env(DESIGN_CONFIG)] loads.tsv]
} else {
  set load_file [file join [file dirname [info script]] loads.tsv]
}
set load_rows [list]
set table [open $load_file r]
foreach line [split [read $table] "\n"] {
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  set fields [split $line "\t"]
  if {[lindex $fields 0] eq $block || [lindex $fields 0] eq "*"} {
    lappend load_rows $fields
  }
}
close $table
set pending_loads [all_outputs]
set bn_output_loads [dict create]
foreach pass {named block rest} {
  foreach row $load_rows {
    lassign $row unit group load
    set row_pass [expr {$group ne "*" ? "named" : ($unit ne "*" ? "block" : "rest")}]
    if {$row_pass ne $pass} {
      continue
    }
    set ports [list]
    set others [list]
    foreach port $pending_loads {
      if {[bn_port_in_group [get_full_name $port] $group]} {
        lappend ports $port
      } else {
        lappend others $port
      }
    }
    if {[llength $ports] == 0} {
      if {$group ne "*"} {
        error "load group $group matches no output of $block"
      }
      continue
    }
    set_load -pin_load $load $ports
    foreach port $ports {
      dict set bn_output_loads [get_full_name $port] $load
    }
    set pending_loads $others
  }
}
if {[llength $pending_loads] > 0} {
  error "no load for $block output [get_full_name [lindex $pending_loads 0]]"
}
