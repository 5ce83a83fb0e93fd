// Port-state checker on the ring manager
bind lrs_ring_mgr lrs_ring_mgr_props u_mgr_props (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .state_o (state_o),
    .status_o(status_o)
);
