rtl/egress/lrs_egress_queues.sv
rtl/egress/lrs_egress_reader.sv
rtl/egress/lrs_egress.sv
