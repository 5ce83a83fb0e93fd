# Ring client against its shadow, every input free
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I . lrs_pkg.sv lrs_ring_pkg.sv lrs_ring_timer.sv lrs_ring_client.sv lrs_ring_client_props.sv lrs_ring_client_bind.sv lrs_ring_client_fv.sv --top lrs_ring_client_fv
hierarchy -top lrs_ring_client_fv
setundef -anyconst lrs_ring_client_fv
prep -top lrs_ring_client_fv

[files]
rtl/common/lrs_assert.svh
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/ring/lrs_ring_timer.sv
rtl/ring/lrs_ring_client.sv
dv/formal/lrs_ring_client_props.sv
dv/formal/lrs_ring_client_bind.sv
dv/formal/lrs_ring_client_fv.sv
