# Ring manager opening, releases and return marks against link-down indications
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -D MGR_INDICATION -I . lrs_pkg.sv lrs_ring_pkg.sv lrs_ring_timer.sv lrs_ring_round.sv lrs_ring_rtt.sv lrs_ring_mgr_rx.sv lrs_ring_mgr_ind.sv lrs_ring_mgr_other.sv lrs_ring_mgr.sv lrs_ring_mgr_props.sv lrs_ring_mgr_bind.sv lrs_ring_mgr_fv.sv --top lrs_ring_mgr_fv
hierarchy -top lrs_ring_mgr_fv
setundef -anyconst lrs_ring_mgr_fv
prep -top lrs_ring_mgr_fv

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
dv/formal/lrs_ring_mgr_props.sv
dv/formal/lrs_ring_mgr_bind.sv
dv/formal/lrs_ring_mgr_fv.sv
