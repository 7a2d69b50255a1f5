// Read side of one event stream
//
// Entries are taken from the event FIFO, events are rebuilt into full captures and
// offered to the release matrix through one successor slot. Every entry taken moves the
// stream frontier. The stream state decides whether the frontier holds back release and
// inserts the exclusion and inclusion records at the right places in the stream.
module elt_merger_reader
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
  parameter int unsigned EventPayloadWidth = TxPayloadWidth,
  parameter bit IsRx = 1'b0,
  parameter logic [1:0] Port = 2'd0,
  parameter int unsigned SettleCycles = 8,
  parameter int unsigned DrainCycles = 256,
  localparam int unsigned EntryWidth = EntryTagWidth + entry_body_width(EventPayloadWidth)
) (
  input logic clk,
  input logic rst_n,

  // Event FIFO
  input  logic                  rd_valid,
  input  logic [EntryWidth-1:0] rd_data,
  output logic                  rd_en,

  // Port state, registered
  input logic        port_ok,
  input elt_reason_e exclude_reason,
  input logic        step_pending,

  // Last released record
  input logic         last_valid,
  input elt_capture_t last_key,

  // Successor slot and the head held by the matrix
  output logic            succ_valid,
  output elt_merger_rec_t succ,
  input  logic            succ_take,
  input  logic            head_valid,

  // Frontier and state
  output logic                            frontier_valid,
  output elt_capture_t                    frontier,
  output logic                            gating,
  output logic         [EntryLossWidth:0] lost_inc
);

  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);
  localparam int unsigned BodyWidth = EntryWidth - EntryTagWidth;

  typedef enum logic [1:0] {
    StateExcluded,
    StateJoining,
    StateIncluded,
    StateDraining
  } state_e;

  state_e                                 state_q;
  logic           [      SettleWidth-1:0] settle_q;
  logic           [       DrainWidth-1:0] drain_q;
  logic                                   excl_sent_q;
  elt_reason_e                            reason_q;

  // Entry decode
  elt_entry_tag_e                         tag;
  logic           [        BodyWidth-1:0] body;
  logic           [  EntryDeltaWidth-1:0] delta;
  logic           [EventPayloadWidth-1:0] payload;
  elt_capture_t                           mark_capture;
  logic           [   EntryLossWidth-1:0] loss_count;

  assign tag          = elt_entry_tag_e'(rd_data[EntryWidth-1-:EntryTagWidth]);
  assign body         = rd_data[BodyWidth-1:0];
  assign delta        = body[EntryDeltaWidth-1:0];
  assign payload      = body[EntryDeltaWidth+:EventPayloadWidth];
  assign mark_capture = body[CaptureWidth-1:0];
  assign loss_count   = body[EntryLossWidth-1:0];

  // Rebuild from the frontier, which is the newest entry taken
  elt_capture_t                 rebuilt;
  logic         [FineWidth-1:0] fine_sum;
  logic         [  FineWidth:0] fine_wrap;

  always_comb begin
    fine_sum = {frontier.ns, frontier.subns} + {{(FineWidth - EntryDeltaWidth) {1'b0}}, delta};
    fine_wrap = {1'b0, frontier.ns, frontier.subns} +
                {{(FineWidth + 1 - EntryDeltaWidth) {1'b0}}, delta} - {1'b0, FinePerSec};
    rebuilt = frontier;
    if (!fine_wrap[FineWidth]) begin
      {rebuilt.ns, rebuilt.subns} = fine_wrap[FineWidth-1:0];
      rebuilt.sec = frontier.sec + 1'b1;
    end else begin
      {rebuilt.ns, rebuilt.subns} = fine_sum;
    end
  end

  // Rebuilt event as a record
  elt_merger_rec_t event_rec;

  if (IsRx) begin : g_rx_record
    elt_rx_payload_t rx_payload;

    assign rx_payload = elt_rx_payload_t'(payload);

    always_comb begin
      event_rec          = '0;
      event_rec.kind     = KindRxPtp;
      event_rec.port     = Port;
      event_rec.unlocked = !rx_payload.locked;
      event_rec.key      = rebuilt;
      event_rec.payload  = rx_payload.ptp;
    end
  end else begin : g_tx_record
    elt_tx_payload_t tx_payload;

    assign tx_payload = elt_tx_payload_t'(payload);

    always_comb begin
      event_rec             = '0;
      event_rec.kind        = elt_kind_e'({1'b0, tx_payload.kind});
      event_rec.port        = Port;
      event_rec.unlocked    = !tx_payload.locked;
      event_rec.speculative = tx_payload.speculative;
      event_rec.two_step    = tx_payload.two_step;
      event_rec.key         = rebuilt;
      event_rec.payload     = tx_payload.frame_id;
    end
  end

  // Held event
  logic            held_valid_q;
  elt_merger_rec_t held_q;

  logic            succ_free;
  logic            block_reads;
  elt_capture_t    next_key;
  logic            next_below;
  logic            held_drop;
  logic            held_move;
  logic            held_free;
  logic            take_entry;
  logic            take_event;
  logic            orphan_event;
  logic            restart_seen;

  // A restart entry waits at the FIFO head until the old port life is closed
  assign restart_seen = rd_valid && tag == TagRestart && state_q != StateExcluded;
  assign succ_free = !succ_valid || succ_take;
  assign block_reads  = restart_seen ||
                        (state_q == StateDraining && (drain_q == DrainCycles[DrainWidth-1:0] ||
                                                      excl_sent_q));

  // The stream's next time is the held event when there is one, else the frontier. One
  // comparison with the last released key serves both the drop and the inclusion check.
  assign next_key = held_valid_q ? held_q.key : frontier;
  assign next_below = last_valid && capture_before(next_key, last_key);

  assign held_drop   = held_valid_q && (state_q == StateExcluded ||
                                        (state_q == StateJoining && next_below));
  assign held_move   = held_valid_q && succ_free && !block_reads &&
                       (state_q == StateIncluded || state_q == StateDraining);
  assign held_free = !held_valid_q || held_drop || held_move;

  assign take_entry = rd_valid && !block_reads && (tag != TagEvent || held_free);
  assign take_event = take_entry && tag == TagEvent && frontier_valid;
  assign orphan_event = take_entry && tag == TagEvent && !frontier_valid;
  assign rd_en = take_entry;

  // Inclusion and exclusion records
  logic            join_ready;
  logic            drained;
  logic            insert_incl;
  logic            insert_excl;
  elt_merger_rec_t marker_rec;

  // The inclusion record takes the time of the last released record once the stream's
  // own next time has passed it
  assign join_ready = state_q == StateJoining && settle_q == SettleCycles[SettleWidth-1:0] &&
                      !held_drop && !next_below;
  assign insert_incl = join_ready && port_ok && !succ_valid && !head_valid;
  assign drained     = drain_q == DrainCycles[DrainWidth-1:0] ||
                       ((!rd_valid || restart_seen) && !held_valid_q);
  assign insert_excl = state_q == StateDraining && !excl_sent_q && drained && !succ_valid &&
                       !head_valid;

  always_comb begin
    marker_rec      = '0;
    marker_rec.port = Port;
    if (insert_incl) begin
      marker_rec.kind    = KindIncl;
      marker_rec.key     = last_valid ? last_key : next_key;
      marker_rec.payload = {28'd0, ReasonAcquired, IsRx};
    end else begin
      marker_rec.kind    = KindExcl;
      marker_rec.key     = frontier;
      marker_rec.payload = {28'd0, reason_q, IsRx};
    end
  end

  // Frontier and held event
  logic take_mark;

  assign take_mark = take_entry && (tag == TagMark || tag == TagRestart);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_valid <= 1'b0;
      held_valid_q   <= 1'b0;
    end else begin
      if (take_mark) begin
        frontier_valid <= 1'b1;
      end

      if (take_event) begin
        held_valid_q <= 1'b1;
      end else if (held_drop || held_move) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  // Record registers behind clock gates. Each gate is also open in reset, so the
  // registers reset even when rst_n never falls after power-up.
  logic frontier_clk;
  logic held_clk;
  logic succ_clk;

  elt_clock_gate u_frontier_gate (
    .clk        (clk),
    .enable     (take_mark || take_event || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (frontier_clk)
  );

  elt_clock_gate u_held_gate (
    .clk        (clk),
    .enable     (take_event || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (held_clk)
  );

  elt_clock_gate u_succ_gate (
    .clk        (clk),
    .enable     (insert_incl || insert_excl || held_move || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (succ_clk)
  );

  always_ff @(posedge frontier_clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier <= '0;
    end else if (take_mark) begin
      frontier <= mark_capture;
    end else begin
      frontier <= rebuilt;
    end
  end

  always_ff @(posedge held_clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= event_rec;
    end
  end

  always_ff @(posedge succ_clk or negedge rst_n) begin
    if (!rst_n) begin
      succ <= '0;
    end else if (insert_incl || insert_excl) begin
      succ <= marker_rec;
    end else begin
      succ <= held_q;
    end
  end

  // Successor slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      succ_valid <= 1'b0;
    end else if (insert_incl || insert_excl || held_move) begin
      succ_valid <= 1'b1;
    end else if (succ_take) begin
      succ_valid <= 1'b0;
    end
  end

  // Stream state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StateExcluded;
      settle_q    <= '0;
      drain_q     <= '0;
      excl_sent_q <= 1'b0;
      reason_q    <= ReasonTimeout;
    end else begin
      case (state_q)
        StateExcluded: begin
          if (port_ok && !step_pending && frontier_valid) begin
            state_q  <= StateJoining;
            settle_q <= '0;
          end
        end
        StateJoining: begin
          if (insert_incl) begin
            state_q <= StateIncluded;
          end else if (!port_ok || restart_seen) begin
            state_q <= StateExcluded;
          end else if (settle_q != SettleCycles[SettleWidth-1:0]) begin
            settle_q <= settle_q + 1'b1;
          end
        end
        StateIncluded: begin
          if (!port_ok || restart_seen) begin
            state_q     <= StateDraining;
            drain_q     <= '0;
            excl_sent_q <= 1'b0;
            reason_q    <= port_ok ? ReasonPortReset : exclude_reason;
          end
        end
        StateDraining: begin
          if (insert_excl) begin
            excl_sent_q <= 1'b1;
          end else if (excl_sent_q && !succ_valid && !head_valid) begin
            state_q     <= StateExcluded;
            excl_sent_q <= 1'b0;
          end
          if (drain_q != DrainCycles[DrainWidth-1:0]) begin
            drain_q <= drain_q + 1'b1;
          end
        end
      endcase
    end
  end

  assign gating = state_q != StateExcluded;

  // Losses seen by this stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_inc <= '0;
    end else begin
      lost_inc <= (take_entry && tag == TagLoss ? {1'b0, loss_count} : '0) +
                  (EntryLossWidth + 1)'(held_drop) + (EntryLossWidth + 1)'(orphan_event);
    end
  end

`ifndef SYNTHESIS
  // Handshakes
  a_take_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_valid);

  a_succ_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) succ_take |-> succ_valid);

  a_succ_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    succ_valid && !succ_take |=> succ_valid && $stable(
      succ
  ));

  // Stream invariants
  a_frontier_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StateIncluded && port_ok && $past(
      frontier_valid
  ) |-> !capture_before(
      frontier, $past(frontier)
  ));

  a_restart_not_taken_live :
  assert property (@(posedge clk) disable iff (!rst_n) restart_seen |-> !rd_en);

  a_marker_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (insert_incl || insert_excl) |-> !succ_valid && !held_move);
`endif

endmodule
