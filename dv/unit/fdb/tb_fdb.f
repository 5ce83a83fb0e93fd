+incdir+rtl/common
rtl/pkg/lrs_pkg.sv
rtl/common/lrs_ram_sp.sv
-f rtl/fdb/fdb.f
dv/unit/fdb/tb_fdb_pkg.sv
dv/unit/fdb/tb_fdb.sv
dv/formal/lrs_fdb_flush_props.sv
dv/formal/lrs_fdb_flush_bind.sv
