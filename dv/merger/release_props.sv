// Release matrix properties: order, frontier, exactly once, progress and the drain
//
// The checks see the ports of elt_merger_release and whether the output still keeps its
// last key, which the proof takes as always. A copy of each port head is kept here from
// the successor it was taken from, so every released record can be compared with the
// record that went in. What the pre-merge promises about its
// successors, frontiers and holds is checked as well, and under FORMAL those checks
// become the assumptions of the proof.
module elt_merger_release_props
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned Sources = 4,
    parameter int unsigned ProgressBound = 2 * Sources + 1,
    parameter int unsigned DrainCycles = 256
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic            [Sources-1:0] succ_offer,
    input elt_merger_rec_t [Sources-1:0] succ,
    input logic            [Sources-1:0] succ_take,
    input logic            [Sources-1:0] frontier_valid,
    input elt_capture_t    [Sources-1:0] frontier,
    input logic            [Sources-1:0] gating,
    input logic            [Sources-1:0] holding,
    input logic            [Sources-1:0] head_valid,
    input logic            [Sources-1:0] head_pop,
    input logic                          release_enable,
    input logic                          pop_valid,
    input elt_merger_rec_t               pop_rec,
    input logic                          last_kept
);
  // A closing port's frontier leaves the eligibility bits two cycles after its hold
  // ends, so a head can wait that much longer than the drain itself
  localparam int unsigned StallBound = DrainCycles + 2;
  localparam int unsigned WaitWidth = $clog2(ProgressBound + 1);
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);
  localparam int unsigned StallWidth = $clog2(StallBound + 1);

  `include "props_common.svh"

  typedef struct packed {
    // Successor slots, and whether the record in each came while its source held
    logic [Sources-1:0]            offered;
    elt_merger_rec_t [Sources-1:0] succ;
    logic [Sources-1:0]            slot_held;

    // Port state, with the frontiers of the last two cycles as the eligibility bits see them
    logic [Sources-1:0]                 gating;
    logic [1:0][Sources-1:0]            holding;
    logic [1:0][Sources-1:0]            frontier_valid;
    elt_capture_t [1:0][Sources-1:0]    frontier;
    logic [Sources-1:0][DrainWidth-1:0] drain;

    // Frontier floor of each holding source, and its last taken record
    logic [Sources-1:0]         floor_valid;
    elt_capture_t [Sources-1:0] floor;
    logic [Sources-1:0]         taken_valid;
    elt_capture_t [Sources-1:0] taken_key;

    // Copy of each port head
    logic [Sources-1:0]            model_valid;
    elt_merger_rec_t [Sources-1:0] model;
    logic [Sources-1:0]            model_held;

    // Released records: the highest key so far and the last one as the output keeps it
    // (two cycles after the pop)
    logic         high_valid;
    elt_capture_t high;
    logic         stage_valid;
    elt_capture_t stage_key;
    logic         last_valid;
    elt_capture_t last_key;

    // The output keeps its last key. Once it drops it as too old, the keys kept here are
    // too old to compare as well and are dropped with it.
    logic last_kept;

    // Cycles a releasable head has waited
    logic [Sources-1:0][WaitWidth-1:0]  wait_count;
    logic [Sources-1:0][StallWidth-1:0] stall;
  } state_t;

  state_t state_q;
  state_t state_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

  // Slots and floors
  logic            [Sources-1:0] fresh;
  logic            [Sources-1:0] gate_start;
  logic            [Sources-1:0] hold_start;
  logic            [Sources-1:0] draining;
  logic            [Sources-1:0] slot_held;
  logic            [Sources-1:0] floor_valid;
  elt_capture_t    [Sources-1:0] floor_now;

  // Released record
  logic                          popped;
  logic                          popped_ordered;
  elt_merger_rec_t               popped_rec;

  // Progress. A head is passed when every frontier is past it, with every source
  // holding, none starting to hold or gate, and release enabled. It is clear when
  // the frontier of every gating port is past it, no port starts or stops gating,
  // release is enabled and nothing is released. A closing port may hold a clear head
  // back, but no longer than its drain.
  logic            [Sources-1:0] passed;
  logic            [Sources-1:0] clear;

  logic                          dropped;
  state_t                        state_k;

  assign dropped = state_q.last_kept && !last_kept;

  always_comb begin
    state_k = state_q;
    if (dropped) begin
      state_k.floor_valid = '0;
      state_k.taken_valid = '0;
      state_k.high_valid  = 1'b0;
      state_k.last_valid  = 1'b0;
    end
  end

  always_comb begin
    for (int i = 0; i < Sources; i++) begin
      fresh[i]       = succ_offer[i] && !state_q.offered[i];
      gate_start[i]  = gating[i] && !state_q.gating[i];
      hold_start[i]  = holding[i] && !state_q.holding[0][i];
      draining[i]    = holding[i] && !gating[i];
      slot_held[i]   = fresh[i] ? holding[i] : state_q.slot_held[i];
      floor_valid[i] = holding[i] && (state_k.floor_valid[i] || frontier_valid[i]);
      floor_now[i]   = state_q.floor[i];
      if (holding[i] && frontier_valid[i]) begin
        floor_now[i] = state_k.floor_valid[i] ? later(state_q.floor[i], frontier[i]) : frontier[i];
      end
    end

    popped     = head_pop != '0;
    popped_rec = '0;
    for (int i = 0; i < Sources; i++) begin
      if (head_pop[i]) begin
        popped_rec      = state_q.model[i];
        popped_rec.port = 2'(i);
      end
    end
    popped_ordered = popped && !popped_rec.at_last && !popped_rec.two_step;

    for (int i = 0; i < Sources; i++) begin
      passed[i] = head_valid[i] && release_enable && holding == '1 &&
                  state_q.holding[0] == '1 && gate_start == '0 && frontier_valid == '1;
      clear[i] = head_valid[i] && release_enable && !popped;
      for (int j = 0; j < Sources; j++) begin
        if (!key_before(state_q.model[i].key, frontier[j])) begin
          passed[i] = 1'b0;
        end
        if (gating[j] != state_q.gating[j] || (gating[j] && !(frontier_valid[j] && key_before(
                state_q.model[i].key, frontier[j]
            )))) begin
          clear[i] = 1'b0;
        end
      end
    end
  end

  // Next state
  always_comb begin
    state_d                = state_k;
    state_d.offered        = succ_offer & ~succ_take;
    state_d.succ           = succ;
    state_d.slot_held      = slot_held;
    state_d.gating         = gating;
    state_d.holding        = {state_q.holding[0], holding};
    state_d.frontier_valid = {state_q.frontier_valid[0], frontier_valid};
    state_d.frontier       = {state_q.frontier[0], frontier};
    state_d.floor_valid    = floor_valid;
    state_d.floor          = floor_now;

    for (int i = 0; i < Sources; i++) begin
      if (!draining[i]) begin
        state_d.drain[i] = '0;
      end else if (state_q.drain[i] != DrainCycles[DrainWidth-1:0]) begin
        state_d.drain[i] = state_q.drain[i] + 1'b1;
      end

      if (succ_take[i]) begin
        state_d.model_valid[i] = 1'b1;
        state_d.model[i]       = succ[i];
        state_d.model_held[i]  = slot_held[i];
        if (!retimed(succ[i])) begin
          state_d.taken_valid[i] = 1'b1;
          state_d.taken_key[i]   = succ[i].key;
        end
      end else if (head_pop[i]) begin
        state_d.model_valid[i] = 1'b0;
      end

      if (passed[i] && !head_pop[i] && state_q.wait_count[i] != ProgressBound[WaitWidth-1:0]) begin
        state_d.wait_count[i] = state_q.wait_count[i] + 1'b1;
      end else begin
        state_d.wait_count[i] = '0;
      end

      if (clear[i] && state_q.stall[i] != StallBound[StallWidth-1:0]) begin
        state_d.stall[i] = state_q.stall[i] + 1'b1;
      end else begin
        state_d.stall[i] = '0;
      end
    end

    state_d.stage_valid = popped_ordered;
    state_d.stage_key   = popped_rec.key;
    state_d.last_kept   = last_kept;
    if (popped_ordered) begin
      state_d.high_valid = 1'b1;
      state_d.high = state_k.high_valid ? later(state_q.high, popped_rec.key) : popped_rec.key;
    end
    if (state_q.stage_valid) begin
      state_d.last_valid = 1'b1;
      if (!(state_k.last_valid && key_before(state_q.stage_key, state_q.last_key))) begin
        state_d.last_key = state_q.stage_key;
      end
    end
  end

  // Pre-merge promises: a successor holds while it waits, a fresh one of a holding
  // source is not below that source's earlier records or the frontiers it showed before
  // this cycle (the frontier may already be past the successor it covers), nothing
  // offered is below the output's last key, a holding source has a frontier, and a
  // source offers nothing new in the cycle it starts to gate. A closing port merges
  // the streams it has not drained as an open port does, so these hold through the
  // drain. What reaches it after the drain holds nothing back and may be out of order.
  //
  // The hold itself: every gating port holds, a port starts to hold only by starting
  // to gate, and a port that has stopped gating holds for at most DrainCycles.
  logic [Sources-1:0]              promise_stable;
  logic [Sources-1:0]              promise_source_order;
  logic [Sources-1:0]              promise_floor;
  logic [Sources-1:0]              promise_not_below_last;
  logic [Sources-1:0]              promise_frontier;
  logic [Sources-1:0]              promise_no_fresh_at_start;
  logic [Sources-1:0]              promise_gate_holds;
  logic [Sources-1:0]              promise_hold_start;
  logic [Sources-1:0]              promise_drain;

  // Release checks
  logic [Sources-1:0]              check_take_free;
  logic [Sources-1:0]              check_pop_head;
  logic [Sources-1:0]              check_held;
  logic [Sources-1:0]              check_in_order;
  logic [Sources-1:0]              check_head_above;
  logic [Sources-1:0]              check_slot_above;
  logic [Sources-1:0][Sources-1:0] check_frontier;
  logic [Sources-1:0]              check_progress;
  logic [Sources-1:0]              check_drain_progress;
  logic                            check_one_pop;
  logic                            check_popped_rec;

  always_comb begin
    check_one_pop = (head_pop & (head_pop - 1'b1)) == '0;
    check_popped_rec = popped ?
        pop_valid && pop_rec.kind == popped_rec.kind && pop_rec.port == popped_rec.port &&
        pop_rec.key == popped_rec.key && pop_rec.payload == popped_rec.payload &&
        pop_rec.at_last == popped_rec.at_last && pop_rec.two_step == popped_rec.two_step &&
        pop_rec.speculative == popped_rec.speculative : !pop_valid;

    for (int i = 0; i < Sources; i++) begin
      promise_stable[i] = !(state_q.offered[i] && succ_offer[i]) || succ[i] == state_q.succ[i];
      promise_source_order[i] =
          !(fresh[i] && holding[i] && !retimed(succ[i]) && state_k.taken_valid[i]) ||
          !key_before(succ[i].key, state_q.taken_key[i]);
      promise_floor[i] = !(fresh[i] && holding[i] && !retimed(succ[i]) && state_k.floor_valid[i]) ||
          !key_before(succ[i].key, state_q.floor[i]);
      promise_not_below_last[i] = !(succ_offer[i] && !retimed(succ[i]) && state_k.last_valid) ||
          !key_before(succ[i].key, state_q.last_key);
      promise_frontier[i] = !holding[i] || frontier_valid[i];
      promise_no_fresh_at_start[i] = !(gate_start[i] && fresh[i]);
      promise_gate_holds[i] = !gating[i] || holding[i];
      promise_hold_start[i] = !hold_start[i] || gating[i];
      promise_drain[i] = !draining[i] || state_q.drain[i] != DrainCycles[DrainWidth-1:0];

      check_take_free[i] = !succ_take[i] ||
          (succ_offer[i] && (!state_q.model_valid[i] || head_pop[i]));
      check_pop_head[i] = !head_pop[i] || state_q.model_valid[i];
      check_held[i] = head_valid[i] == state_q.model_valid[i];
      check_in_order[i] = !(head_pop[i] && state_q.model_held[i] &&
                            !state_q.model[i].at_last && state_k.high_valid) ||
          !key_before(state_q.model[i].key, state_q.high);
      check_head_above[i] = !(state_q.model_valid[i] && state_q.model_held[i] &&
                              !state_q.model[i].at_last && state_k.high_valid) ||
          !key_before(state_q.model[i].key, state_q.high);
      check_slot_above[i] = !(state_q.offered[i] && state_q.slot_held[i] &&
                              !retimed(state_q.succ[i]) && state_k.high_valid) ||
          !key_before(state_q.succ[i].key, state_q.high);
      for (int j = 0; j < Sources; j++) begin
        check_frontier[i][j] = !(head_pop[i] && holding[j] && state_q.holding[0][j] &&
                                 state_q.holding[1][j] && state_q.frontier_valid[1][j]) ||
            !key_before(state_q.frontier[1][j], state_q.model[i].key);
      end
      check_progress[i] = state_q.wait_count[i] != ProgressBound[WaitWidth-1:0];
      check_drain_progress[i] = state_q.stall[i] != StallBound[StallWidth-1:0];
    end
  end

  `ELT_PROPS_PROMISE(a_promise_stable, promise_stable == '1)
  `ELT_PROPS_PROMISE(a_promise_source_order, promise_source_order == '1)
  `ELT_PROPS_PROMISE(a_promise_floor, promise_floor == '1)
  `ELT_PROPS_PROMISE(a_promise_not_below_last, promise_not_below_last == '1)
  `ELT_PROPS_PROMISE(a_promise_frontier, promise_frontier == '1)
  `ELT_PROPS_PROMISE(a_promise_no_fresh_at_start, promise_no_fresh_at_start == '1)
  `ELT_PROPS_PROMISE(a_promise_gate_holds, promise_gate_holds == '1)
  `ELT_PROPS_PROMISE(a_promise_hold_start, promise_hold_start == '1)
  `ELT_PROPS_PROMISE(a_promise_drain, promise_drain == '1)

  `ELT_PROPS_CHECK(a_one_pop, check_one_pop)
  `ELT_PROPS_CHECK(a_popped_rec, check_popped_rec)
  `ELT_PROPS_CHECK(a_take_free, check_take_free == '1)
  `ELT_PROPS_CHECK(a_pop_head, check_pop_head == '1)
  `ELT_PROPS_CHECK(a_held, check_held == '1)
  `ELT_PROPS_CHECK(a_in_order, check_in_order == '1)
  `ELT_PROPS_CHECK(a_head_above, check_head_above == '1)
  `ELT_PROPS_CHECK(a_slot_above, check_slot_above == '1)
  `ELT_PROPS_CHECK(a_frontier_passed, check_frontier == '1)
  `ELT_PROPS_CHECK(a_progress, check_progress == '1)
  `ELT_PROPS_CHECK(a_drain_progress, check_drain_progress == '1)

endmodule
