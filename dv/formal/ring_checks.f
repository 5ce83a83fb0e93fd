dv/formal/lrs_ring_client_props.sv
dv/formal/lrs_ring_client_bind.sv
dv/formal/lrs_ring_window_props.sv
dv/formal/lrs_ring_window_bind.sv
dv/formal/lrs_ring_roles_props.sv
dv/formal/lrs_ring_roles_bind.sv
dv/formal/lrs_ring_neighbour_props.sv
dv/formal/lrs_ring_neighbour_bind.sv
