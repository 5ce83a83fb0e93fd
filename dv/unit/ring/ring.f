+incdir+rtl/common
+incdir+dv/model
+incdir+dv/unit/ring
-f rtl/ring/ring.f
dv/unit/ring/tb_ring_pkg.sv
dv/unit/ring/tb_ring_node.sv
dv/unit/ring/tb_ring_loop.sv
dv/unit/ring/tb_ring_engine.sv
dv/formal/lrs_ring_mgr_props.sv
dv/formal/lrs_ring_mgr_bind.sv
-f dv/formal/ring_checks.f
dv/coverage/lrs_cover_points.sv
