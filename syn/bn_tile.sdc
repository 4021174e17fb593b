# Tile timing constraints, 400 MHz tier clock (ASAP7 units are ps)

set clock_period 2500
set io_max [expr {0.30 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every port except the clock, with separate minimum and maximum delays
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The far tier's read pointer selects the crossing FIFO entry it will read once the
# pointer has settled on its side, so the path only has to settle within one cycle
# of the far clock at any phase. It is given the whole period instead of a port budget.
foreach side {up down} {
  set_max_delay $clock_period -from [get_ports "${side}_bwd_i*"] -to [get_ports "${side}_fwd_o*"]
}
