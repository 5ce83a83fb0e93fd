# Ring engine roles, every input free
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . lrs_pkg.sv lrs_ring_pkg.sv lrs_ring_timer.sv lrs_ring_round.sv lrs_ring_rtt.sv lrs_ring_mgr_rx.sv lrs_ring_mgr_ind.sv lrs_ring_mgr_other.sv lrs_ring_mgr.sv lrs_ring_client.sv lrs_ring_neighbour.sv lrs_ring.sv lrs_ring_roles_props.sv lrs_ring_roles_bind.sv lrs_ring_fv.sv --top lrs_ring_fv
hierarchy -top lrs_ring_fv
setundef -anyconst lrs_ring_fv
prep -top lrs_ring_fv

[files]
rtl/common/lrs_assert.svh
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/ring/lrs_ring_timer.sv
rtl/ring/lrs_ring_round.sv
rtl/ring/lrs_ring_rtt.sv
rtl/ring/lrs_ring_mgr_rx.sv
rtl/ring/lrs_ring_mgr_ind.sv
rtl/ring/lrs_ring_mgr_other.sv
rtl/ring/lrs_ring_mgr.sv
rtl/ring/lrs_ring_client.sv
rtl/ring/lrs_ring_neighbour.sv
rtl/ring/lrs_ring.sv
dv/formal/lrs_ring_roles_props.sv
dv/formal/lrs_ring_roles_bind.sv
dv/formal/lrs_ring_fv.sv
