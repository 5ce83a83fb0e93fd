+incdir+rtl/common
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/pkg/lrs_regs_pkg.sv
rtl/common/lrs_crc_pkg.sv
rtl/common/lrs_gray_pkg.sv
rtl/mac/lrs_mac_pkg.sv
