# Drop windows against their shadow, every input free
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . lrs_pkg.sv lrs_ring_pkg.sv lrs_ring_window.sv lrs_ring_window_props.sv lrs_ring_window_bind.sv lrs_ring_window_fv.sv --top lrs_ring_window_fv
prep -top lrs_ring_window_fv

[files]
rtl/common/lrs_assert.svh
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/ring/lrs_ring_window.sv
dv/formal/lrs_ring_window_props.sv
dv/formal/lrs_ring_window_bind.sv
dv/formal/lrs_ring_window_fv.sv
