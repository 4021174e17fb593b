# Arrival and required times at the unit pins of the tile or tier

set nldm $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner $::env(CORNER)
foreach {group version} {AO 211120 INVBUF 220122 OA 211120 SIMPLE 211120 SEQ 220123} {
  read_liberty [glob $nldm/asap7sc7p5t_${group}_RVT_${corner}_nldm_${version}.lib*]
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $nldm/$macro.lib
}

foreach model [expr {[info exists ::env(MODELS)] ? $::env(MODELS) : ""}] {
  read_liberty $model
}

set top $::env(TOP)
read_verilog $::env(NETLIST)
link_design $top
read_sdc $::env(SDC)

# Find the unit instances kept in the hierarchy
set units [list]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    set ref [get_property $cell ref_name]
    if {[regexp {^(bn_[a-z_]+)\$} $ref -> module]} {
      lappend units [list [get_full_name $cell] $module $ref]
    }
  }
}
puts "units [llength $units]"

# Read the latest arrival of a pin over both edges, empty when none
proc pin_arrival {pin} {
  sta::redirect_string_begin
  report_arrival -digits 1 $pin
  set text [sta::redirect_string_end]
  set values [list]
  foreach {all early late} [regexp -all -inline {([-0-9.]+):([-0-9.]+)} $text] {
    lappend values $late
  }
  if {[llength $values] == 0} {
    return ""
  }
  return [tcl::mathfunc::max {*}$values]
}

# Read the worst setup slack of a pin, empty when no check reaches it
proc pin_slack {pin} {
  set slack [get_property $pin slack_max]
  if {$slack eq "" || abs($slack) > 1e20} {
    return ""
  }
  return $slack
}

# Name a pin, or call it tile when it belongs to a tile timing model
proc pin_label {pin} {
  if {![get_property $pin is_port]
      && [get_property [lindex [get_cells -of_objects $pin] 0] ref_name] eq "bn_tile"} {
    return tile
  }
  return [get_full_name $pin]
}

# Find the fast-corner clock-to-output time of a register from the earliest arrival at its outputs
proc register_clock_to_output {clock_pin} {
  global clock_to_output
  set cell [lindex [get_cells -of_objects $clock_pin] 0]
  set name [get_full_name $cell]
  if {![info exists clock_to_output($name)]} {
    set values [list]
    if {[get_property $cell ref_name] ne "bn_tile"} {
      foreach pin [get_pins -of_objects $cell] {
        if {[get_property $pin direction] ne "output"} {
          continue
        }
        sta::redirect_string_begin
        report_arrival -digits 1 $pin
        set text [sta::redirect_string_end]
        foreach {all early late} [regexp -all -inline {([-0-9.]+):([-0-9.]+)} $text] {
          lappend values $early
        }
      }
    }
    set clock_to_output($name) [expr {[llength $values] ? [tcl::mathfunc::min {*}$values] : ""}]
  }
  return $clock_to_output($name)
}

# Find the fastest register that can drive a group of pins, or whether a port or a tile timing model
# (slow-corner delays only) drives it
proc group_clock_to_output {pins} {
  set fastest ""
  set sources [list]
  foreach start [get_fanin -to $pins -flat -startpoints_only] {
    if {[get_property $start is_port]} {
      lappend sources port
      continue
    }
    set value [register_clock_to_output $start]
    if {$value eq ""} {
      lappend sources tile
    } elseif {$fastest eq "" || $value < $fastest} {
      set fastest $value
    }
  }
  if {$fastest ne ""} {
    return [list $fastest register]
  }
  return [list - [expr {[llength $sources] ? [lindex $sources 0] : "none"}]]
}

# Find the static straps of this top, which the SDC leaves out of timing
set static_ports [expr {[info exists ::bn_static_ports] ? $::bn_static_ports : [list]}]
set static_names [dict create]
foreach port $static_ports {
  dict set static_names [get_full_name $port] 1
}

# Tell whether every start point in the fan-in of a pin is a static strap
proc pin_is_static {pin} {
  global static_names
  if {[dict size $static_names] == 0} {
    return 0
  }
  set starts [get_fanin -to $pin -flat -startpoints_only]
  if {[llength $starts] == 0} {
    return 0
  }
  foreach start $starts {
    if {![get_property $start is_port] || ![dict exists $static_names [get_full_name $start]]} {
      return 0
    }
  }
  return 1
}

# Tell whether every start point in the fan-in of a pin is a tie cell
proc pin_is_constant {pin} {
  set starts [get_fanin -to $pin -flat -startpoints_only]
  if {[llength $starts] == 0} {
    return 0
  }
  foreach start $starts {
    if {[get_property $start is_port]} {
      return 0
    }
    if {![string match "TIE*" [get_property [get_cells -of_objects $start] ref_name]]} {
      return 0
    }
  }
  return 1
}

# List the unit instances that hold a leaf pin, outermost first, since a unit can hold another
proc pin_owners {name} {
  global instance_names
  set owners [list]
  set slash -1
  while {[set slash [string first / $name [expr {$slash + 1}]]] >= 0} {
    set prefix [string range $name 0 [expr {$slash - 1}]]
    if {[dict exists $instance_names $prefix]} {
      lappend owners $prefix
    }
  }
  return $owners
}

# Tell whether only registers of the unit drive a pin, straps aside
proc pin_is_launched {pin path} {
  global register_cells static_names
  set starts [get_fanin -to $pin -flat -startpoints_only]
  if {[llength $starts] == 0} {
    return 0
  }
  set registers 0
  foreach start $starts {
    if {[get_property $start is_port]} {
      if {[dict exists $static_names [get_full_name $start]]} {
        continue
      }
      return 0
    }
    set cell [get_full_name [lindex [get_cells -of_objects $start] 0]]
    if {![dict exists $register_cells $cell]
        || ![string equal -length [string length $path/] $path/ $cell]} {
      return 0
    }
    incr registers
  }
  return [expr {$registers > 0}]
}

# Find the unit instances
set kind $::env(KIND)
set period $clk_period
set uncertainty 50.0
set wire 100.0
set top_budget 750.0
# Outputs that settle before this time are sorted by what launches them (budgets.py REGISTER_SETTLE)
set launch_check 500.0
set instance_names [dict create]
foreach unit $units {
  lassign $unit path module ref
  dict set instance_names $path $module
}

# List the loads of a net outside a unit, looking through the buffers and inverters between the
# units, which synthesis adds for the fanout of the net and layout builds again
proc net_loads {net path} {
  set loads [list]
  foreach load [sta::net_load_pins $net] {
    set load_name [get_full_name $load]
    if {[string equal -length [string length $path/] $path/ $load_name]} {
      continue
    }
    set cell [expr {[get_property $load is_port] ? "NULL" : [[$load instance] liberty_cell]}]
    if {$cell ne "NULL" && ([$cell is_buffer] || [$cell is_inverter])
        && [llength [pin_owners $load_name]] == 0} {
      set pins [[$load instance] pin_iterator]
      while {[$pins has_next]} {
        set pin [$pins next]
        if {[get_property $pin direction] eq "output" && [$pin net] ne "NULL"} {
          lappend loads {*}[net_loads [$pin net] $path]
        }
      }
      $pins finish
    } else {
      lappend loads $load
    }
  }
  return $loads
}

# Measure the load that every unit output drives outside its unit, before the reset trees move any
# load: the count of leaf loads and the sum of their pin capacitances in fF
# A load on an output port of the top counts with the port's own load from the SDC.
set output_loads [dict create]
if {$::env(KIND) eq "max"} {
  foreach unit $units {
    set path [lindex $unit 0]
    foreach pin [get_pins $path/*] {
      if {[get_property $pin direction] ne "output"} {
        continue
      }
      set count 0
      set capacitance 0.0
      set net [get_nets -quiet -of_objects $pin]
      if {$net ne ""} {
        foreach load [net_loads $net $path] {
          incr count
          if {[get_property $load is_port]} {
            set capacitance [expr {$capacitance + [dict get $bn_output_loads [get_full_name $load]]}]
          } elseif {[$load liberty_port] ne "NULL"} {
            set capacitance [expr {$capacitance + [get_property [$load liberty_port] capacitance]}]
          }
        }
      }
      dict set output_loads [get_full_name $pin] [list $count $capacitance]
    }
  }
  puts "unit output loads [dict size $output_loads]"
  flush stdout
}

# Put buffer trees into the reset nets
source [file join [file dirname [info script]] reset_tree.tcl]
bn_reset_trees

# Charge the wire allowance on every net arc that joins a unit to another unit or to the logic
# around the units
# A port of the top keeps the top's own budget, so no wire is charged next to one. A unit held
# inside another is laid out with it, so entering or leaving it costs nothing. The clock
# uncertainty is not charged here. The SDC takes it once at the end of every path, and each unit
# output below is given it back (see the settle time of an output).
# The charges go in as net delays for the setup timing only, so every arrival and required time
# below already holds the allowances of the whole path.
set charges [dict create]
if {$kind eq "max"} {
  foreach unit $units {
    foreach pin [get_pins [lindex $unit 0]/*] {
      set net [get_nets -quiet -of_objects $pin]
      if {$net eq ""} {
        continue
      }
      foreach driver [sta::net_driver_pins $net] {
        set driver_name [get_full_name $driver]
        set driver_owners [expr {[get_property $driver is_port] ? [list] : [pin_owners $driver_name]}]
        foreach load [sta::net_load_pins $net] {
          set load_name [get_full_name $load]
          set key "$driver_name $load_name"
          if {[dict exists $charges $key]} {
            continue
          }
          set load_owners [expr {[get_property $load is_port] ? [list] : [pin_owners $load_name]}]
          set common 0
          while {$common < [llength $driver_owners] && $common < [llength $load_owners]
                 && [lindex $driver_owners $common] eq [lindex $load_owners $common]} {
            incr common
          }
          set charge 0.0
          set wired 0
          if {$common == 0 && ([llength $driver_owners] || [llength $load_owners])
              && ![get_property $driver is_port] && ![get_property $load is_port]} {
            set charge [expr {$charge + $wire}]
            set wired 1
          }
          dict set charges $key [list $charge $wired]
          if {$charge > 0} {
            sta::set_assigned_delay -net -from $driver -to $load -max $charge
          }
        }
      }
    }
  }
  puts "charged net arcs [dict size $charges]"
  flush stdout
}

# Find the maximum delay that bn_tile.sdc gave a port of the top, from its rows in its order
proc port_budget {port} {
  set name [get_full_name $port]
  set direction [get_property $port direction]
  foreach pass {named rest} {
    foreach row $::budget_rows {
      lassign $row unit group row_direction delay_max
      if {$row_direction ne $direction || ($group eq "*") != ($pass eq "rest")
          || ![bn_port_in_group $name $group]} {
        continue
      }
      if {![string is double -strict $delay_max]} {
        break
      }
      return $delay_max
    }
  }
  error "no port budget for $name"
}

# Trace the logic between the units back from a pin that it drives
# Return the unit pins that start paths through the logic, each with the worst delay of the logic
# cells on its way (the later edge of every cell). Registers and ports end a trace, because a path
# from them is not a crossing between units.
proc logic_sources {driver} {
  global logic_sources register_cells
  set name [get_full_name $driver]
  if {[dict exists $logic_sources $name]} {
    return [dict get $logic_sources $name]
  }
  dict set logic_sources $name [dict create]
  set sources [dict create]
  set cell [get_full_name [lindex [get_cells -of_objects $driver] 0]]
  if {![dict exists $register_cells $cell]} {
    foreach edge [get_timing_edges -to $driver] {
      set delay [tcl::mathfunc::max [get_property $edge delay_max_rise] [get_property $edge delay_max_fall]]
      set net [get_nets -quiet -of_objects [get_property $edge from_pin]]
      if {$net eq ""} {
        continue
      }
      foreach source [sta::net_driver_pins $net] {
        if {[get_property $source is_port]} {
          continue
        }
        set upstream [dict create]
        if {[llength [pin_owners [get_full_name $source]]]} {
          dict set upstream [get_full_name $source] 0.0
        } elseif {[pin_label $source] ne "tile"} {
          set upstream [logic_sources $source]
        }
        dict for {start value} $upstream {
          set value [expr {$value + $delay}]
          if {![dict exists $sources $start] || $value > [dict get $sources $start]} {
            dict set sources $start $value
          }
        }
      }
    }
  }
  dict set logic_sources $name $sources
  return $sources
}

# Place a pin on its worst path: share the slack that the charged timing leaves in proportion to
# the charged delay before and after the pin
proc share {arrival slack} {
  global period
  return [expr {$arrival + $slack * max(0.0, min(1.0, $arrival / ($period - $slack)))}]
}

# Write one line per unit pin bit: instance, module, pin, direction, arrival and required time at
# the limiting load with the charges, whether a port drives it, its driver, the limiting load, the
# time that the budget takes from it (input delay of an input, settle time of an output) and, for
# an early output, whether only the unit's registers launch it
# The sending unit's own check subtracts the clock uncertainty from its output budget, while the
# path pays it only once, at its capturing flop. An output facing another unit therefore settles
# the uncertainty later than its place on the path, and its arrival and required time are moved
# by the same amount. A tile model's output takes the tile's uncertainty off the same way. An
# output wired to a port of the top takes the port's settle time, which already holds it.
# For an output, the arrival and required time are those at the load less the wire allowance.
set register_cells [dict create]
foreach cell [all_registers -cells] {
  dict set register_cells [get_full_name $cell] 1
}
set logic_sources [dict create]
set crossings [list]
set out [open $::env(OUT) w]
puts $out "top $top"
set done 0
foreach unit $units {
  lassign $unit path module ref
  puts $out "unit $path $ref"
  set ports [dict create]
  foreach pin [get_pins $path/*] {
    set name [string range [get_full_name $pin] [string length $path/] end]
    if {$name eq "clk"} {
      continue
    }
    dict lappend ports [regsub {\[[0-9]+\]$} $name ""] $pin
    if {$kind eq "min"} {
      continue
    }
    incr done
    if {$done % 2000 == 0} {
      puts "unit pins $done"
      flush stdout
    }
    set direction [get_property $pin direction]
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      puts $out "pin $path $module $name $direction - - unconnected - - - -"
      continue
    }
    set drivers [sta::net_driver_pins $net]
    set driver_arrival ""
    foreach driver $drivers {
      set value [pin_arrival $driver]
      if {$value ne "" && ($driver_arrival eq "" || $value > $driver_arrival)} {
        set driver_arrival $value
      }
    }

    # Take the arrival at the loads where a port drives the net, which reports none of its own
    set port_driven [expr {[llength $drivers] > 0 && [get_property [lindex $drivers 0] is_port]}]
    if {$driver_arrival eq "" && $port_driven} {
      foreach load [sta::net_load_pins $net] {
        set value [pin_arrival $load]
        if {$value ne "" && ($driver_arrival eq "" || $value > $driver_arrival)} {
          set driver_arrival $value
        }
      }
    }

    # Find the limiting load on the far side of the pin and the time it gives the pin
    set arrival ""
    set required ""
    set time ""
    set far "-"
    set driver_name [expr {[llength $drivers] ? [get_full_name [lindex $drivers 0]] : ""}]
    foreach load [sta::net_load_pins $net] {
      set load_name [get_full_name $load]
      set inside [string equal -length [string length $path/] $path/ $load_name]
      if {($direction eq "input") != $inside} {
        continue
      }
      set slack [pin_slack $load]
      if {$slack eq "" || $driver_arrival eq ""} {
        continue
      }
      lassign [expr {[dict exists $charges "$driver_name $load_name"]
        ? [dict get $charges "$driver_name $load_name"] : [list 0.0 0]}] charge wired
      set load_arrival [expr {$driver_arrival + $charge}]
      set label [pin_label $load]
      if {$direction eq "input"} {
        set value [share $load_arrival $slack]
        if {$port_driven} {
          set value [port_budget [lindex $drivers 0]]
        } elseif {[pin_label [lindex $drivers 0]] eq "tile"} {
          set value [expr {$period - $top_budget - $uncertainty + $wire}]
        }
        set better [expr {$required eq "" || $load_arrival + $slack < $required}]
      } else {
        set value [expr {[share $load_arrival $slack] - $wire * $wired + $uncertainty}]
        if {[get_property $load is_port]} {
          set value [expr {$period - [port_budget $load]}]
        } elseif {$label eq "tile"} {
          set value [expr {$top_budget - $wire + $uncertainty}]
        }
        set better [expr {$time eq "" || $value < $time}]
      }
      if {$better} {
        set back [expr {$direction eq "output" ? $wire * $wired - $uncertainty : 0.0}]
        set arrival [expr {$load_arrival - $back}]
        set required [expr {$load_arrival + $slack - $back}]
        set time $value
        set far $label
      }
    }
    set near [expr {[llength $drivers] == 0 ? "-" : [pin_label [lindex $drivers 0]]}]

    # List the unit pins behind the logic that drives an input, with the logic delay from each
    if {$direction eq "input" && [llength $drivers] > 0 && !$port_driven && $near ne "tile"
        && [llength [pin_owners $near]] == 0} {
      dict for {start delay} [logic_sources [lindex $drivers 0]] {
        lappend crossings [format "via %s %s/%s %.1f" $start $path $name $delay]
      }
    }
    set source [expr {[llength $drivers] == 0 ? "undriven" : "timed"}]
    if {$port_driven} {
      set source "port"
    }
    if {$driver_arrival eq "" && [pin_is_static $pin]} {
      set source "static"
    } elseif {$driver_arrival eq "" && $direction eq "input" && [pin_is_constant $pin]} {
      set source "constant"
    }
    set launch "-"
    if {$direction eq "output" && $time ne "" && $time < $launch_check} {
      set launch [expr {[pin_is_launched $pin $path] ? "register" : "logic"}]
    }
    if {$direction eq "output"} {
      lassign [dict get $output_loads [get_full_name $pin]] count capacitance
      puts $out [format "load %s %s %s %d %.2f" $path $module $name $count $capacitance]
    }
    puts $out [format "pin %s %s %s %s %s %s %s %s %s %s %s" $path $module $name $direction \
      [expr {$arrival eq "" ? "-" : [format %.1f $arrival]}] \
      [expr {$required eq "" ? "-" : [format %.1f $required]}] $source $near $far \
      [expr {$time eq "" ? "-" : [format %.1f $time]}] $launch]
  }
  if {$kind eq "min"} {
    dict for {port pins} $ports {
      lassign [group_clock_to_output $pins] value source
      puts $out "hold $path $module $port $value $source"
    }
  }
}
foreach line $crossings {
  puts $out $line
}

# List the unit outputs behind every output port of the top, wired straight or through logic
# A port's net carries the port's name in these netlists.
set exits 0
set unwired 0
if {$kind eq "max"} {
  foreach port [all_outputs] {
    set net [get_nets -quiet [get_full_name $port]]
    if {$net eq ""} {
      incr unwired
      continue
    }
    foreach driver [sta::net_driver_pins $net] {
      if {[get_property $driver is_port]} {
        continue
      }
      set name [get_full_name $driver]
      if {[llength [pin_owners $name]]} {
        puts $out [format "exit %s %s straight 0.0" $name [get_full_name $port]]
        incr exits
      } elseif {[pin_label $driver] ne "tile"} {
        dict for {start delay} [logic_sources $driver] {
          puts $out [format "exit %s %s through %.1f" $start [get_full_name $port] $delay]
          incr exits
        }
      }
    }
  }
}
close $out
puts "crossings through logic [llength $crossings], unit outputs to ports $exits, output ports without a net $unwired"
puts BN_BUDGETS_DONE
