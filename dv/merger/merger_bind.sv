// Merger port properties in every instance
bind elt_merger elt_merger_props #(
    .NumPorts(Cfg.NumPorts)
) u_merger_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_clk   (port_clk),
    .event_rst_n(event_rst_n),
    .tx_event   (tx_event),
    .rx_event   (rx_event),
    .log_rec    (log_rec),
    .log_ready  (log_ready),
    .ts_cpl     (ts_cpl),
    .lost_count (lost_count)
);
