# Flush epochs and the all-dead state, one ghost entry
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . lrs_pkg.sv lrs_fdb_epochs.sv lrs_fdb_epochs_fv.sv --top lrs_fdb_epochs_fv
prep -top lrs_fdb_epochs_fv

[files]
rtl/common/lrs_assert.svh
rtl/pkg/lrs_pkg.sv
rtl/fdb/lrs_fdb_epochs.sv
dv/formal/lrs_fdb_epochs_fv.sv
