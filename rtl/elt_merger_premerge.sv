// Port source: TX and RX streams of one port merged in key order
//
// The smaller stream head moves into the port's successor slot once it is not above the
// other stream's next possible time (its head, or its frontier when it has none). The
// port state opens and closes both streams together: inclusion and exclusion records are
// put in the successor slot like events. A closing port keeps holding release back only
// with the streams it has not yet drained. A successor below the last released record is
// dropped here.
module elt_merger_premerge
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter bit HasRx = 1'b1,
    parameter int unsigned SettleCycles = 16,
    parameter int unsigned DrainCycles = 256,
    parameter int unsigned LateCycles = 32
) (
    input logic clk,
    input logic rst_n,

    // TX stream
    input  logic            tx_fifo_valid,
    input  logic            tx_restart_waiting,
    input  logic            tx_head_valid,
    input  logic            tx_head_live,
    input  elt_merger_rec_t tx_head,
    input  logic            tx_frontier_valid,
    input  elt_capture_t    tx_frontier,
    output logic            tx_take,

    // RX stream
    input  logic            rx_fifo_valid,
    input  logic            rx_restart_waiting,
    input  logic            rx_head_valid,
    input  logic            rx_head_live,
    input  elt_merger_rec_t rx_head,
    input  logic            rx_frontier_valid,
    input  elt_capture_t    rx_frontier,
    output logic            rx_take,

    // Stream control
    output logic open,
    output logic hold,
    output logic tx_first,

    // Port state, registered
    input logic        port_ok,
    input logic        port_acquired,
    input elt_reason_e exclude_reason,
    input logic        step_pending,

    // Last released record
    input logic         last_valid,
    input elt_capture_t last_key,

    // Successor slot and the port head held by the release matrix
    output logic            succ_offer,
    output elt_merger_rec_t succ,
    input  logic            succ_take,
    input  logic            head_valid,
    input  logic            head_pop,

    // Port frontier and state
    output logic         frontier_valid,
    output elt_capture_t frontier,
    output logic         gating,
    output logic         holding,
    output logic         succ_lost
);

  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);

  typedef enum logic [1:0] {
    StateExcluded,
    StateJoining,
    StateIncluded,
    StateDraining
  } state_e;

  state_e                         state_q;
  logic         [SettleWidth-1:0] settle_q;
  logic         [ DrainWidth-1:0] drain_q;
  logic                           excl_sent_q;
  logic                           fresh_q;
  elt_reason_e                    reason_q;
  logic                           succ_valid_q;

  // Next possible time of each stream
  elt_capture_t                   tx_next;
  elt_capture_t                   rx_next;
  logic                           tx_next_valid;
  logic                           rx_next_valid;
  logic                           tx_ready;
  logic                           rx_ready;
  logic                           restart_waiting;

  assign tx_next       = tx_head_valid ? tx_head.key : tx_frontier;
  assign tx_next_valid = tx_head_valid || tx_frontier_valid;
  assign tx_ready      = tx_head_valid && tx_head_live;

  if (HasRx) begin : g_rx
    assign rx_next         = rx_head_valid ? rx_head.key : rx_frontier;
    assign rx_next_valid   = rx_head_valid || rx_frontier_valid;
    assign rx_ready        = rx_head_valid && rx_head_live;
    assign tx_first        = !key_before_grouped(rx_next, tx_next);
    assign restart_waiting = tx_restart_waiting || rx_restart_waiting;
  end else begin : g_no_rx
    logic unused_rx;

    assign unused_rx = ^{rx_fifo_valid, rx_restart_waiting, rx_head_valid, rx_head_live,
                         rx_head, rx_frontier_valid, rx_frontier};
    assign rx_next = '0;
    assign rx_next_valid = 1'b1;
    assign rx_ready = 1'b0;
    assign tx_first = 1'b1;
    assign restart_waiting = tx_restart_waiting;
  end

  // A closing stream is drained once its FIFO holds nothing but a restart. Until its head
  // and FIFO are first seen empty together, a closing stream keeps its place in the order,
  // both against the other stream and in the port frontier, because its entries were
  // written before the close and reach the head a few cycles after the FIFO shows them.
  // Entries that come later, from a port that keeps writing, drain without holding
  // anything back, as does every entry once the drain has timed out.
  logic tx_drained;
  logic rx_drained;
  logic draining;
  logic tx_done_q;
  logic rx_done_q;
  logic tx_undrained;
  logic rx_undrained;

  // A port that lost acquisition or was disabled still stamps for up to 32.5 ns after the
  // close, and its last entries reach the FIFOs a few cycles later, so its streams count as
  // undrained for the first LateCycles cycles of the drain even while they are empty.
  logic late;

  assign late = reason_q == ReasonAcquired && drain_q < LateCycles[DrainWidth-1:0];

  assign tx_drained = !tx_fifo_valid || tx_restart_waiting;
  assign rx_drained = !rx_fifo_valid || rx_restart_waiting || !HasRx;
  assign draining = state_q == StateDraining && !hold;
  assign tx_undrained = draining && !tx_done_q && tx_next_valid &&
                        (tx_head_valid || !tx_drained || late);
  assign rx_undrained = draining && !rx_done_q && rx_next_valid &&
                        (rx_head_valid || !rx_drained || late) && HasRx;

  // Stream choice. Ties go to TX. While a closing port still holds release back, only its
  // undrained streams move, merged as if the port were open.
  logic go_tx;
  logic go_rx;

  always_comb begin
    go_tx = 1'b0;
    go_rx = 1'b0;
    if (state_q == StateIncluded) begin
      go_tx = tx_ready && tx_first && rx_next_valid;
      go_rx = rx_ready && !tx_first && tx_next_valid;
    end else if (tx_undrained || rx_undrained) begin
      go_tx = tx_ready && tx_undrained && (tx_first || !rx_undrained);
      go_rx = rx_ready && rx_undrained && (!tx_first || !tx_undrained);
    end else if (state_q == StateDraining && !excl_sent_q) begin
      go_tx = tx_ready && (tx_first || !rx_ready);
      go_rx = rx_ready && (!tx_first || !tx_ready);
    end
  end

  // Successor slot. It counts as free when the matrix empties it this cycle or will fill
  // an empty port head from it, which keeps the late pop decision out of the drop check.
  logic succ_free;
  logic succ_below;
  logic succ_drop;
  logic settled;
  logic drained;
  logic insert_incl;
  logic insert_excl;
  logic load;

  assign succ_free = !succ_valid_q || head_pop || !head_valid;
  assign succ_below = succ_valid_q && last_valid && !succ.at_last && succ.kind != KindExcl &&
                      key_before(
      succ.key, last_key
  );
  assign succ_offer = succ_valid_q && !succ_below;
  assign succ_drop = succ_below;

  assign settled = settle_q == SettleCycles[SettleWidth-1:0];
  assign drained = !tx_head_valid && !rx_head_valid &&
                   (drain_q == DrainCycles[DrainWidth-1:0] || (tx_drained && rx_drained && !late));

  assign insert_incl = state_q == StateJoining && settled && port_ok && !restart_waiting &&
                       succ_free;
  assign insert_excl = state_q == StateDraining && !excl_sent_q && drained && succ_free;
  assign tx_take = succ_free && go_tx;
  assign rx_take = succ_free && go_rx;
  assign load = tx_take || rx_take || insert_incl || insert_excl;

  // Inclusion and exclusion records. An inclusion waits in key order at the last released
  // time, so it leaves once this port's frontier has passed that time.
  elt_merger_rec_t marker_rec;

  always_comb begin
    marker_rec = '0;
    if (insert_incl) begin
      marker_rec.kind    = KindIncl;
      marker_rec.at_last = 1'b1;
      marker_rec.payload = {28'd0, ReasonAcquired, 1'b0};
    end else begin
      marker_rec.kind    = KindExcl;
      marker_rec.payload = {28'd0, reason_q, 1'b0};
    end
  end

  // Successor key. A taken head's key is its stream's next time, and a marker takes the
  // lower next time unless an inclusion finds a last released record, so one choice
  // between the two streams serves all of them.
  logic         key_from_tx;
  logic         key_from_last;
  elt_capture_t succ_key;

  assign key_from_tx   = insert_incl || insert_excl ? tx_first : tx_take;
  assign key_from_last = insert_incl && last_valid;
  assign succ_key      = key_from_last ? last_key : key_from_tx ? tx_next : rx_next;

  // Successor behind a clock gate, with no reset
  logic succ_clk;

  elt_clock_gate u_succ_gate (
      .clk        (clk),
      .enable     (load),
      .test_enable(1'b0),
      .gated_clk  (succ_clk)
  );

  always_ff @(posedge succ_clk) begin
    if (insert_incl || insert_excl) begin
      succ <= marker_rec;
    end else if (tx_take) begin
      succ <= tx_head;
    end else begin
      succ <= rx_head;
    end
    succ.key <= succ_key;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      succ_valid_q <= 1'b0;
      succ_lost    <= 1'b0;
    end else begin
      succ_lost <= succ_drop && !succ.two_step;
      if (load) begin
        succ_valid_q <= 1'b1;
      end else if (succ_take || succ_drop) begin
        succ_valid_q <= 1'b0;
      end
    end
  end

  // Port frontier: the lower stream time, taken straight from the streams' registers.
  // The successor is left out, because the matrix compares it with every head before it
  // can become one.
  //
  // A draining port holds release back with the streams it has not drained yet, so no
  // entry written before the close is released behind a later record of another port.
  // The comparator output passes one gate here, because the frontier feeds the release's
  // minimum in the same cycle. With neither stream undrained the frontier is unused.
  logic force_tx;
  logic force_rx;
  logic pick_tx;

  assign force_tx       = draining && !rx_undrained;
  assign force_rx       = draining && !tx_undrained;
  assign pick_tx        = force_tx || (tx_first && !force_rx);

  assign frontier_valid = draining ? tx_undrained || rx_undrained : tx_next_valid && rx_next_valid;
  assign frontier       = pick_tx ? tx_next : rx_next;

  // Port state
  logic leave;

  assign leave = !port_ok || restart_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StateExcluded;
      settle_q    <= '0;
      drain_q     <= '0;
      excl_sent_q <= 1'b0;
      reason_q    <= ReasonTimeout;
      fresh_q     <= 1'b1;
      tx_done_q   <= 1'b0;
      rx_done_q   <= 1'b0;
    end else begin
      if (state_q != StateDraining) begin
        tx_done_q <= 1'b0;
        rx_done_q <= 1'b0;
      end else begin
        tx_done_q <= tx_done_q || !tx_undrained;
        rx_done_q <= rx_done_q || !rx_undrained;
      end

      case (state_q)
        StateExcluded: begin
          if (port_ok && fresh_q && !step_pending && tx_frontier_valid &&
              (rx_frontier_valid || !HasRx)) begin
            state_q  <= StateJoining;
            settle_q <= '0;
          end
        end
        StateJoining: begin
          if (insert_incl) begin
            state_q <= StateIncluded;
          end else if (leave) begin
            state_q <= StateExcluded;
          end else if (!settled) begin
            settle_q <= settle_q + 1'b1;
          end
        end
        StateIncluded: begin
          if (leave) begin
            state_q     <= StateDraining;
            drain_q     <= '0;
            excl_sent_q <= 1'b0;
            reason_q    <= port_ok ? ReasonPortReset : exclude_reason;
          end
        end
        StateDraining: begin
          if (insert_excl) begin
            excl_sent_q <= 1'b1;
          end else if (excl_sent_q && !succ_valid_q && !head_valid) begin
            state_q     <= StateExcluded;
            excl_sent_q <= 1'b0;
          end
          if (drain_q != DrainCycles[DrainWidth-1:0]) begin
            drain_q <= drain_q + 1'b1;
          end
        end
      endcase

      // A port comes back only on an acquisition that starts after it was closed
      if (!port_acquired) begin
        fresh_q <= 1'b1;
      end else if ((state_q == StateIncluded || state_q == StateJoining) && leave) begin
        fresh_q <= 1'b0;
      end
    end
  end

  assign gating = state_q == StateJoining || state_q == StateIncluded;
  assign holding = gating || tx_undrained || rx_undrained;
  assign open = state_q != StateExcluded;
  assign hold = state_q == StateDraining && (excl_sent_q || drain_q == DrainCycles[DrainWidth-1:0]);

`ifndef SYNTHESIS
  // Handshakes
  a_take_one_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_take && rx_take));

  a_succ_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) succ_take |-> succ_offer);

  a_succ_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    succ_offer && !succ_take && !succ_free |=> succ_valid_q && $stable(
      succ
  ));

  a_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    (insert_incl || insert_excl) |-> !tx_take && !rx_take);

  // Port invariants
  a_no_event_after_exclusion :
  assert property (@(posedge clk) disable iff (!rst_n) excl_sent_q |-> !tx_take && !rx_take);

  a_join_needs_fresh_acquisition :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == StateExcluded ##1 state_q == StateJoining |-> $past(
      fresh_q && port_ok
  ));
`endif

endmodule
