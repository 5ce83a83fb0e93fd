// Ring manager checker
bind lrs_ring_mgr lrs_ring_mgr_props u_mgr_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (enable_i),
    .cfg_i        (cfg_i),
    .rx_valid_i   (rx_valid_i),
    .rx_i         (rx_i),
    .flush_o      (flush_o),
    .window_open_o(window_open_o),
    .wait_start_o (wait_start_o),
    .wait_seq_o   (wait_seq_o),
    .state_o      (state_o),
    .status_o     (status_o),
    .link_i       (link_i),
    .tx_valid_o   (tx_valid_o),
    .tx_o         (tx_o),
    .announce     (announce),
    .repeat_due   (repeat_expire && mgr_q.topo_left != '0),
    .topo_pend    (mgr_q.topo_pend),
    .returning    (mgr_q.returning),
    .return_window(mgr_q.return_window)
);
