[tasks]
equal full
mixed full
small_equal small
small_mixed small

[options]
mode prove

[engines]
abc pdr

[script]
full: read_slang --ignore-assertions -f rtl/imc.f -f rtl/macros.f imc_formal_memport_shell.sv --top imc_formal_memport_shell
small: read_slang --ignore-assertions -f rtl/imc.f -f rtl/macros.f imc_formal_memport_shell.sv --top imc_formal_memport_shell -G QUANTUM_UNIT_LOG2=0 -G DEBT_LIMIT=2
equal: read_verilog -formal -sv imc_formal_memport.sv
mixed: read_verilog -formal -sv -DMIXED_WEIGHTS imc_formal_memport.sv
small_equal: read_verilog -formal -sv -DSMALL imc_formal_memport.sv
small_mixed: read_verilog -formal -sv -DSMALL -DMIXED_WEIGHTS imc_formal_memport.sv
prep -top imc_formal_memport
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl ../rtl
imc_formal_memport_shell.sv
imc_formal_memport.sv
