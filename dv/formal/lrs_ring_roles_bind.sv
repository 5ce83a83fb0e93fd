// Ring engine role checker
bind lrs_ring lrs_ring_roles_props u_roles_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .state_o        (state_o),
    .status_o       (status_o),
    .mgr_tx_valid   (mgr_tx_valid),
    .mgr_flush      (mgr_flush),
    .mgr_window     (mgr_window),
    .mgr_events     (mgr_events),
    .mgr_irq        (mgr_irq),
    .client_tx_valid(client_tx_valid),
    .client_flush   (client_flush),
    .client_window  (client_window),
    .client_events  (client_events),
    .client_irq     (client_irq)
);
