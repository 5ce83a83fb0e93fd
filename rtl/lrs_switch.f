+incdir+rtl/common
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/pkg/lrs_regs_pkg.sv
rtl/common/lrs_crc_pkg.sv
rtl/common/lrs_gray_pkg.sv
rtl/mac/lrs_mac_pkg.sv
rtl/common/lrs_sync.sv
rtl/common/lrs_rst_sync.sv
rtl/common/lrs_fifo.sv
rtl/common/lrs_afifo.sv
rtl/common/lrs_ram_sp.sv
rtl/common/lrs_timebase.sv
rtl/mac/lrs_mac_tstamp.sv
rtl/mac/lrs_mac_rx.sv
rtl/mac/lrs_mac_tx.sv
rtl/mac/lrs_mac.sv
rtl/cls/lrs_cpu_tx.sv
rtl/cls/lrs_parser.sv
rtl/cls/lrs_classifier.sv
rtl/fdb/lrs_fdb_epochs.sv
rtl/fdb/lrs_fdb_walker.sv
rtl/fdb/lrs_fdb.sv
rtl/buf/lrs_buf_arb.sv
rtl/buf/lrs_buf.sv
rtl/buf/lrs_ingress.sv
rtl/buf/lrs_qm_owner.sv
rtl/buf/lrs_qm.sv
rtl/egress/lrs_egress_queues.sv
rtl/egress/lrs_egress_reader.sv
rtl/egress/lrs_egress.sv
rtl/cpu/lrs_cpu_rx.sv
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
rtl/regs/lrs_regs_ring.sv
rtl/regs/lrs_regs_cnt.sv
rtl/regs/lrs_regs_fdb.sv
rtl/regs/lrs_regs.sv
rtl/top/lrs_switch.sv
