rtl/regs/lrs_regs.sv
