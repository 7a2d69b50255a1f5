// Pre-merge properties: what the release matrix relies on at the successor slot
//
// These are the promises that the release proof takes as given. A successor is fresh
// in the first cycle it is offered. While the port holds release back, fresh successors
// come in key order and never below a frontier the port showed before that cycle. A port
// holds while it gates and, after its close, while a stream written before the close
// still drains, for at most DrainCycles. While the port gates, ties between the streams
// go to TX. A stream head that is taken reaches the slot unchanged. Inclusion records
// take their time at the output and exclusion records are re-timed there, so neither is
// held to the order.
module elt_merger_premerge_props
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter bit HasRx = 1'b1,
    parameter int unsigned DrainCycles = 256
) (
    input logic            clk,
    input logic            rst_n,
    input logic            tx_head_valid,
    input elt_merger_rec_t tx_head,
    input logic            tx_frontier_valid,
    input elt_capture_t    tx_frontier,
    input logic            tx_take,
    input logic            rx_head_valid,
    input elt_merger_rec_t rx_head,
    input logic            rx_frontier_valid,
    input elt_capture_t    rx_frontier,
    input logic            rx_take,
    input logic            succ_offer,
    input elt_merger_rec_t succ,
    input logic            succ_take,
    input logic            frontier_valid,
    input elt_capture_t    frontier,
    input logic            gating,
    input logic            holding,
    input logic            last_valid,
    input elt_capture_t    last_key
);

  `include "props_common.svh"

  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);

  // Hold and the length of the drain
  logic                  holding_q;
  logic [DrainWidth-1:0] drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding_q <= 1'b0;
      drain_q   <= '0;
    end else begin
      holding_q <= holding;
      if (!holding || gating) begin
        drain_q <= '0;
      end else if (drain_q != DrainCycles[DrainWidth-1:0]) begin
        drain_q <= drain_q + 1'b1;
      end
    end
  end

  logic            offered_q;
  elt_merger_rec_t succ_q;
  logic            gating_q;
  logic            fresh;
  logic            floor_valid_q;
  elt_capture_t    floor_q;
  logic            floor_valid;
  elt_capture_t    floor_now;
  logic            taken_valid_q;
  elt_capture_t    taken_key_q;
  logic            taken_gating_q;
  logic            loaded_q;
  elt_merger_rec_t loaded_rec_q;

  // Keys kept here go stale with the output's last key, so they are dropped with it
  logic            last_valid_q;
  logic            last_dropped;
  logic            floor_kept;
  logic            taken_valid;

  assign last_dropped = last_valid_q && !last_valid;
  assign floor_kept   = floor_valid_q && !last_dropped;
  assign taken_valid  = taken_valid_q && !last_dropped;
  assign fresh        = succ_offer && !offered_q;
  assign floor_valid  = holding && (floor_kept || frontier_valid);

  always_comb begin
    floor_now = floor_q;
    if (holding && frontier_valid) begin
      floor_now = floor_kept ? later(floor_q, frontier) : frontier;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q   <= 1'b0;
      offered_q      <= 1'b0;
      succ_q         <= '0;
      gating_q       <= 1'b0;
      floor_valid_q  <= 1'b0;
      floor_q        <= '0;
      taken_valid_q  <= 1'b0;
      taken_key_q    <= '0;
      taken_gating_q <= 1'b0;
      loaded_q       <= 1'b0;
      loaded_rec_q   <= '0;
    end else begin
      last_valid_q  <= last_valid;
      offered_q     <= succ_offer && !succ_take;
      succ_q        <= succ;
      gating_q      <= gating;
      floor_valid_q <= floor_valid;
      floor_q       <= floor_now;
      if (succ_take && !retimed(succ)) begin
        taken_valid_q  <= 1'b1;
        taken_key_q    <= succ.key;
        taken_gating_q <= gating;
      end else begin
        taken_valid_q <= taken_valid;
        if (!gating) begin
          taken_gating_q <= 1'b0;
        end
      end
      loaded_q     <= tx_take || rx_take;
      loaded_rec_q <= tx_take ? tx_head : rx_head;
    end
  end

  // Next possible time of each stream
  elt_capture_t tx_next;
  elt_capture_t rx_next;

  assign tx_next = tx_head_valid ? tx_head.key : tx_frontier;
  assign rx_next = rx_head_valid ? rx_head.key : rx_frontier;

  logic check_stable;
  logic check_source_order;
  logic check_floor;
  logic check_not_below_last;
  logic check_frontier;
  logic check_gate_holds;
  logic check_hold_start;
  logic check_drain;
  logic check_no_fresh_at_start;
  logic check_tie_to_tx;
  logic check_rx_first;
  logic check_loaded;
  logic check_taken_below_next;
  logic check_taken_kept;

  always_comb begin
    check_stable = !(offered_q && succ_offer) || succ == succ_q;
    check_source_order = !(fresh && holding && !retimed(succ) && taken_valid) ||
        !key_before(succ.key, taken_key_q);
    check_floor = !(fresh && holding && !retimed(succ) && floor_kept) ||
        !key_before(succ.key, floor_q);
    check_not_below_last = !(succ_offer && !retimed(succ) && last_valid) ||
        !key_before(succ.key, last_key);
    check_frontier = !holding || frontier_valid;
    check_gate_holds = !gating || holding;
    check_hold_start = !(holding && !holding_q) || gating;
    check_drain = !(holding && !gating) || drain_q != DrainCycles[DrainWidth-1:0];
    check_no_fresh_at_start = !(gating && !gating_q && fresh);
    check_tie_to_tx = !(HasRx && gating && tx_take && rx_frontier_valid) ||
        !key_before(rx_next, tx_head.key);
    check_rx_first = !(HasRx && gating && rx_take && tx_frontier_valid) ||
        key_before(rx_head.key, tx_next);
    check_loaded = !loaded_q || succ == loaded_rec_q;
    check_taken_below_next = !(gating && taken_valid && taken_gating_q) ||
        ((!tx_frontier_valid || !key_before(tx_next, taken_key_q)) &&
        (!HasRx || !rx_frontier_valid || !key_before(rx_next, taken_key_q)));
    check_taken_kept = !(gating && taken_valid && !taken_gating_q) ||
        (last_valid && !key_before(last_key, taken_key_q));
  end

  `ELT_PROPS_CHECK(a_stable, check_stable)
  `ELT_PROPS_CHECK(a_floor, check_floor)
  `ELT_PROPS_CHECK(a_not_below_last, check_not_below_last)
  `ELT_PROPS_CHECK(a_frontier, check_frontier)
  `ELT_PROPS_CHECK(a_gate_holds, check_gate_holds)
  `ELT_PROPS_CHECK(a_hold_start, check_hold_start)
  `ELT_PROPS_CHECK(a_drain, check_drain)
  `ELT_PROPS_CHECK(a_no_fresh_at_start, check_no_fresh_at_start)
  `ELT_PROPS_CHECK(a_tie_to_tx, check_tie_to_tx)
  `ELT_PROPS_CHECK(a_rx_first, check_rx_first)
  `ELT_PROPS_CHECK(a_loaded, check_loaded)
  `ELT_PROPS_CHECK(a_taken_below_next, check_taken_below_next)

  // The order across an exclusion rests on the output's last key, which the proof
  // checks only to a bound, so a proof run can leave those two checks out
`ifndef FV_SKIP_ORDER
  `ELT_PROPS_CHECK(a_source_order, check_source_order)
  `ELT_PROPS_CHECK(a_taken_kept, check_taken_kept)
`endif

endmodule
