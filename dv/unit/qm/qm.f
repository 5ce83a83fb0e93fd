+incdir+rtl/common
rtl/pkg/lrs_pkg.sv
rtl/common/lrs_fifo.sv
rtl/common/lrs_ram_sp.sv
rtl/buf/lrs_buf_arb.sv
rtl/buf/lrs_buf.sv
rtl/buf/lrs_ingress.sv
rtl/buf/lrs_qm_owner.sv
rtl/buf/lrs_qm.sv
dv/unit/qm/tb_qm.sv
dv/formal/lrs_qm_cell_props.sv
dv/formal/lrs_qm_cell_bind.sv
