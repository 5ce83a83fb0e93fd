+incdir+rtl/common
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/pkg/lrs_regs_pkg.sv
rtl/regs/lrs_regs_ring.sv
rtl/regs/lrs_regs_cnt.sv
rtl/regs/lrs_regs_fdb.sv
rtl/regs/lrs_regs.sv
