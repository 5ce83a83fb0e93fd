# M33, lrs_ring_client: the repeat loop runs one index past the last ring port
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
build/equiv/M33/gold.il
build/equiv/M33/gate.il
build/equiv/M33/miter.sv
