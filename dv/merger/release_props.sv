// Release matrix properties: order, frontier, exactly once and progress
//
// The checks see only the ports of elt_merger_release. A copy of each port head is
// kept here from the successor it was taken from, so every released record can be
// compared with the record that went in. What the pre-merge promises about its
// successors and frontiers is checked as well, and under FORMAL those checks become
// the assumptions of the proof.
module elt_merger_release_props
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned Sources = 4,
    parameter int unsigned ProgressBound = 2 * Sources + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic            [Sources-1:0] succ_offer,
    input elt_merger_rec_t [Sources-1:0] succ,
    input logic            [Sources-1:0] succ_take,
    input logic            [Sources-1:0] frontier_valid,
    input elt_capture_t    [Sources-1:0] frontier,
    input logic            [Sources-1:0] gating,
    input logic            [Sources-1:0] head_valid,
    input logic            [Sources-1:0] head_pop,
    input logic                          release_enable,
    input logic                          pop_valid,
    input elt_merger_rec_t               pop_rec
);
  localparam int unsigned WaitWidth = $clog2(ProgressBound + 1);

  // Records the output re-times or that the pre-merge never drops
  function automatic logic retimed(elt_merger_rec_t rec);
    return rec.at_last || rec.kind == KindExcl;
  endfunction

  function automatic elt_capture_t later(elt_capture_t a, elt_capture_t b);
    return key_before(a, b) ? b : a;
  endfunction

  // Successor slots: a successor is fresh in the first cycle it is offered
  logic            [Sources-1:0]              offered_q;
  elt_merger_rec_t [Sources-1:0]              succ_q;
  logic            [Sources-1:0]              gating_q;
  logic            [Sources-1:0]              fresh;
  logic            [Sources-1:0]              gate_start;
  logic            [Sources-1:0]              slot_gated_q;
  logic            [Sources-1:0]              slot_gated;

  // Frontier floor of each gating source, and its last taken record
  logic            [Sources-1:0]              floor_valid_q;
  elt_capture_t    [Sources-1:0]              floor_q;
  logic            [Sources-1:0]              floor_valid;
  elt_capture_t    [Sources-1:0]              floor_now;
  logic            [Sources-1:0]              taken_valid_q;
  elt_capture_t    [Sources-1:0]              taken_key_q;

  // Copy of each port head
  logic            [Sources-1:0]              model_valid_q;
  elt_merger_rec_t [Sources-1:0]              model_q;
  logic            [Sources-1:0]              model_gated_q;

  // Frontiers two cycles back, as the eligibility bits see them
  logic            [        1:0][Sources-1:0] gating_past_q;
  logic            [        1:0][Sources-1:0] frontier_valid_past_q;
  elt_capture_t    [        1:0][Sources-1:0] frontier_past_q;

  always_comb begin
    for (int i = 0; i < Sources; i++) begin
      fresh[i]       = succ_offer[i] && !offered_q[i];
      gate_start[i]  = gating[i] && !gating_q[i];
      slot_gated[i]  = fresh[i] ? gating[i] : slot_gated_q[i];
      floor_valid[i] = gating[i] && (floor_valid_q[i] || frontier_valid[i]);
      floor_now[i]   = floor_q[i];
      if (gating[i] && frontier_valid[i]) begin
        floor_now[i] = floor_valid_q[i] ? later(floor_q[i], frontier[i]) : frontier[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q             <= '0;
      gating_q              <= '0;
      slot_gated_q          <= '0;
      floor_valid_q         <= '0;
      taken_valid_q         <= '0;
      model_valid_q         <= '0;
      model_gated_q         <= '0;
      gating_past_q         <= '0;
      frontier_valid_past_q <= '0;
    end else begin
      offered_q             <= succ_offer & ~succ_take;
      gating_q              <= gating;
      slot_gated_q          <= slot_gated;
      floor_valid_q         <= floor_valid;
      gating_past_q         <= {gating_past_q[0], gating};
      frontier_valid_past_q <= {frontier_valid_past_q[0], frontier_valid};
      for (int i = 0; i < Sources; i++) begin
        if (succ_take[i] && !retimed(succ[i])) begin
          taken_valid_q[i] <= 1'b1;
        end
        if (succ_take[i]) begin
          model_valid_q[i] <= 1'b1;
          model_gated_q[i] <= slot_gated[i];
        end else if (head_pop[i]) begin
          model_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      succ_q          <= '0;
      floor_q         <= '0;
      frontier_past_q <= '0;
      model_q         <= '0;
      taken_key_q     <= '0;
    end else begin
      succ_q          <= succ;
      floor_q         <= floor_now;
      frontier_past_q <= {frontier_past_q[0], frontier};
      for (int i = 0; i < Sources; i++) begin
        if (succ_take[i]) begin
          model_q[i] <= succ[i];
          if (!retimed(succ[i])) begin
            taken_key_q[i] <= succ[i].key;
          end
        end
      end
    end
  end

  // Released records: the highest key so far, the last one as the output keeps it
  // (two cycles after the pop), and the record expected at pop_rec
  logic            popped;
  elt_merger_rec_t popped_rec;
  logic            popped_gated;
  logic            high_valid_q;
  elt_capture_t    high_q;
  logic            stage_valid_q;
  elt_capture_t    stage_key_q;
  logic            last_valid_q;
  elt_capture_t    last_key_q;
  logic            expect_q;
  elt_merger_rec_t expect_rec_q;

  always_comb begin
    popped       = head_pop != '0;
    popped_rec   = '0;
    popped_gated = 1'b0;
    for (int i = 0; i < Sources; i++) begin
      if (head_pop[i]) begin
        popped_rec      = model_q[i];
        popped_rec.port = 2'(i);
        popped_gated    = model_gated_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_valid_q  <= 1'b0;
      stage_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
      expect_q      <= 1'b0;
    end else begin
      expect_q      <= popped;
      stage_valid_q <= popped && !popped_rec.at_last && !popped_rec.two_step;
      if (popped && !popped_rec.at_last && !popped_rec.two_step) begin
        high_valid_q <= 1'b1;
      end
      if (stage_valid_q) begin
        last_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_rec_q <= '0;
      stage_key_q  <= '0;
      high_q       <= '0;
      last_key_q   <= '0;
    end else begin
      expect_rec_q <= popped_rec;
      stage_key_q  <= popped_rec.key;
      if (popped && !popped_rec.at_last && !popped_rec.two_step) begin
        high_q <= high_valid_q ? later(high_q, popped_rec.key) : popped_rec.key;
      end
      if (stage_valid_q && !(last_valid_q && key_before(stage_key_q, last_key_q))) begin
        last_key_q <= stage_key_q;
      end
    end
  end

  // Progress: a head whose key every frontier has passed, with every source gating,
  // release enabled and no source starting to gate
  logic [Sources-1:0]                passed;
  logic [Sources-1:0][WaitWidth-1:0] wait_q;

  always_comb begin
    for (int i = 0; i < Sources; i++) begin
      passed[i] = head_valid[i] && release_enable && gating == '1 && gating_q == '1 &&
                  frontier_valid == '1;
      for (int j = 0; j < Sources; j++) begin
        if (!key_before(model_q[i].key, frontier[j])) begin
          passed[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int i = 0; i < Sources; i++) begin
        if (passed[i] && !head_pop[i] && wait_q[i] != ProgressBound[WaitWidth-1:0]) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end else begin
          wait_q[i] <= '0;
        end
      end
    end
  end

  // Pre-merge promises: a successor holds while it waits, a fresh one of a gating source
  // is not below that source's earlier records or the frontiers it showed before this
  // cycle (the frontier may already be past the successor it covers), nothing offered is
  // below the output's last key, a gating source has a frontier, and a source offers
  // nothing new in the cycle it starts to gate. A closing port drains its two streams
  // without merging them, so its records may come out of order.
  logic [Sources-1:0] promise_stable;
  logic [Sources-1:0] promise_source_order;
  logic [Sources-1:0] promise_floor;
  logic [Sources-1:0] promise_not_below_last;
  logic [Sources-1:0] promise_frontier;
  logic [Sources-1:0] promise_no_fresh_at_start;

  // Release checks
  logic [Sources-1:0] check_take_free;
  logic [Sources-1:0] check_pop_head;
  logic [Sources-1:0] check_held;
  logic [Sources-1:0] check_in_order;
  logic [Sources-1:0] check_head_above;
  logic [Sources-1:0] check_slot_above;
  logic [Sources-1:0][Sources-1:0] check_frontier;
  logic [Sources-1:0] check_progress;
  logic check_one_pop;
  logic check_popped_rec;

  always_comb begin
    check_one_pop = (head_pop & (head_pop - 1'b1)) == '0;
    check_popped_rec = expect_q ? pop_valid && pop_rec.kind == expect_rec_q.kind &&
        pop_rec.port == expect_rec_q.port && pop_rec.key == expect_rec_q.key &&
        pop_rec.payload == expect_rec_q.payload && pop_rec.at_last == expect_rec_q.at_last &&
        pop_rec.two_step == expect_rec_q.two_step &&
        pop_rec.speculative == expect_rec_q.speculative : !pop_valid;
    for (int i = 0; i < Sources; i++) begin
      promise_stable[i] = !(offered_q[i] && succ_offer[i]) || succ[i] == succ_q[i];
      promise_source_order[i] = !(fresh[i] && gating[i] && !retimed(succ[i]) && taken_valid_q[i]) ||
          !key_before(succ[i].key, taken_key_q[i]);
      promise_floor[i] = !(fresh[i] && gating[i] && !retimed(succ[i]) && floor_valid_q[i]) ||
          !key_before(succ[i].key, floor_q[i]);
      promise_not_below_last[i] = !(succ_offer[i] && !retimed(succ[i]) && last_valid_q) ||
          !key_before(succ[i].key, last_key_q);
      promise_frontier[i] = !gating[i] || frontier_valid[i];
      promise_no_fresh_at_start[i] = !(gate_start[i] && fresh[i]);

      check_take_free[i] = !succ_take[i] || (succ_offer[i] && (!model_valid_q[i] || head_pop[i]));
      check_pop_head[i] = !head_pop[i] || model_valid_q[i];
      check_held[i] = head_valid[i] == model_valid_q[i];
      check_in_order[i] = !(head_pop[i] && model_gated_q[i] && !model_q[i].at_last &&
                          high_valid_q) || !key_before(model_q[i].key, high_q);
      check_head_above[i] = !(model_valid_q[i] && model_gated_q[i] && !model_q[i].at_last &&
                            high_valid_q) || !key_before(model_q[i].key, high_q);
      check_slot_above[i] = !(offered_q[i] && slot_gated_q[i] && !retimed(succ_q[i]) &&
                              high_valid_q) || !key_before(succ_q[i].key, high_q);
      for (int j = 0; j < Sources; j++) begin
        check_frontier[i][j] = !(head_pop[i] && gating[j] && gating_past_q[0][j] &&
                               gating_past_q[1][j] && frontier_valid_past_q[1][j]) ||
                             !key_before(frontier_past_q[1][j], model_q[i].key);
      end
      check_progress[i] = wait_q[i] != ProgressBound[WaitWidth-1:0];
    end
  end

`ifdef FORMAL
  always @* begin
    if (rst_n) begin
      assume (promise_stable == '1);
      assume (promise_source_order == '1);
      assume (promise_floor == '1);
      assume (promise_not_below_last == '1);
      assume (promise_frontier == '1);
      assume (promise_no_fresh_at_start == '1);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (check_one_pop);
      assert (check_popped_rec);
      assert (check_take_free == '1);
      assert (check_pop_head == '1);
      assert (check_held == '1);
      assert (check_in_order == '1);
      assert (check_head_above == '1);
      assert (check_slot_above == '1);
      assert (check_frontier == '1);
      assert (check_progress == '1);
    end
  end
`else
  // A random start state is only cleared by a reset, so nothing is checked
  // before a clock edge has seen the reset
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  for (genvar i = 0; i < Sources; i++) begin : g_source
    a_promise_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) promise_stable[i]);
    a_promise_source_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) promise_source_order[i]);
    a_promise_floor :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) promise_floor[i]);
    a_promise_not_below_last :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) promise_not_below_last[i]);
    a_promise_frontier :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) promise_frontier[i]);
    a_promise_no_fresh_at_start :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) promise_no_fresh_at_start[i]);

    a_take_free :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_take_free[i]);
    a_pop_head :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_pop_head[i]);
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_held[i]);
    a_in_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_in_order[i]);
    a_head_above :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_head_above[i]);
    a_slot_above :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_slot_above[i]);
    a_frontier_passed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_frontier[i] == '1);
    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_progress[i]);
  end

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_one_pop);
  a_popped_rec :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_popped_rec);
`endif

endmodule
