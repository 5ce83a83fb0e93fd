// Cell ownership checker on the queue manager
bind lrs_qm lrs_qm_cell_props u_cell_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .alloc_gnt_o (alloc_gnt_o),
    .alloc_cell_o(alloc_cell_o),
    .link_gnt_o  (link_gnt_o),
    .link_cell_i (link_cell_i),
    .link_next_i (link_next_i),
    .splice_done (splice_done),
    .splice_head (splice_chain.head),
    .free_cells_o(free_cells_o)
);
