[tasks]
responses
locks

[options]
responses: mode bmc
responses: depth 9
locks: mode bmc
locks: depth 12

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/imc.f -f rtl/macros.f imc_formal_ingress_shell.sv --top imc_formal_ingress_shell -G TRACKERS=6 -G RESERVED=1
responses: read_verilog -formal -sv -DRESPONSES -DONE_PORT imc_formal_ingress.sv
locks: read_verilog -formal -sv -DLOCKS imc_formal_ingress.sv
prep -top imc_formal_ingress
setundef -anyseq

[files]
rtl ../rtl
imc_formal_ingress_shell.sv
imc_formal_ingress.sv
