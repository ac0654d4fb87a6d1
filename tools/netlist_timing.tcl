# gatesyn script for synth.mk: the netlist that synth.tcl wrote, timed again as written
lassign $argv top netlist out_dir sdc_file threads

# The run's own report leaves out some loads that this timing sees, such as a small cell
# driving many macro pins, so its endpoints are read from here too.
source [file join [file dirname [info script]] synth_libs.tcl]

set_thread_count $threads
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc_file

report_results > $out_dir/netlist_results.txt
report_checks -path_count 10 -digits 1 > $out_dir/netlist_timing.txt
report_checks -format end -path_count 10000000 -digits 1 > $out_dir/netlist_endpoints.txt
report_checks -format end -path_count 10000000 -digits 1 -no_wires \
  > $out_dir/netlist_endpoints_no_wires.txt
