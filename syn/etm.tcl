# Timing model of one module of the yosys netlist, for the hierarchical report.
set module $::env(GDF_ETM_MODULE)
set out_dir $::env(GDF_ETM_DIR)
set report $out_dir/$module.rpt

foreach lib_file $::env(LIB_FILES) {
  read_liberty $lib_file
}
read_verilog $::env(GDF_NETLIST)
link_design $module
if { [info exists ::env(NUM_CORES)] } {
  sta::set_thread_count $::env(NUM_CORES)
}

# CONSTRAINTS
# Ports take no budget, so the model arcs hold the module's own delays. The
# slews that the module inputs see in the top are applied when a file of them
# is given, because the model's setup values do not depend on the input slew.
create_clock -name clk -period 3125 [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set slew_file $out_dir/$module.slew.tcl
if { [file exists $slew_file] } {
  source $slew_file
}
set sta_recovery_removal_checks_enabled 0

# INTERNAL PATHS
# Paths from a register to a register inside the module are not in the model,
# so they are reported here.
set channel [open $report w]
puts $channel "module $module, cells [sta::network_leaf_instance_count]"
close $channel
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -endpoint_path_count 1 -fields {fanout} -digits 1 >> $report
set paths [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1 -endpoint_path_count 1]
if { [llength $paths] == 0 } {
  puts "gdf_etm $module: no register to register path"
} else {
  puts [format "gdf_etm %s: register to register slack %.1f ps, %s -> %s" $module \
    [get_property [lindex $paths 0] slack] [get_full_name [get_property [lindex $paths 0] startpoint]] \
    [get_full_name [get_property [lindex $paths 0] endpoint]]]
}

write_timing_model -library_name gdf_etm_$module -cell_name $module $out_dir/$module.lib
puts "gdf_etm $module: model written"
