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

# Leave out the reset nets, which are not buffered until placement
set_false_path -from [get_ports -quiet {por_n rst_link_n rst_n}]

# Find the unit instances kept in the hierarchy
set units [list]
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    set ref [get_property $cell ref_name]
    if {[regexp {^(bn_[a-z_]+)\$} $ref -> module]} {
      lappend units [list [get_full_name $cell] $module]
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

# Write one line per unit pin bit: instance, module, pin, direction, arrival, required, whether
# a tile port drives it, its driver and the load that sets the required time
# The arrival is the driver's, since synthesis has no wire delay. The required time takes only
# the loads on the far side of the pin: inside the unit for an input, outside it for an output.
set kind $::env(KIND)
set out [open $::env(OUT) w]
puts $out "top $top"
foreach unit $units {
  lassign $unit path module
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
    set direction [get_property $pin direction]
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      puts $out "pin $path $module $name $direction - - unconnected"
      continue
    }
    set drivers [sta::net_driver_pins $net]
    set arrival ""
    foreach driver $drivers {
      set value [pin_arrival $driver]
      if {$value ne "" && ($arrival eq "" || $value > $arrival)} {
        set arrival $value
      }
    }
    set required ""
    set far "-"
    foreach load [sta::net_load_pins $net] {
      set inside [string equal -length [string length $path/] $path/ [get_full_name $load]]
      if {($direction eq "input") != $inside} {
        continue
      }
      set slack [pin_slack $load]
      if {$slack ne "" && $arrival ne ""} {
        set value [expr {$arrival + $slack}]
        if {$required eq "" || $value < $required} {
          set required $value
          set far [pin_label $load]
        }
      }
    }
    set near [expr {[llength $drivers] == 0 ? "-" : [pin_label [lindex $drivers 0]]}]
    set source [expr {[llength $drivers] == 0 ? "undriven" : "timed"}]
    if {[llength $drivers] > 0 && [get_property [lindex $drivers 0] is_port]} {
      set source "port"
    }
    puts $out [format "pin %s %s %s %s %s %s %s %s %s" $path $module $name $direction \
      [expr {$arrival eq "" ? "-" : [format %.1f $arrival]}] \
      [expr {$required eq "" ? "-" : [format %.1f $required]}] $source $near $far]
  }
  if {$kind eq "min"} {
    dict for {port pins} $ports {
      lassign [group_clock_to_output $pins] value source
      puts $out "hold $path $module $port $value $source"
    }
  }
}
close $out
puts BN_BUDGETS_DONE
