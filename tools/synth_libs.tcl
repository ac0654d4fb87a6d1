# Libraries, LEF and wire model of a synthesis run, shared by synth.tcl and netlist_timing.tcl

proc env_words { name } {
  if { ![info exists ::env($name)] || [string trim $::env($name)] eq "" } {
    error "$name is not set"
  }
  return [string trim $::env($name)]
}

# Standard cells go first because the first library sets the units (ps, fF). The macros
# follow, each from its own Liberty file, and stay black boxes with that file's timing.
read_liberty -dont_use [env_words SYNTH_DONT_USE] {*}[env_words SYNTH_CELL_LIBS] \
  {*}[env_words SYNTH_MACRO_LIBS]
read_lef {*}[env_words SYNTH_LEFS]
flow_source [env_words SYNTH_RC]
