set report_name gdf_timing.rpt
if { [info exists ::env(GDF_REPORT_NAME)] } {
  set report_name $::env(GDF_REPORT_NAME)
}
set report $::env(REPORTS_DIR)/$report_name
set start_ms [clock milliseconds]
file delete -force $report

proc gdf_report_line { text } {
  global report
  set channel [open $report a]
  puts $channel $text
  close $channel
}

proc gdf_line { text } {
  puts "gdf_timing $text"
  gdf_report_line $text
}

# Wall-clock time of each step, so a slow step shows in the log.
proc gdf_step { text } {
  global start_ms
  gdf_line [format "step %s at %.1f s" $text [expr { ([clock milliseconds] - $start_ms) / 1000.0 }]]
}

# DESIGN
# The report runs in the standalone OpenSTA on the yosys netlist. The
# four-chain database in OpenROAD took 15 GB before the first timing update,
# which this machine cannot hold next to other runs. In OpenROAD the flow's
# database is loaded as before. GDF_NETLIST and GDF_EXTRA_LIBS name a netlist
# whose largest modules are replaced by timing models (syn/etm.tcl).
if { [namespace exists ::ord] } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 1_synth.odb 1_synth.sdc
} else {
  foreach lib_file $::env(LIB_FILES) {
    read_liberty $lib_file
  }
  set netlist $::env(RESULTS_DIR)/1_2_yosys.v
  if { [info exists ::env(GDF_NETLIST)] } {
    set netlist $::env(GDF_NETLIST)
    foreach lib_file $::env(GDF_EXTRA_LIBS) {
      read_liberty $lib_file
    }
  }
  read_verilog $netlist
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(RESULTS_DIR)/1_synth.sdc
}
if { [info exists ::env(NUM_CORES)] } {
  sta::set_thread_count $::env(NUM_CORES)
}
gdf_step "design loaded"

# Reset recovery is left to the placed design because the synthesized reset
# nets are still unbuffered, with the full flop count on one driver.
set sta_recovery_removal_checks_enabled 0

gdf_line "cells [sta::network_leaf_instance_count]"

# UNIT OF A NAME
# A unit kept as a module is linked with "/" in its name. Instances in a
# generate block carry the block name before a ".", so the ADC of every chain
# groups as u_adc. Cells of the top module itself group as top.
proc gdf_unit_of { name } {
  set first [lindex [split $name "/"] 0]
  if { $first == $name } {
    return top
  }
  set leaf [lindex [split [string map {"\\" ""} $first] "."] end]
  if { [string match u_* $leaf] } {
    return $leaf
  }
  return top
}

# START GROUPS
# Every startpoint is placed in exactly one path group, by the unit that holds
# it or by port interface. The groups only sort the paths and do not change a
# slack. Each query below asks for the worst path of every group to a set of
# endpoints, so one timing update gives the worst path between every pair of
# units, and no query needs a filtered search with -from or -through, which
# repeats the arrival search over the fan-out of its start set.
set start_sets [dict create]
foreach cell [all_registers -cells] {
  dict lappend start_sets [gdf_unit_of [get_full_name $cell]] $cell
}
foreach cell [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"] {
  dict lappend start_sets [gdf_unit_of [get_full_name $cell]] $cell
}

set apb_inputs [get_ports -quiet {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set other_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if { $name != "rst_n" && [lsearch -exact $apb_inputs $port] < 0 } {
    lappend other_inputs $port
  }
}
if { [llength $apb_inputs] > 0 } {
  dict set start_sets APB_port $apb_inputs
}
if { [llength $other_inputs] > 0 } {
  dict set start_sets other_inputs $other_inputs
}

dict for {group members} $start_sets {
  group_path -name $group -from $members
}
gdf_step "start groups made"

# END SETS
set end_sets [dict create]
foreach pin [sta::endpoints] {
  set name [get_full_name $pin]
  if { [$pin is_top_level_port] } {
    if { [string match rfic_* $name] } {
      set unit RFIC_port
    } elseif { [string match rx_* $name] } {
      set unit MAC_port
    } elseif { [lsearch -exact {prdata pready pslverr} [lindex [split $name "\["] 0]] >= 0 } {
      set unit APB_port
    } else {
      set unit other_outputs
    }
  } else {
    set unit [gdf_unit_of $name]
  }
  dict lappend end_sets $unit $pin
}
gdf_step "end sets made"

# FULL DESIGN
# The first report runs the timing update.
gdf_report_line "== synthesized netlist, slow corner"
report_worst_slack -max -digits 1 >> $report
report_tns -digits 1 >> $report
set worst [sta::time_sta_ui [sta::worst_slack_cmd max]]
gdf_step "timing updated"
gdf_line "tags [sta::tag_count], tag groups [sta::tag_group_count], paths [sta::path_count]"
gdf_line [format "worst setup slack %.1f ps" $worst]
gdf_report_line "== worst path of each start group"
report_checks -path_delay max -group_path_count 1 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $report

# PATH RECORDS
# A path end lives only until the next query, so each path is kept as a
# record of its slack, levels, start, end and start group.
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

proc gdf_start_group { path_end } {
  global start_sets
  set start [get_property $path_end startpoint]
  if { [$start is_top_level_port] } {
    set base [lindex [split [get_full_name $start] "\["] 0]
    if { [lsearch -exact {psel penable pwrite paddr pwdata pstrb pprot} $base] >= 0 } {
      return APB_port
    }
    return other_inputs
  }
  return [gdf_unit_of [get_full_name $start]]
}

proc gdf_record { path_end } {
  return [dict create \
    slack [get_property $path_end slack] \
    levels [gdf_levels $path_end] \
    start [get_full_name [get_property $path_end startpoint]] \
    end [get_full_name [get_property $path_end endpoint]] \
    end_pin [get_property $path_end endpoint] \
    group [gdf_start_group $path_end]]
}

proc gdf_describe { record } {
  return [format "slack %.1f ps, %d levels, %s -> %s" [dict get $record slack] \
    [dict get $record levels] [dict get $record start] [dict get $record end]]
}

# Keeps the record of lower slack under key in the named dict.
proc gdf_keep_worst { dict_name key record } {
  upvar $dict_name table
  if { ![dict exists $table $key]
       || [dict get $record slack] < [dict get [dict get $table $key] slack] } {
    dict set table $key $record
  }
}

# Writes the worst path to one endpoint in full, from the given start group.
proc gdf_report_record { record } {
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1 \
                      -endpoint_path_count 1 -to [dict get $record end_pin]] {
    if { [gdf_start_group $path_end] == [dict get $record group] } {
      sta::redirect_string_begin
      sta::report_path_ends [list $path_end]
      gdf_report_line [sta::redirect_string_end]
      return
    }
  }
  gdf_report_line "path to [dict get $record end] from [dict get $record group] not found again"
}

# EVERY START GROUP TO EVERY END SET
set pair_worst [dict create]
set end_worst [dict create]
foreach end_unit [lsort [dict keys $end_sets]] {
  set paths [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 \
    -to [dict get $end_sets $end_unit]]
  foreach path_end $paths {
    set record [gdf_record $path_end]
    gdf_keep_worst pair_worst [list [dict get $record group] $end_unit] $record
    gdf_keep_worst end_worst $end_unit $record
  }
}
gdf_step "worst path of every pair found"

# MODEL INPUT SLEWS
# The worst slew at each input of a modelled module is written for the next
# extraction of its model.
if { [info exists ::env(GDF_SLEW_DIR)] } {
  foreach module $::env(GDF_ETM_MODULES) {
    set slews [dict create]
    foreach cell [get_cells -hierarchical -quiet -filter "ref_name == $module"] {
      foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
        set port [get_property $pin lib_pin_name]
        set slew [get_property $pin slew_max]
        if { $slew != "" && (![dict exists $slews $port] || $slew > [dict get $slews $port]) } {
          dict set slews $port $slew
        }
      }
    }
    set channel [open $::env(GDF_SLEW_DIR)/$module.slew.tcl w]
    dict for {port slew} $slews {
      if { $port != "clk" && $port != "rst_n" } {
        puts $channel [format "set_input_transition %.1f \[get_ports {%s}\]" $slew $port]
      }
    }
    close $channel
    gdf_line "input slews of $module written, [dict size $slews] pins"
  }
}

# BY UNIT
gdf_report_line "== worst setup path ending in each unit or port set"
foreach end_unit [lsort [dict keys $end_sets]] {
  if { [dict exists $end_worst $end_unit] } {
    set record [dict get $end_worst $end_unit]
    gdf_line "path to $end_unit: [gdf_describe $record], from [dict get $record group]"
  } else {
    gdf_line "path to $end_unit: no path"
  }
}

set reg_worst [dict create]
dict for {key record} $pair_worst {
  lassign $key start_unit end_unit
  if { ![string match *_port $start_unit] && $start_unit != "other_inputs"
       && ![string match *_port $end_unit] && $end_unit != "other_outputs" } {
    gdf_keep_worst reg_worst all $record
  }
}
if { [dict exists $reg_worst all] } {
  gdf_line "path register to register: [gdf_describe [dict get $reg_worst all]]"
} else {
  gdf_line "path register to register: no path"
}

# CROSSING PATHS
proc gdf_cross { start_unit end_unit } {
  global pair_worst start_sets end_sets
  set label "$start_unit -> $end_unit"
  if { ![dict exists $start_sets $start_unit] || ![dict exists $end_sets $end_unit] } {
    gdf_line "path $label: not in this design"
  } elseif { [dict exists $pair_worst [list $start_unit $end_unit]] } {
    gdf_line "path $label: [gdf_describe [dict get $pair_worst [list $start_unit $end_unit]]]"
  } else {
    gdf_line "path $label: no path"
  }
}

if { $::env(DESIGN_NAME) == "gdf_top" } {
  gdf_report_line "== paths that cross units"
  foreach pair {
    {u_fsm u_gcl} {u_gcl RFIC_port} {u_pwr u_evt} {u_evt u_fsm} {u_ofd u_fsm} {u_dss u_fsm}
    {u_fsm u_chz} {u_fsm u_pwr} {u_fsm u_cca} {u_fsm MAC_port} {u_gcl u_chz} {u_gcl u_pwr}
    {u_csr u_adc} {u_csr u_chz} {u_csr u_pwr} {u_csr u_evt} {u_csr u_ofd} {u_csr u_dss}
    {u_csr u_gcl} {u_csr u_fsm} {u_csr u_cca} {APB_port u_csr} {u_csr APB_port}
  } {
    gdf_cross [lindex $pair 0] [lindex $pair 1]
  }

  # Slacks within 0.05 ps, false for an unconstrained (infinite) slack.
  proc gdf_near { first second } {
    if { [catch { expr { abs($first - $second) <= 0.05 } } near] } {
      return 0
    }
    return $near
  }

  # SWAP AND CLEAR FAN-OUT
  # The slack of the pin that drives fsm_swap is the worst slack of every path
  # through the net. The endpoint is one of equal slack whose worst path passes
  # that pin. A -through query would repeat the whole arrival search.
  # The top-level net meets the unit at a hierarchical pin, so the cell that
  # drives it is looked up on the net of the same name inside the unit.
  proc gdf_leaf_driver { net } {
    foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
      if { [$pin is_leaf] } {
        return $pin
      }
      set inner [get_nets -quiet [get_full_name $pin]]
      if { [llength $inner] == 1 && [get_full_name $inner] != [get_full_name $net] } {
        set driver [gdf_leaf_driver $inner]
        if { $driver != {} } {
          return $driver
        }
      }
    }
    return {}
  }

  set swap_net [get_nets -quiet fsm_swap]
  set swap_driver {}
  if { [llength $swap_net] == 1 } {
    set swap_driver [gdf_leaf_driver $swap_net]
  }
  if { [llength $swap_driver] != 1 } {
    gdf_line "path swap and clear fan-out: driver of net fsm_swap not found"
  } else {
    set swap_name [get_full_name $swap_driver]
    set swap_slack [get_property $swap_driver slack_max]
    set found {}
    set swap_timed [expr { [string is double -strict $swap_slack] && $swap_slack < 1e20 }]
    set candidates {}
    if { $swap_timed } {
      set candidates [sta::endpoints]
    }
    foreach pin $candidates {
      if { ![gdf_near [get_property $pin slack_max] $swap_slack] } {
        continue
      }
      foreach path_end [find_timing_paths -path_delay max -group_path_count 1 \
                          -endpoint_path_count 1 -to $pin] {
        if { ![gdf_near [get_property $path_end slack] $swap_slack] } {
          continue
        }
        foreach point [get_property $path_end points] {
          if { [get_full_name [get_property $point pin]] == $swap_name } {
            set found [gdf_record $path_end]
            break
          }
        }
        if { $found != {} } {
          break
        }
      }
      if { $found != {} } {
        break
      }
    }
    if { !$swap_timed } {
      gdf_line "path swap and clear fan-out: no path"
    } elseif { $found == {} } {
      gdf_line [format "path swap and clear fan-out: slack %.1f ps at %s, endpoint not resolved" \
        $swap_slack $swap_name]
    } else {
      gdf_line "path swap and clear fan-out: [gdf_describe $found]"
      gdf_report_record $found
    }
  }
  gdf_step "crossing paths written"
}

# EVERY PAIR
gdf_report_line "== worst slack of every start group and end set"
foreach key [lsort [dict keys $pair_worst]] {
  lassign $key start_unit end_unit
  gdf_report_line "pair $start_unit -> $end_unit: [gdf_describe [dict get $pair_worst $key]]"
}

gdf_report_line "== worst path into each unit in full"
foreach end_unit [lsort [dict keys $end_worst]] {
  gdf_report_line "-- to $end_unit"
  gdf_report_record [dict get $end_worst $end_unit]
}
gdf_step "done"
