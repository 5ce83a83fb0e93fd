+incdir+rtl/common
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/common/lrs_crc_pkg.sv
rtl/common/lrs_gray_pkg.sv
rtl/common/lrs_sync.sv
rtl/common/lrs_rst_sync.sv
rtl/common/lrs_afifo.sv
rtl/mac/lrs_mac_pkg.sv
rtl/mac/lrs_mac_tstamp.sv
rtl/mac/lrs_mac_rx.sv
rtl/mac/lrs_mac_tx.sv
rtl/mac/lrs_mac.sv
