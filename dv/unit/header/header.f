rtl/pkg/lrs_regs_pkg.sv
dv/unit/header/tb_header.sv
