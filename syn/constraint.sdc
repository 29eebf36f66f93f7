# CLOCK
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
# The ADC, RFIC, demodulator and APB sides are registered outside the block,
# so a fifth of the period is left for the outside flop and wire.
set io_max [expr {$clk_period * 0.2}]
set io_min 20

set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# EXCEPTIONS
# The asynchronous reset (rst_n of the top, rst_n_in of the synchronizer laid
# out alone) enters through the reset synchronizer, whose output recovery and
# removal are timed from its own flop. Every other unit laid out alone takes
# the synchronized reset on its rst_n port, so there the port keeps its
# budgets and recovery and removal are timed from it.
if { $::env(DESIGN_NAME) == "gdf_top" } {
  set_false_path -from [get_ports rst_n]
} elseif { $::env(DESIGN_NAME) == "gdf_reset_sync" } {
  set_false_path -from [get_ports rst_n_in]
}
