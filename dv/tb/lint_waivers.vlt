`verilator_config
// Waivers for the testbench only. The RTL keeps its own in rtl/lint_waivers.vlt.

// The models do their arithmetic in 32- and 64-bit integers and take bus fields into it on
// purpose, so widening is normal there
lint_off -rule WIDTHEXPAND -file "*dv/tb/*.sv"
lint_off -rule WIDTHEXPAND -file "*dv/tests/*.sv"

// The linter does not follow class members driven or read through virtual interfaces, so it
// reports every interface signal and class field as undriven or unused
lint_off -rule UNDRIVEN -file "*dv/tb/*.sv"
lint_off -rule UNDRIVEN -file "*dv/tests/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/*.sv"

// The register map is written out whole, and a test uses only the registers it needs
lint_off -rule UNUSEDPARAM -file "*dv/tb/tb_pkg.sv"

// Each file holds one package named after the class it carries, with the suffix _pkg, and
// tb_pkg holds the small shared classes
lint_off -rule DECLFILENAME -file "*dv/tb/*.sv"
lint_off -rule DECLFILENAME -file "*dv/tests/*.sv"

// The edge count must start at 0 under a random start state too, and the top advances it
lint_off -rule PROCASSINIT -file "*dv/tb/tb_pkg.sv" -match "*tb_cycle*"

// The checkers bound into the units take whole port buses and read only the fields their
// properties need, and their shadow models step their own variables in order within one clock
// process and widen addresses into their arithmetic on purpose
lint_off -rule UNUSEDSIGNAL -file "*formal/sva/*.sv"
lint_off -rule BLKSEQ -file "*formal/sva/*.sv"
lint_off -rule WIDTHEXPAND -file "*formal/sva/*.sv"
