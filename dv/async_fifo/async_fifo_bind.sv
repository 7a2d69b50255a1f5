// FIFO port properties in every instance
bind elt_async_fifo elt_async_fifo_props #(
    .DataWidth($bits(data_t)),
    .Depth    (Depth),
    .Streams  (Streams)
) u_fifo_props (
    .wr_clk        (wr_clk),
    .wr_ptr_rst_n  (wr_ptr_rst_n),
    .wr_rst_n      (wr_rst_n),
    .wr_en         (wr_en),
    .wr_data       (wr_data),
    .wr_full       (wr_full),
    .wr_level      (wr_level),
    .wr_published  (wr_gray_q),
    .rd_clk        (rd_clk),
    .rd_rst_n      (rd_rst_n),
    .rd_valid      (rd_valid),
    .rd_pop        (rd_pop),
    .rd_data_valid (rd_data_valid),
    .rd_data_stream(rd_data_stream),
    .rd_data       (rd_data)
);
