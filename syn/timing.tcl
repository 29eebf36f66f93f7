source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/gdf_timing.rpt
set corner WC

# Reset recovery is left to the placed design because the synthesized reset
# nets are still unbuffered, with the full flop count on one driver.
set sta_recovery_removal_checks_enabled 0

proc gdf_report_line { text } {
  global report
  set channel [open $report a]
  puts $channel $text
  close $channel
}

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

# Levels are the cell outputs on the path.
proc gdf_levels { path_end } {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output" } {
      incr levels
    }
  }
  return $levels
}

# One line per path group, then the worst path in full. A group without a
# path is written as such and never as a slack.
proc gdf_group { label from_list to_list { through_list {} } } {
  global report corner
  set args [list -path_delay max -corner $corner -group_path_count 1 -endpoint_path_count 1]
  if { [llength $from_list] > 0 } {
    lappend args -from $from_list
  }
  if { [llength $through_list] > 0 } {
    lappend args -through $through_list
  }
  if { [llength $to_list] > 0 } {
    lappend args -to $to_list
  }
  set paths [find_timing_paths {*}$args]
  if { [llength $paths] == 0 } {
    set line "path $label: no path"
  } else {
    set path_end [lindex $paths 0]
    set slack [get_property $path_end slack]
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set line [format "path %s: slack %.1f ps, %d levels, %s -> %s" $label $slack \
      [gdf_levels $path_end] $start $end]
  }
  puts "gdf_timing $line"
  gdf_report_line $line
  if { [llength $paths] > 0 } {
    report_checks {*}$args -fields {fanout} -digits 1 >> $report
  }
}

file delete -force $report
set cells [llength [get_cells -hierarchical *]]
gdf_report_line "cells $cells"
puts "gdf_timing cells: $cells"

gdf_summary "synthesized netlist, slow corner"

# UNITS
# Registers and register data pins grouped by the top-level instance that
# holds them. Ports form their own group.
set unit_regs [dict create]
set unit_data [dict create]

# A unit kept as a module is linked with "/" in its name, a unit flattened
# into the top keeps its instance name before a ".".
proc gdf_unit_of { cell_name } {
  set unit [lindex [split $cell_name "/."] 0]
  if { $unit == $cell_name || ![string match u_* $unit] } {
    return top
  }
  return $unit
}

foreach cell [all_registers -cells] {
  dict lappend unit_regs [gdf_unit_of [get_full_name $cell]] $cell
}
foreach pin [all_registers -data_pins] {
  set pin_name [get_full_name $pin]
  set cell_name [string range $pin_name 0 [expr { [string last "/" $pin_name] - 1 }]]
  dict lappend unit_data [gdf_unit_of $cell_name] $pin
}

gdf_report_line "== worst setup path ending in each unit"
foreach unit [lsort [dict keys $unit_data]] {
  gdf_group "to $unit" {} [dict get $unit_data $unit]
}
gdf_group "to output ports" {} [all_outputs]

# CROSSING PATHS
proc gdf_unit_pins { unit kind } {
  global unit_regs unit_data
  if { $kind == "regs" } {
    if { [dict exists $unit_regs $unit] } {
      return [dict get $unit_regs $unit]
    }
  } elseif { [dict exists $unit_data $unit] } {
    return [dict get $unit_data $unit]
  }
  return {}
}

proc gdf_cross { from_unit to_unit } {
  set from_list [gdf_unit_pins $from_unit regs]
  set to_list [gdf_unit_pins $to_unit data]
  if { [llength $from_list] == 0 || [llength $to_list] == 0 } {
    set line "path $from_unit -> $to_unit: unit not in this design"
    puts "gdf_timing $line"
    gdf_report_line $line
    return
  }
  gdf_group "$from_unit -> $to_unit" $from_list $to_list
}

if { $::env(DESIGN_NAME) == "gdf_top" } {
  gdf_report_line "== paths that cross units"
  foreach pair {
    {u_fsm u_gcl} {u_pwr u_evt} {u_evt u_fsm} {u_ofd u_fsm} {u_dss u_fsm}
    {u_fsm u_chz} {u_fsm u_pwr} {u_fsm u_cca} {u_gcl u_chz} {u_gcl u_pwr}
    {u_csr u_adc} {u_csr u_chz} {u_csr u_pwr} {u_csr u_evt} {u_csr u_ofd}
    {u_csr u_dss} {u_csr u_gcl} {u_csr u_fsm} {u_csr u_cca}
  } {
    gdf_cross [lindex $pair 0] [lindex $pair 1]
  }
  gdf_group "u_gcl -> RFIC port" [gdf_unit_pins u_gcl regs] \
    [get_ports {rfic_gain_index* rfic_lna_state* rfic_gain_strobe*}]
  gdf_group "u_fsm -> MAC port" [gdf_unit_pins u_fsm regs] \
    [get_ports {rx_start rx_end rx_end_reason*}]
  # The swap strobe clears every unit, so its fan-out is timed on its own.
  set swap_net [get_nets -quiet fsm_swap]
  if { [llength $swap_net] > 0 } {
    gdf_group "swap and clear fan-out" {} {} $swap_net
  } else {
    gdf_report_line "path swap and clear fan-out: net fsm_swap not found"
    puts "gdf_timing path swap and clear fan-out: net fsm_swap not found"
  }
  gdf_group "APB port -> u_csr" [get_ports {psel penable pwrite paddr* pwdata* pstrb*}] \
    [gdf_unit_pins u_csr data]
}
