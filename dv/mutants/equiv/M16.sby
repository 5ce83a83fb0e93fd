# M16, lrs_regs: the port-state loop runs one index past the last port
[options]
mode prove
depth 4

[engines]
# bitwuzla proves this miter in seconds where yices took 40 s on an idle machine
smtbmc bitwuzla

[script]
read_rtlil gold.il
read_rtlil gate.il
setundef -anyseq gold gate
read_verilog -formal miter.sv
prep -top miter

[files]
build/equiv/M16/gold.il
build/equiv/M16/gate.il
build/equiv/M16/miter.sv
