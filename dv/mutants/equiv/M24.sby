# M24, lrs_fdb: the default of the stage-2 op case writes every way
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_rtlil gold.il
read_rtlil gate.il
setundef -anyseq gold gate
read_verilog -formal miter.sv
prep -top miter

[files]
build/equiv/M24/gold.il
build/equiv/M24/gate.il
build/equiv/M24/miter.sv
