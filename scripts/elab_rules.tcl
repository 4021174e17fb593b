# Port rules of the tile units

set scratch $::env(ELAB_RULES_DIR)/select.txt
set units {bn_vlink bn_alloc bn_inport bn_xbar_out bn_ni_init bn_ni_tgt bn_pwr bn_cost bn_route bn_csr}
set resets {i:*rst*_n i:*rst*_n_i i:por_n %u %u}
set clamps {a:src=*rtl/lib/bn_iso_clamp.sv*}
set bond {fwd_o bwd_o}
set links {east_fwd_o east_bwd_o west_fwd_o west_bwd_o north_fwd_o north_bwd_o south_fwd_o
  south_bwd_o up_fwd_o up_bwd_o down_fwd_o down_bwd_o}

# End a combinational cone at flops, RAMs and clock gates
set stops {-$dff,$_DFF_P_,$_DFF_N_,$_DLATCH_P_,$_DLATCH_N_,bn_ram,bn_cg}

# End a link output's cone also at the read of the vertical link's crossing FIFO (fifo_mem in
# bn_vlink_tx), the one logic allowed on a bond output. The far tier's read pointer selects the
# entry across the bond in the same cycle, and the entry was written a far cycle before the
# pointer could reach it. The read is kept whole and named in the rule, so the reset rule still
# passes through it.
set fifo_read {c:*u_tx.fifo_mem$rdmux*}

# Let a vertical link pass the bond sleep straight from its input. The input is a copy of the
# sleep flop in bn_pwr, and the check of the tile outputs below traces the bit to that flop.
set bond_passed {sleep_i}

set count(a) 0
set count(b) 0
set count(c) 0
set start [clock seconds]
fconfigure stdout -buffering line

# Run a selection and return the names it lists, without the module
proc query {args} {
  yosys tee -q -o $::scratch select -list {*}$args
  set file [open $::scratch]
  set names {}
  foreach line [split [read $file] "\n"] {
    if {$line ne ""} {
      lappend names [lindex [split $line /] end]
    }
  }
  close $file
  return $names
}

# Select the bits of a port, which splitnets names port[i]
proc bits {port} {
  return [list o:$port "o:$port\\\[*" %u]
}

# Write port bits as ranges, for example fwd_o[315,300:296]
proc ranges {names} {
  set groups [dict create]
  foreach name $names {
    if {[regexp {^(.*)\[(\d+)\]$} $name -> port index]} {
      dict lappend groups $port $index
    } else {
      dict set groups $name {}
    }
  }
  set text {}
  dict for {port indices} $groups {
    set spans {}
    foreach index [lsort -integer -decreasing $indices] {
      if {[llength $spans] && $index == [lindex $spans end 1] - 1} {
        lset spans end 1 $index
      } else {
        lappend spans [list $index $index]
      }
    }
    set spans [lmap span $spans {join [lsort -unique -integer -decreasing $span] :}]
    lappend text [expr {[llength $spans] ? "$port\[[join $spans ,]\]" : $port}]
  }
  return [join $text " "]
}

# List the source lines of the selected cells
proc sources {args} {
  yosys tee -q -o $::scratch dump {*}$args
  set file [open $::scratch]
  set lines {}
  set src {}
  foreach line [split [read $file] "\n"] {
    if {[regexp {^\s*attribute \\src "([^"]*)"} $line -> value]} {
      set src $value
    } elseif {[regexp {^\s*cell } $line]} {
      foreach place [split $src |] {
        if {[regexp {^([^:]+):(\d+)} $place -> path number]} {
          lappend lines $path:$number
        }
      }
      set src {}
    } elseif {![regexp {^\s*attribute } $line]} {
      set src {}
    }
  }
  close $file
  return [lsort -unique -dictionary $lines]
}

# Join source lines for a report, at most eight
proc brief {lines} {
  if {[llength $lines] > 8} {
    return "[join [lrange $lines 0 7] " "] and [expr {[llength $lines] - 8}] more"
  }
  return [join $lines " "]
}

proc report {rule unit instance text} {
  incr ::count($rule)
  puts "rule $rule  [string trim "$unit $instance"]  $text"
}

# Flatten one module below its wrappers, cut it down to the cones that the rules search, and
# split it into single-bit nets and cells
# The cone search walks every cell of the module once per logic level, so the cut keeps the
# tile's check short. It keeps every cell on the paths that are searched.
proc prepare {design top ports} {
  yosys design -load $design
  yosys hierarchy -top $top
  yosys setattr -mod -set keep_hierarchy 1 {bn_ram_1r1w$*} {bn_ram_1p$*} {bn_clk_gate$*}
  yosys flatten
  yosys chtype -set bn_ram {t:bn_ram_1r1w$*} {t:bn_ram_1p$*}
  yosys chtype -set bn_cg {t:bn_clk_gate$*}
  yosys delete {bn_ram_1r1w$*} {bn_ram_1p$*} {bn_clk_gate$*}
  yosys memory_map
  yosys opt_expr
  yosys opt_clean
  yosys splitnets -ports
  yosys opt_clean

  # Stop the link cones at the FIFO read by name
  set ::link_stops $::stops
  foreach cell [query $::fifo_read] {
    append ::link_stops :$cell
  }

  # Keep the cones of the resets and of the ports
  set keep [list {*}$::resets %co*:$::stops]
  foreach port $ports {
    if {![llength [query {*}[bits $port]]]} {
      error "$top has no output $port"
    }
    lappend keep {*}[bits $port] %ci*:$::link_stops %u
  }
  yosys select -set keep {*}$keep
  yosys delete t:* @keep %d
  yosys opt_clean

  yosys simplemap t:* $::fifo_read %d
  yosys opt_clean
  yosys select -assert-none {t:$*ff*} {t:$*FF*} {t:$*latch*} {t:$*LATCH*} {t:$_SR*} {t:$sr} \
    {t:$mem*} %u %u %u %u %u %u {t:$_DFF_P_} {t:$_DFF_N_} {t:$_DLATCH_P_} {t:$_DLATCH_N_} \
    %u %u %u %d
}

# Rule b: no reset input reaches an output without a flop
proc check_resets {unit instance} {
  foreach reset [query {*}$::resets] {
    set reached [dict create]
    foreach name [query i:$reset %co*:$::stops o:* %i] {
      dict lappend reached [regsub {\[\d+\]$} $name {}] $name
    }
    dict for {port names} $reached {
      set path [list i:$reset %co*:$::stops {*}[bits $port] %ci*:$::stops %i t:* %i]
      set through [brief [sources {*}$path]]
      report b $unit $instance "[ranges $names] from $reset\
        [expr {$through eq {} ? {directly} : "through $through"}]"
    }
  }
}

# Rule a: every bit of a port leaves a flop, or an isolation clamp after a flop
# Each source line of the logic in a port's cone is reported with the bits that it reaches.
proc check_drivers {unit instance ports} {
  foreach port $ports {
    set cone [list {*}[bits $port] %ci*:$::link_stops]
    yosys select -set logic {*}$cone t:* %i {*}$::clamps %d $::fifo_read %d
    set groups [dict create]
    foreach line [sources @logic] {
      set reached [query @logic "a:src=*$line.*" %i %co*:$::link_stops {*}[bits $port] %i]
      dict lappend groups [ranges $reached] $line
    }
    if {[llength [query @logic a:src %d]]} {
      set reached [query @logic a:src %d %co*:$::link_stops {*}[bits $port] %i]
      dict lappend groups [ranges $reached] "logic with no source line"
    }
    set inputs [dict create]
    foreach input [query {*}$cone i:* %i] {
      if {$unit eq "bn_vlink" && $input in $::bond_passed} {
        continue
      }
      set reached [query i:$input %co*:$::link_stops {*}[bits $port] %i]
      dict lappend inputs [ranges $reached] $input
    }
    dict for {reached names} $inputs {
      dict lappend groups $reached "input [ranges $names]"
    }
    dict for {reached lines} $groups {
      report a $unit $instance "$reached through [brief $lines]"
    }
  }
}

# Rule c: the tier's reset pins reach only the first flop of a reset synchronizer, at its D input,
# and that flop drives only the second flop, at its D input
proc check_pins {} {
  yosys design -load tier
  yosys hierarchy -top bn_tier
  yosys flatten
  yosys simplemap t:\$dff
  yosys opt_clean
  set syncs {a:src=*rtl/lib/bn_rst_sync.sv*}
  foreach pin {por_n rst_n} {
    if {![llength [query i:$pin]]} {
      error "bn_tier has no input $pin"
    }

    # Take every cell that the pin reaches other than a synchronizer flop's D input
    yosys select -set first i:$pin {%co1:+$_DFF_P_[D]} t:* %i {*}$syncs %i
    yosys select -set stray i:$pin %co1 t:* %i @first %d
    foreach line [sources @stray] {
      report c bn_tier {} "$pin reaches logic other than a synchronizer's D input at $line"
    }
    if {[llength [query @stray a:src %d]]} {
      report c bn_tier {} "$pin reaches logic with no source line"
    }
    if {![llength [query @first]]} {
      report c bn_tier {} "$pin reaches no synchronizer flop"
      continue
    }

    # Take every cell that the first flop drives other than a synchronizer flop's D input
    yosys select -set second @first %co1 w:* %i {%co1:+$_DFF_P_[D]} t:* %i {*}$syncs %i
    yosys select -set after @first %co2 t:* %i @first %d @second %d
    foreach line [sources @after] {
      report c bn_tier {} "first synchronizer flop of $pin drives logic at $line"
    }
    if {![llength [query @second]]} {
      report c bn_tier {} "$pin passes through one synchronizer flop only"
    }
  }
}

# Read the tile and the tier with their hierarchy kept
yosys read_slang -f rtl/bn_tile.f --top bn_tile --keep-hierarchy
yosys hierarchy -top bn_tile
yosys proc
yosys opt_clean
yosys design -save tile
yosys design -reset
yosys read_slang -f rtl/bn_tier.f --top bn_tier --keep-hierarchy --blackboxed-module bn_tile
yosys hierarchy -top bn_tier
yosys proc
yosys opt_clean
yosys design -save tier

# Check every instance of every unit, named bn_<unit>$<top>.<instance> by the front end
foreach design {tile tier} {
  yosys design -load $design
  yosys tee -q -o $scratch ls
  set file [open $scratch]
  set modules [regexp -all -inline -line {^\s+(bn_[a-z_]+\$\S+)$} [read $file]]
  close $file
  foreach {line module} $modules {
    regexp {^(bn_[a-z_]+)\$[^.]+\.(.*)$} $module -> unit instance
    if {$unit ni $units} {
      continue
    }
    set found($unit) 1
    yosys design -load $design
    set scope [string map {[ \\[ ] \\]} $module]
    if {![llength [query $scope/i:*rst*_n $scope/i:*rst*_n_i $scope/i:por_n %u %u]]} {
      puts "unit   $unit $instance has no reset input"
      continue
    }
    puts "unit   $unit $instance ([expr {[clock seconds] - $start}] s)"
    set ports {}
    if {$unit eq "bn_vlink"} {
      set ports $bond
    }
    prepare $design $module $ports
    check_resets $unit $instance
    check_drivers $unit $instance $ports
  }
}
foreach unit $units {
  if {![info exists found($unit)]} {
    error "no instance of $unit found"
  }
}

# Check the tile outputs through every unit
puts "unit   bn_tile ([expr {[clock seconds] - $start}] s)"
prepare tile bn_tile $links
check_resets bn_tile {}
check_drivers bn_tile {} $links

# Check the tier's reset pins
puts "unit   bn_tier pins ([expr {[clock seconds] - $start}] s)"
check_pins

puts "rule a  $count(a) violations (link and bond outputs leave a flop or a clamp after a flop)"
puts "rule b  $count(b) violations (no combinational path from a reset input to a unit output)"
puts "rule c  $count(c) violations (the tier's reset pins reach only two-flop synchronizers)"
puts "ELAB_RULES_DONE $count(a) $count(b) $count(c)"
