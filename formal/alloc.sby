[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/imc.f -f rtl/macros.f imc_formal_alloc_shell.sv --top imc_formal_alloc_shell
read_verilog -formal -sv imc_formal_alloc.sv
prep -top imc_formal_alloc
setundef -anyseq

[files]
rtl ../rtl
imc_formal_alloc_shell.sv
imc_formal_alloc.sv
