[tasks]
small_equal small prove
small_mixed small prove
small_any small prove
equal full prove
mixed full prove
small_cover small cover
small_bound small bmc

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
bmc: abc bmc3

[script]
full: read_slang --ignore-assertions -f rtl/imc.f -f rtl/macros.f imc_formal_memport_shell.sv --top imc_formal_memport_shell
small: read_slang --ignore-assertions -f rtl/imc.f -f rtl/macros.f imc_formal_memport_shell.sv --top imc_formal_memport_shell -G QUANTUM_UNIT_LOG2=0 -G DEBT_LIMIT=2
equal: read_verilog -formal -sv imc_formal_memport.sv
mixed: read_verilog -formal -sv -DMIXED_WEIGHTS imc_formal_memport.sv
small_equal: read_verilog -formal -sv -DSMALL imc_formal_memport.sv
small_mixed: read_verilog -formal -sv -DSMALL -DMIXED_WEIGHTS imc_formal_memport.sv
small_any: read_verilog -formal -sv -DSMALL -DANY_WEIGHTS imc_formal_memport.sv
small_cover: read_verilog -formal -sv -DSMALL -DCOVER imc_formal_memport.sv
small_bound: read_verilog -formal -sv -DSMALL -DANY_WEIGHTS -DBOUND_ONLY imc_formal_memport.sv
prep -top imc_formal_memport
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl ../rtl
imc_formal_memport_shell.sv
imc_formal_memport.sv
