// Pre-merge properties in every instance
bind elt_merger_premerge elt_merger_premerge_props #(
    .HasRx      (HasRx),
    .DrainCycles(DrainCycles)
) u_premerge_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .tx_head_valid    (tx_head_valid),
    .tx_head          (tx_head),
    .tx_frontier_valid(tx_frontier_valid),
    .tx_frontier      (tx_frontier),
    .tx_take          (tx_take),
    .rx_head_valid    (rx_head_valid),
    .rx_head          (rx_head),
    .rx_frontier_valid(rx_frontier_valid),
    .rx_frontier      (rx_frontier),
    .rx_take          (rx_take),
    .succ_offer       (succ_offer),
    .succ             (succ),
    .succ_take        (succ_take),
    .frontier_valid   (frontier_valid),
    .frontier         (frontier),
    .gating           (gating),
    .holding          (holding),
    .last_valid       (last_valid),
    .last_key         (last_key)
);
