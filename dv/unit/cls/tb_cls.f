+incdir+rtl/common
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/common/lrs_crc_pkg.sv
rtl/common/lrs_fifo.sv
-f rtl/cls/cls.f
dv/unit/cls/tb_cls.sv
