# Tile and tile unit timing constraints, 400 MHz tier clock (ASAP7 units are ps)

# The flow reads the synthesis target from a line of exactly this form
set clk_period 2500
set io_max [expr {0.30 * $clk_period}]
set io_min 20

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

# Every port except the clock, with separate minimum and maximum delays
set data_inputs [all_inputs]
if {[llength $clock_ports] > 0} {
  set data_inputs [delete_from_list $data_inputs $clock_ports]
}
set_input_delay -max $io_max -clock clk {*}$reference $data_inputs
set_input_delay -min $io_min -clock clk {*}$reference $data_inputs
set_output_delay -max $io_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $io_min -clock clk {*}$reference [all_outputs]

# The bond ports keep these budgets without an exception. The far tier's read pointer
# (up_bwd_i, down_bwd_i) selects the crossing FIFO entry that the far tier captures one of its
# own cycles later, so that round trip is one period at any phase.
