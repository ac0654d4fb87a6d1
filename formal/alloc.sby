[tasks]
reset default
reset_cover
step_alloc step
step_free step
cover

[options]
step: mode bmc
step: depth 59
reset: mode bmc
reset: depth 26
cover: mode cover
cover: depth 110
reset_cover: mode cover
reset_cover: depth 26

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/imc.f -f rtl/macros.f imc_formal_alloc_shell.sv --top imc_formal_alloc_shell
step_alloc: read_verilog -formal -sv -DSTEP -DFAST imc_formal_alloc.sv
step_free: read_verilog -formal -sv -DSTEP -DSTEP_FREE -DFAST imc_formal_alloc.sv
reset: read_verilog -formal -sv imc_formal_alloc.sv
reset_cover: read_verilog -formal -sv -DCOVER_RESET imc_formal_alloc.sv
cover: read_verilog -formal -sv -DFAST -DCOVER imc_formal_alloc.sv
prep -top imc_formal_alloc
setundef -anyseq

[files]
rtl ../rtl
imc_formal_alloc_shell.sv
imc_formal_alloc.sv
