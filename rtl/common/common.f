+incdir+rtl/common
rtl/common/lrs_gray_pkg.sv
rtl/common/lrs_crc_pkg.sv
rtl/common/lrs_sync.sv
rtl/common/lrs_rst_sync.sv
rtl/common/lrs_fifo.sv
rtl/common/lrs_afifo.sv
rtl/common/lrs_ram_sp.sv
rtl/common/lrs_timebase.sv
