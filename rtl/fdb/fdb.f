+incdir+rtl/common
rtl/fdb/lrs_fdb_epochs.sv
rtl/fdb/lrs_fdb_walker.sv
rtl/fdb/lrs_fdb.sv
