[tasks]
responses
locks
responses_cover
locks_cover

[options]
responses: mode prove
responses: depth 5
locks: mode prove
locks: depth 8
responses_cover: mode cover
responses_cover: depth 16
locks_cover: mode cover
locks_cover: depth 10

[engines]
responses: smtbmc yices
locks: smtbmc yices
responses_cover: smtbmc yices
locks_cover: smtbmc yices

[script]
read_slang --ignore-assertions -f rtl/imc_ingress.f -f rtl/macros.f imc_formal_ingress_shell.sv --top imc_formal_ingress_shell -G TRACKERS=3 -G RESERVED=0
responses: read_verilog -formal -sv -DRESPONSES imc_formal_ingress.sv
responses_cover: read_verilog -formal -sv -DRESPONSES -DCOVER imc_formal_ingress.sv
locks: read_verilog -formal -sv -DLOCKS imc_formal_ingress.sv
locks_cover: read_verilog -formal -sv -DLOCKS -DCOVER imc_formal_ingress.sv
prep -top imc_formal_ingress
cutpoint imc_formal_ingress_shell/c:*g_ring*
flatten
memory -nomap
techmap
opt -fast
setundef -anyseq

[files]
rtl ../rtl
imc_formal_ingress_shell.sv
imc_formal_ingress.sv
