-f dv/formal/ring_checks.f
dv/formal/lrs_ring_mgr_props.sv
dv/formal/lrs_ring_mgr_bind.sv
dv/formal/lrs_egress_ring_props.sv
dv/formal/lrs_egress_ring_bind.sv
dv/formal/lrs_qm_cell_props.sv
dv/formal/lrs_qm_cell_bind.sv
