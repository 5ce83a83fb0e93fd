# Ring-control queue of a ring port, three tracked frames
[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I . lrs_pkg.sv lrs_ring_pkg.sv lrs_ram_free.sv lrs_egress_queues.sv lrs_egress_ring_props.sv lrs_egress_ring_bind.sv lrs_egress_queues_fv.sv --top lrs_egress_queues_fv
hierarchy -top lrs_egress_queues_fv
setundef -anyseq lrs_egress_queues_fv
prep -top lrs_egress_queues_fv

[files]
rtl/common/lrs_assert.svh
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
dv/formal/lrs_ram_free.sv
rtl/egress/lrs_egress_queues.sv
dv/formal/lrs_egress_ring_props.sv
dv/formal/lrs_egress_ring_bind.sv
dv/formal/lrs_egress_queues_fv.sv
