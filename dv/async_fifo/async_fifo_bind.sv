// FIFO port properties in every instance
bind elt_async_fifo elt_async_fifo_props #(
    .data_t(data_t),
    .Depth (Depth)
) u_fifo_props (
    .wr_clk       (wr_clk),
    .wr_ptr_rst_n (wr_ptr_rst_n),
    .wr_rst_n     (wr_rst_n),
    .wr_en        (wr_en),
    .wr_data      (wr_data),
    .wr_full      (wr_full),
    .wr_empty     (wr_empty),
    .wr_level     (wr_level),
    .rd_clk       (rd_clk),
    .rd_rst_n     (rd_rst_n),
    .rd_en        (rd_en),
    .rd_valid     (rd_valid),
    .rd_data      (rd_data)
);
