# Figures of the routed unit for summary.py, one per line

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]

# Cells, area and utilization
# Fill, tap and decap cells are left out, as in the routed netlist.
set physical_only {}
foreach master [find_physical_only_masters] {
  if { [string match {_*_p_*} $master] } { set master [$master getName] }
  lappend physical_only $master
}
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getName] in $physical_only } { continue }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
puts $report [format "cells %d" $cells]
puts $report [format "area_um2 %.1f" $area]
puts $report [format "core_um2 %.1f" $core_area]
puts $report [format "utilization_percent %.1f" [expr { 100.0 * $area / $core_area }]]

# Worst slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack -group_path_count 1]
    if { ![llength $ends] } { error "no $check path at corner $corner" }
    set slack [sta::format_time [[[lindex $ends 0] path] slack] 1]
    set failing [llength [find_timing_paths -path_delay $delay -scenes $corner -slack_max -0.0001 \
      -group_path_count 100000 -endpoint_path_count 1]]
    puts $report "slack $corner $check $slack failing $failing"
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } { continue }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } { continue }
  if { [$net getWire] eq "NULL" } { incr unrouted }
}
puts $report "unrouted_nets $unrouted"
close $report
