# Macros in columns at the left edge of the core, all turned alike
# The placer put mirrored macros 2.6 um apart with their pins facing, and the router could not
# reach those pins past the M4 supply stripes (imc_cold at one lane). Here every macro has its
# pins on the left, with a channel of at least 6 um in front of them.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set channel [expr { round(6.0 * $dbu) }]
set gap [expr { round(2.0 * $dbu) }]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } { lappend macros [list [$inst getName] $inst] }
}

set x [expr { [$core xMin] + $channel }]
set y [$core yMin]
set column_width 0
foreach entry [lsort -index 0 $macros] {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  if { $y + [$master getHeight] > [$core yMax] } {
    set x [expr { $x + $column_width + $channel }]
    set y [$core yMin]
    set column_width 0
  }
  place_macro -macro_name [$inst getName] -location [list [expr { double($x) / $dbu }] \
    [expr { double($y) / $dbu }]] -orientation R0
  set y [expr { $y + [$master getHeight] + $gap }]
  set column_width [expr { max($column_width, [$master getWidth]) }]
}
