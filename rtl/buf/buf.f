rtl/buf/lrs_buf_arb.sv
rtl/buf/lrs_buf.sv
rtl/buf/lrs_ingress.sv
rtl/buf/lrs_qm_owner.sv
rtl/buf/lrs_qm.sv
