# M30, lrs_egress_queues: deq_head defaults to all ones, for a port with and without the ring queue
[tasks]
port0
port4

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
port0: build/equiv/M30/port0/gold.il
port0: build/equiv/M30/port0/gate.il
port0: build/equiv/M30/port0/miter.sv
port4: build/equiv/M30/port4/gold.il
port4: build/equiv/M30/port4/gate.il
port4: build/equiv/M30/port4/miter.sv
