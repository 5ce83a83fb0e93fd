dv/tb/lrs_tb_pkg.sv
dv/tb/lrs_tb_if.sv
dv/tb/lrs_bfm_pkg.sv
dv/tb/tb_single.sv
dv/tb/tb_ring.sv
+incdir+dv/tests
+incdir+dv/tb
-f dv/formal/top_checks.f
