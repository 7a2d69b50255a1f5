// Release matrix properties in every instance
bind elt_merger_release elt_merger_release_props #(
    .Sources(Sources)
) u_release_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .succ_offer    (succ_offer),
    .succ          (succ),
    .succ_take     (succ_take),
    .frontier_valid(frontier_valid),
    .frontier      (frontier),
    .gating        (holding),
    .head_valid    (head_valid),
    .head_pop      (head_pop),
    .release_enable(release_enable),
    .pop_valid     (pop_valid),
    .pop_rec       (pop_rec)
);
