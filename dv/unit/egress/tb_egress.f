+incdir+rtl/common
rtl/pkg/lrs_pkg.sv
rtl/pkg/lrs_ring_pkg.sv
rtl/common/lrs_fifo.sv
rtl/common/lrs_ram_sp.sv
-f rtl/egress/egress.f
dv/unit/egress/tb_egress_pkg.sv
dv/unit/egress/tb_egress_env.sv
dv/unit/egress/tb_egress.sv
dv/formal/lrs_egress_ring_props.sv
dv/formal/lrs_egress_ring_bind.sv
