# Neighbour sequences and window waits against their shadow, every input free
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . lrs_pkg.sv lrs_ring_pkg.sv lrs_ring_neighbour.sv lrs_ring_neighbour_props.sv lrs_ring_neighbour_bind.sv lrs_ring_neighbour_fv.sv --top lrs_ring_neighbour_fv
prep -top lrs_ring_neighbour_fv

[files]
rtl/common/lrs_assert.svh
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/ring/lrs_ring_neighbour.sv
dv/formal/lrs_ring_neighbour_props.sv
dv/formal/lrs_ring_neighbour_bind.sv
dv/formal/lrs_ring_neighbour_fv.sv
