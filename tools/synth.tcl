# gatesyn script for synth.mk: one top at the slow corner
lassign $argv top source_list out_dir sdc_file threads memory_bits

source [file join [file dirname [info script]] synth_libs.tcl]
set macros [lmap file [env_words SYNTH_MACRO_LIBS] { file rootname [file tail $file] }]

# Sources
set sources {}
set list [open $source_list]
foreach line [split [read $list] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if { $line eq "" } { continue }
  if { [string match {[-+]*} $line] } { error "$source_list: '$line' is not a source file" }
  if { [file rootname [file tail $line]] in $macros } {
    error "$source_list: $line is a macro model and must not be built as logic"
  }
  lappend sources $line
}
close $list
if { ![llength $sources] } { error "$source_list names no source" }

# Settings
# The netlist is timed with wire loads and no repair, so paths are built against a period
# shortened by SYNTH_DERATE, which leaves room for the fan-out that layout buffers later.
set_thread_count $threads
set_layout_estimate -figures [list derate [env_words SYNTH_DERATE]]
set_memory_limit $memory_bits
set_design_rules -same_polarity
# Size parameters of a reduced build
set overrides {}
if { [info exists ::env(SYNTH_PARAMETERS)] } {
  foreach setting [string trim $::env(SYNTH_PARAMETERS)] { lappend overrides -parameter $setting }
}
read_rtl -top $top -ignore_assertions {*}$overrides {*}$sources
read_sdc $sdc_file

synthesize

# Reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 10 -digits 1 > $out_dir/timing.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -format end -path_count 10000000 -digits 1 > $out_dir/endpoints.txt
report_checks -format end -path_count 10000000 -digits 1 -no_wires > $out_dir/endpoints_no_wires.txt
write_netlist $out_dir/$top.v
