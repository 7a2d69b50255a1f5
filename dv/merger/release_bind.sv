// Release matrix properties in every instance

// The proof scales the drain down to its own size
`ifndef ELT_DRAIN_CYCLES
`define ELT_DRAIN_CYCLES 256
`endif

bind elt_merger_release elt_merger_release_props #(
    .Sources    (Sources),
    .DrainCycles(`ELT_DRAIN_CYCLES)
) u_release_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .succ_offer    (succ_offer),
    .succ          (succ),
    .succ_take     (succ_take),
    .frontier_valid(frontier_valid),
    .frontier      (frontier),
    .gating        (gating),
    .holding       (holding),
    .head_valid    (head_valid),
    .head_pop      (head_pop),
    .release_enable(release_enable),
    .pop_valid     (pop_valid),
    .pop_rec       (pop_rec),
`ifdef FORMAL
    .last_kept     (1'b1)
`else
    .last_kept     (u_output.last_valid)
`endif
);
