# M20, lrs_fdb: s1_op_q resets to all ones, compared with the response data qualified by its valid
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
build/equiv/M20/gold.il
build/equiv/M20/gate.il
build/equiv/M20/miter.sv
