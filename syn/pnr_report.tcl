# Runs at the end of the flow's final report, on the routed design with its
# extracted parasitics, and writes the figures that syn/pnr_table.py reads.
set report $::env(REPORTS_DIR)/gdf_pnr.rpt
set channel [open $report w]

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack -corner $corner $min_max]
    puts $channel [format "slack %s %s %.1f" $check $corner $slack]
  }
}
puts $channel "violating_endpoints setup [sta::endpoint_violation_count max]"
puts $channel "violating_endpoints hold [sta::endpoint_violation_count min]"

# ROUTED NETS
# A signal net with two or more pins and no wire in the database is unrouted.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $channel "nets $nets"
puts $channel "unrouted $unrouted"
close $channel
