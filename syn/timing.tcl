source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/gdf_timing.rpt
set corner WC

# Reset recovery is left to the placed design because the synthesized reset
# nets are still unbuffered, with the full flop count on one driver.
set sta_recovery_removal_checks_enabled 0

proc gdf_summary { title } {
  global report corner
  set worst [sta::time_sta_ui [sta::worst_slack_cmd max]]
  puts "gdf_timing $title: worst setup slack [format %.1f $worst] ps"
  gdf_report_line "== $title"
  report_worst_slack -max -digits 1 >> $report
  report_tns -digits 1 >> $report
  report_checks -path_delay max -corner $corner -group_path_count 10 \
    -endpoint_path_count 1 -fields {fanout} -digits 1 >> $report

  gdf_report_line "== $title, register to register"
  report_checks -path_delay max -corner $corner -group_path_count 10 \
    -endpoint_path_count 1 -fields {fanout} -digits 1 \
    -from [all_registers -clock_pins] -to [all_registers -data_pins] >> $report
}

proc gdf_report_line { text } {
  global report
  set channel [open $report a]
  puts $channel $text
  close $channel
}

file delete -force $report
set cells [llength [get_cells -hierarchical *]]
gdf_report_line "cells $cells"
puts "gdf_timing cells: $cells"

gdf_summary "synthesized netlist, slow corner"

