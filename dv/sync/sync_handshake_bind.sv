// Handshake register port properties in every instance
bind elt_sync_handshake elt_sync_handshake_props #(
    .data_t  (data_t),
    .HoldData(HoldData)
) u_handshake_props (
    .src_clk   (src_clk),
    .src_rst_n (src_rst_n),
    .src_load  (src_load),
    .src_data  (src_data),
    .src_busy  (src_busy),
    .dst_clk   (dst_clk),
    .dst_rst_n (dst_rst_n),
    .dst_data  (dst_data),
    .dst_update(dst_update)
);
