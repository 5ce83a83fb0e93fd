# M09, lrs_qm: wb_prev_valid_q resets to 1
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
build/equiv/M09/gold.il
build/equiv/M09/gate.il
build/equiv/M09/miter.sv
