# Reset buffer trees for timing before placement

# Put a buffer tree into every reset net that still drives more than 16 loads
# Synthesis buffers the nets inside each module that it maps, but a reset net between kept modules
# or tile models (the tile's resets to its units, the tier's resets to its 16 tiles) is left as
# one wide net. Each level of the tree is a BUFx4 with at most 16 loads and 1 fF of wire per load,
# as an estimate of the tree that layout builds. A net is a reset net when it or a pin on it
# carries a reset name, or when every input of the cell that drives it is on a reset net (a
# buffer, or the AND of two resets). The tree is built in the module of each net segment, so a
# unit pin stays between the tile's part of the tree and the unit's.
set bn_tree_cell BUFx4_ASAP7_75t_R
set bn_tree_fanout 16
set bn_wire_load 1.0
set bn_reset_names {por_n rst_link_n rst_n router_rst_n}

# Tell whether a name ends in a reset name, after the last hierarchy or flattening divider
proc bn_is_reset_name {name} {
  set base [lindex [split [string map {\\ ""} $name] "./"] end]
  return [expr {$base in $::bn_reset_names}]
}

# Find the leaf driver of a net, a leaf output pin or a port of the top
proc bn_net_driver {net} {
  set drivers [sta::net_driver_pins $net]
  return [expr {[llength $drivers] == 1 ? [lindex $drivers 0] : ""}]
}

# Find the segment of a net that a leaf pin or top port sits on
proc bn_pin_net {pin} {
  if {[get_property $pin is_port]} {
    return [get_nets -quiet [get_full_name $pin]]
  }
  return [$pin net]
}

# List the child segments that a segment's net enters through hierarchical input pins
proc bn_down_links {net} {
  set links [list]
  set pins [$net pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {[$pin is_hierarchical] && ![$pin is_top_level_port] && [get_property $pin direction] eq "input"} {
      set inner [[$pin term] net]
      if {$inner ne "NULL"} {
        lappend links $pin $inner
      }
    }
  }
  $pins finish
  return $links
}

# List the outer segments that a segment's net leaves through output ports of its module
proc bn_up_links {net} {
  set links [list]
  set terms [$net term_iterator]
  while {[$terms has_next]} {
    set pin [[$terms next] pin]
    if {[get_property $pin direction] eq "output"} {
      set outer [$pin net]
      if {$outer ne "NULL"} {
        lappend links $pin $outer
      }
    }
  }
  $terms finish
  return $links
}

# Build the tree of one segment, below its children, and return its load count
# A child pin weighs as much as the loads left on the child's segment, and a pin that carries the
# net up out of the module stays on the segment with the weight of the segment above.
proc bn_segment_tree {net} {
  global bn_tree_fanout bn_tree_cell bn_wire_load bn_tree_count bn_tree_seen
  set key [get_full_name $net]
  if {[dict exists $bn_tree_seen $key]} {
    return 0
  }
  dict set bn_tree_seen $key 1
  set movable [list]
  set fixed 0
  foreach {pin inner} [bn_down_links $net] {
    lappend movable $pin [bn_segment_tree $inner]
  }
  foreach {pin outer} [bn_up_links $net] {
    incr fixed [bn_segment_tree $outer]
  }
  set pins [$net pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {[$pin is_top_level_port]} {
      if {[get_property $pin direction] eq "output"} {
        incr fixed
      }
    } elseif {![$pin is_hierarchical] && [$pin is_load]} {
      lappend movable $pin 1
    }
  }
  $pins finish

  # Put the loads under buffers in groups of at most bn_tree_fanout, level by level
  set parent [$net instance]
  set cell [get_lib_cells $bn_tree_cell]
  set total $fixed
  foreach {pin weight} $movable {
    incr total $weight
  }
  while {$total > $bn_tree_fanout && [llength $movable] > 2} {
    set level [list]
    set group [list]
    set weight 0
    foreach {pin load} [concat $movable [list "" $bn_tree_fanout]] {
      if {[llength $group] && ($pin eq "" || $weight + $load > $bn_tree_fanout)} {
        incr bn_tree_count
        set buffer [sta::make_instance_cmd bn_rst_tree_$bn_tree_count $cell $parent]
        set branch [sta::make_net_cmd bn_rst_tree_net_$bn_tree_count $parent]
        sta::connect_pin_cmd $buffer [[$buffer cell] find_port Y] $branch
        foreach member $group {
          set port [$member port]
          set owner [$member instance]
          sta::disconnect_pin_cmd $member
          sta::connect_pin_cmd $owner $port $branch
        }
        set_load [expr {$bn_wire_load * [llength $group]}] $branch
        sta::connect_pin_cmd $buffer [[$buffer cell] find_port A] $net
        lappend level [$buffer find_pin A] 1
        set group [list]
        set weight 0
      }
      lappend group $pin
      incr weight $load
    }
    set movable $level
    set total [expr {$fixed + [llength $movable] / 2}]
  }
  if {$total > 0} {
    set_load [expr {$bn_wire_load * $total}] $net
  }
  return $total
}

# Find the reset nets and build their trees
proc bn_reset_trees {} {
  global bn_tree_count bn_tree_seen bn_reset_names
  set bn_tree_count 0
  set bn_tree_seen [dict create]

  # Take the drivers of nets and pins with reset names
  set drivers [dict create]
  set patterns [list]
  foreach name $bn_reset_names {
    lappend patterns *$name
  }
  foreach net [get_nets -hierarchical -quiet $patterns] {
    if {[bn_is_reset_name [get_full_name $net]]} {
      set driver [bn_net_driver $net]
      if {$driver ne ""} {
        dict set drivers [get_full_name $driver] $driver
      }
    }
  }
  set top [sta::top_instance]
  set reset_pins [list]
  foreach port [get_ports -quiet $bn_reset_names] {
    lappend reset_pins [$top find_pin [get_full_name $port]]
  }
  foreach pin [concat $reset_pins [get_pins -hierarchical -quiet $patterns]] {
    if {[bn_is_reset_name [get_full_name $pin]]} {
      set net [bn_pin_net $pin]
      set driver [expr {$net eq "" || $net eq "NULL" ? "" : [bn_net_driver $net]}]
      if {$driver ne ""} {
        dict set drivers [get_full_name $driver] $driver
      }
    }
  }

  # Follow the nets through cells whose every input is on a reset net
  set queue [dict values $drivers]
  while {[llength $queue]} {
    set next [list]
    foreach driver $queue {
      set net [bn_pin_net $driver]
      if {$net eq "" || $net eq "NULL"} {
        continue
      }
      foreach load [sta::net_load_pins $net] {
        if {[get_property $load is_port]} {
          continue
        }
        set instance [$load instance]
        set outputs [list]
        set all_reset 1
        set pins [$instance pin_iterator]
        while {[$pins has_next]} {
          set pin [$pins next]
          if {[get_property $pin direction] eq "output"} {
            lappend outputs $pin
          } elseif {[$pin is_load]} {
            set source [$pin net]
            set source_driver [expr {$source eq "NULL" ? "" : [bn_net_driver $source]}]
            if {$source_driver eq "" || ![dict exists $drivers [get_full_name $source_driver]]} {
              set all_reset 0
            }
          }
        }
        $pins finish
        if {!$all_reset} {
          continue
        }
        foreach output $outputs {
          if {![dict exists $drivers [get_full_name $output]]} {
            dict set drivers [get_full_name $output] $output
            lappend next $output
          }
        }
      }
    }
    set queue $next
  }

  # Build a tree on every reset net
  set nets 0
  set ::bn_reset_drivers [dict values $drivers]
  dict for {name driver} $drivers {
    set net [bn_pin_net $driver]
    if {$net ne "" && $net ne "NULL"} {
      bn_segment_tree $net
      incr nets
    }
  }
  puts "reset trees on $nets nets, $bn_tree_count buffers of $::bn_tree_cell"
  flush stdout
}
