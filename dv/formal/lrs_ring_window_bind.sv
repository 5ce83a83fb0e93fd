// Drop window checker
bind lrs_ring_window lrs_ring_window_props u_window_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enable_i   (enable_i),
    .tick_us_i  (tick_us_i),
    .time_i     (time_i),
    .margin_us_i(margin_us_i),
    .open_i     (open_i),
    .busy_i     (busy_i),
    .window_o   (window_o),
    .count_q    (count_q)
);
