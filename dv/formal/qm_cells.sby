# Queue manager cells at 4 cells, one writer and two releasing ports
[tasks]
proof
reuse

[options]
proof: mode prove
proof: depth 2
reuse: mode cover
reuse: depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . lrs_pkg.sv lrs_fifo.sv lrs_ram_sp.sv lrs_buf_arb.sv lrs_qm.sv lrs_qm_cell_props.sv lrs_qm_cell_bind.sv lrs_qm_fv.sv --top lrs_qm_fv
prep -top lrs_qm_fv

[files]
rtl/common/lrs_assert.svh
@FV@/small/lrs_pkg.sv
rtl/common/lrs_fifo.sv
rtl/common/lrs_ram_sp.sv
rtl/buf/lrs_buf_arb.sv
rtl/buf/lrs_qm.sv
dv/formal/lrs_qm_cell_props.sv
dv/formal/lrs_qm_cell_bind.sv
dv/formal/lrs_qm_fv.sv
