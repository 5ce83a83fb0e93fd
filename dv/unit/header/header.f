rtl/pkg/lrs_ring_pkg.sv
rtl/pkg/lrs_regs_pkg.sv
dv/unit/header/tb_header.sv
