+incdir+rtl/common
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/ring/lrs_ring_window.sv
rtl/ring/lrs_ring_link.sv
rtl/ring/lrs_ring_tx.sv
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
