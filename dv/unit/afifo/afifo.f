+incdir+rtl/common
+define+LRS_SYNC_JITTER
rtl/common/lrs_gray_pkg.sv
rtl/common/lrs_sync.sv
rtl/common/lrs_afifo.sv
dv/unit/afifo/tb_afifo.sv
