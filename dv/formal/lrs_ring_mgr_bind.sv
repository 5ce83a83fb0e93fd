// Ring manager checker
bind lrs_ring_mgr lrs_ring_mgr_props u_mgr_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (enable_i),
    .rx_valid_i   (rx_valid_i),
    .rx_i         (rx_i),
    .flush_o      (flush_o),
    .window_open_o(window_open_o),
    .state_o      (state_o),
    .status_o     (status_o)
);
