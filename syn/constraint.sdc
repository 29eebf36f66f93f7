# CLOCK
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
# The ADC, RFIC, demodulator and APB sides are registered outside the block,
# so a fifth of the period is left for the outside flop and wire.
set io_max [expr {$clk_period * 0.2}]
set io_min 20

# Port delays start at the clock of one flop of this design, not at the ideal
# edge. A neighbouring unit launches on the same clock tree, so its data
# leaves after an insertion delay like that of our own flops, and the
# reference pin tracks it at each corner once the clock is propagated. OpenSTA
# keeps one reference pin for both delays of a port, so the maximum delays
# move with it. An output holds its data 20 ps past that clock, exactly what
# an input of the neighbour assumes, so the hold budgets of a sending and a
# receiving unit add up at the boundary. With an ideal clock the reference
# adds nothing.
set io_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
if { $io_reference == "" } {
  error "no register clock pin to take the port delays from"
}

set io_inputs [all_inputs -no_clocks]
set io_outputs [all_outputs]
set_input_delay -max $io_max -clock clk -reference_pin $io_reference $io_inputs
set_input_delay -min $io_min -clock clk -reference_pin $io_reference $io_inputs
set_output_delay -max $io_max -clock clk -reference_pin $io_reference $io_outputs
set_output_delay -min [expr {-$io_min}] -clock clk -reference_pin $io_reference $io_outputs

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
