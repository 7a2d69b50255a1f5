// Release matrix over the port sources
//
// Each port source has a head register here and a successor slot in its pre-merge. A
// registered precedence bit for every pair of heads names the earlier one, so the smallest
// head is an AND over its row. Every successor is compared in advance with the other heads
// and the other successors, so the bits are right after any set of pops and fills in one
// cycle, and the loop is a row AND and a multiplexer. A head leaves once it is not above
// the frontier of any holding port, which is an open port or a closing one that still
// drains entries written before it closed. The released record is not registered here,
// because the output's queue takes it in the cycle of the pop.
module elt_merger_release
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned Sources = 4
) (
    input logic clk,
    input logic rst_n,

    // Successor slots
    input  logic            [Sources-1:0] succ_offer,
    input  elt_merger_rec_t [Sources-1:0] succ,
    output logic            [Sources-1:0] succ_take,

    // Frontiers. A port holds release back while it gates and while it drains
    // entries written before it closed, and it can only start to hold by starting to gate.
    input logic         [Sources-1:0] frontier_valid,
    input elt_capture_t [Sources-1:0] frontier,
    input logic         [Sources-1:0] gating,
    input logic         [Sources-1:0] holding,

    // Port lock, applied to every record as it is released
    input logic [Sources-1:0] port_locked,

    // Heads and the released record
    output logic            [Sources-1:0] head_valid,
    output logic            [Sources-1:0] head_pop,
    input  logic                          release_enable,
    output logic                          pop_valid,
    output elt_merger_rec_t               pop_rec
);

  elt_merger_rec_t [Sources-1:0]              head_q;
  logic            [Sources-1:0][Sources-1:0] before_q;
  logic            [Sources-1:0]              eligible_q;

  // Frontier key: the epoch, the parity of the second and the time within the second,
  // which is all that key_before reads
  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    logic                  sec_odd;
    logic [FineWidth-1:0]  fine;
  } frontier_key_t;

  function automatic frontier_key_t narrow(elt_capture_t capture);
    return '{epoch: capture.epoch, sec_odd: capture.sec[0], fine: {capture.ns, capture.subns}};
  endfunction

  function automatic logic narrow_before(frontier_key_t a, frontier_key_t b);
    logic [EpochWidth-1:0] epoch_diff;
    epoch_diff = a.epoch - b.epoch;
    if (epoch_diff != '0) begin
      return epoch_diff[EpochWidth-1];
    end
    if (a.sec_odd == b.sec_odd) begin
      return a.fine < b.fine;
    end
    return a.fine > b.fine;
  endfunction

  function automatic elt_capture_t widen(frontier_key_t key);
    elt_capture_t capture;
    capture                     = '0;
    capture.epoch               = key.epoch;
    capture.sec                 = LowSecWidth'(key.sec_odd);
    {capture.ns, capture.subns} = key.fine;
    return capture;
  endfunction

  // Port frontiers. They come through the pre-merge's own stream comparator, so we
  // register them in front of the minimum rather than behind it. The eligibility bits
  // still see a frontier two cycles late, which the hold after a gate start covers.
  logic          [Sources-1:0] leaf_valid;
  frontier_key_t [Sources-1:0] leaf_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_valid <= '0;
    end else begin
      leaf_valid <= holding & frontier_valid;
    end
  end

  // Only the narrowed keys are kept
  always_ff @(posedge clk) begin
    for (int i = 0; i < Sources; i++) begin
      leaf_key[i] <= narrow(frontier[i]);
    end
  end

  // Smallest frontier of the holding ports, from every pair in one cycle. The pairs use the
  // plain compare, and the eligibility bits behind them the grouped one, which keeps the two
  // in a row well inside the core clock.
  logic          [Sources-1:0][Sources-1:0] leaf_first;
  logic          [Sources-1:0]              lowest;
  logic                                     min_valid;
  frontier_key_t                            min_frontier;

  always_comb begin
    leaf_first = '0;
    for (int i = 0; i < Sources; i++) begin
      for (int j = i + 1; j < Sources; j++) begin
        leaf_first[i][j] = !narrow_before(leaf_key[j], leaf_key[i]);
        leaf_first[j][i] = !leaf_first[i][j];
      end
    end

    min_valid = leaf_valid != '0;
    min_frontier = '0;
    for (int i = 0; i < Sources; i++) begin
      lowest[i] = leaf_valid[i];
      for (int j = 0; j < Sources; j++) begin
        if (j != i && leaf_valid[j] && !leaf_first[i][j]) begin
          lowest[i] = 1'b0;
        end
      end
      min_frontier =
          frontier_key_t'(min_frontier | ({$bits(frontier_key_t) {lowest[i]}} & leaf_key[i]));
    end
  end

  // Comparisons from registers: successor against head and against other successors
  logic [Sources-1:0][Sources-1:0] succ_before_head;
  logic [Sources-1:0][Sources-1:0] succ_before_succ;
  logic [Sources-1:0]              head_eligible;
  logic [Sources-1:0]              succ_eligible;

  // Equal keys go to the lower port. One comparator serves both orders of a pair of
  // successors. The eligibility bits use the grouped compare, because the minimum is
  // formed in front of them in the same cycle.
  always_comb begin
    for (int i = 0; i < Sources; i++) begin
      for (int j = 0; j < Sources; j++) begin
        if (i < j) begin
          succ_before_head[i][j] = !key_before(head_q[j].key, succ[i].key);
          succ_before_succ[i][j] = !key_before(succ[j].key, succ[i].key);
        end else if (i > j) begin
          succ_before_head[i][j] = key_before(succ[i].key, head_q[j].key);
          succ_before_succ[i][j] = !succ_before_succ[j][i];
        end else begin
          succ_before_head[i][j] = 1'b0;
          succ_before_succ[i][j] = 1'b0;
        end
      end
      head_eligible[i] = !min_valid || !key_before_grouped(widen(min_frontier), head_q[i].key);
      succ_eligible[i] = !min_valid || !key_before_grouped(widen(min_frontier), succ[i].key);
    end
  end

  // A port that starts to gate holds release at once, until its frontier has passed
  // through the frontier registers into the eligibility bits
  localparam int unsigned HoldCycles = 2;
  localparam int unsigned HoldWidth = $clog2(HoldCycles + 1);

  logic [  Sources-1:0] gating_q;
  logic [HoldWidth-1:0] hold_q;
  logic                 gate_start;
  logic                 hold;

  assign gate_start = (gating & ~gating_q) != '0;
  assign hold       = gate_start || hold_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gating_q <= '0;
      hold_q   <= '0;
    end else begin
      gating_q <= gating;
      if (gate_start) begin
        hold_q <= HoldWidth'(HoldCycles);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  // Winner and pop
  logic [Sources-1:0] winner;
  logic [Sources-1:0] pop;
  logic [Sources-1:0] renew;
  logic [Sources-1:0] change;

  always_comb begin
    for (int i = 0; i < Sources; i++) begin
      winner[i] = head_valid[i];
      for (int j = 0; j < Sources; j++) begin
        if (j != i && head_valid[j] && !before_q[i][j]) begin
          winner[i] = 1'b0;
        end
      end
      pop[i]    = winner[i] && eligible_q[i] && release_enable && !hold;
      renew[i]  = pop[i] || !head_valid[i];
      change[i] = renew[i] && succ_offer[i];
    end
  end

  assign succ_take = change & succ_offer;
  assign head_pop  = pop;

  // Heads behind clock gates, with no reset
  for (genvar i = 0; i < Sources; i++) begin : g_head
    logic            head_clk;
    elt_merger_rec_t head_entry_q;

    elt_clock_gate u_gate (
        .clk        (clk),
        .enable     (change[i]),
        .test_enable(1'b0),
        .gated_clk  (head_clk)
    );

    always_ff @(posedge head_clk) begin
      head_entry_q <= succ[i];
    end

    assign head_q[i] = head_entry_q;
  end

  // Matrix update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= '0;
      before_q   <= '0;
      eligible_q <= '0;
    end else begin
      // The bits of a head that stays empty are never read, so the selects use renew,
      // which leaves the successor's drop check out of these paths
      for (int i = 0; i < Sources; i++) begin
        if (renew[i]) begin
          head_valid[i] <= succ_offer[i];
          eligible_q[i] <= succ_eligible[i];
        end else begin
          eligible_q[i] <= head_eligible[i];
        end
        for (int j = 0; j < Sources; j++) begin
          if (i != j) begin
            if (renew[i] && renew[j]) begin
              before_q[i][j] <= succ_before_succ[i][j];
            end else if (renew[i]) begin
              before_q[i][j] <= succ_before_head[i][j];
            end else if (renew[j]) begin
              before_q[i][j] <= !succ_before_head[j][i];
            end
          end
        end
      end
    end
  end

  // Released record. The pops are one-hot, so the record is an AND-OR over the heads.
  assign pop_valid = pop != '0;

  always_comb begin
    pop_rec = '0;
    for (int i = 0; i < Sources; i++) begin
      elt_merger_rec_t candidate;
      candidate = head_q[i];
      candidate.port = 2'(i);
      candidate.unlocked = head_q[i].unlocked || !port_locked[i];
      pop_rec = elt_merger_rec_t'(pop_rec | ({$bits(elt_merger_rec_t) {pop[i]}} & candidate));
    end
  end

`ifndef SYNTHESIS
  // Release checks
  logic          past_min_valid;
  frontier_key_t past_min_frontier;

  always_ff @(posedge clk) begin
    past_min_valid    <= min_valid;
    past_min_frontier <= min_frontier;
  end

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));

  a_pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0);

  a_gate_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (gating & ~holding) == '0);

  for (genvar i = 0; i < Sources; i++) begin : g_check
    a_hold_starts_with_gate :
    assert property (@(posedge clk) disable iff (!rst_n) !holding[i] ##1 holding[i] |-> gating[i]);

    for (genvar j = 0; j < Sources; j++) begin : g_pair
      if (i != j) begin : g_order
        a_antisymmetric :
        assert property (@(posedge clk) disable iff (!rst_n)
          head_valid[i] && head_valid[j] |-> before_q[i][j] != before_q[j][i]);

        a_pop_not_above_head :
        assert property (@(posedge clk) disable iff (!rst_n)
          pop[i] && head_valid[j] |-> !key_before(
            head_q[j].key, head_q[i].key
        ));
      end

      // No release above the live frontier of any holding port
      a_pop_not_above_included_frontier :
      assert property (@(posedge clk) disable iff (!rst_n)
        pop[i] && holding[j] && frontier_valid[j] |->
          !key_before(
          frontier[j], head_q[i].key
      ));
    end

    a_pop_not_above_frontier :
    assert property (@(posedge clk) disable iff (!rst_n) pop[i] && past_min_valid |-> !narrow_before(
        past_min_frontier, narrow(head_q[i].key)
    ));
  end
`endif

endmodule
