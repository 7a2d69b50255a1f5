// Read side of one event stream
//
// Entries leave the event FIFO as soon as the stream has room: a mark or restart sets the
// base, a loss entry is counted and an event is rebuilt from the base into the stream
// head, which then becomes the base. The stream's next possible time (the head's key, or
// the base when there is no head) is kept in a register of its own, so the pre-merge
// compares it straight from a flip-flop. An event from a dead epoch, or any event while
// the port is closed, is dropped and counted here, before it meets a comparator, and a dead
// epoch never reaches the next time.
module elt_merger_reader
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned EventPayloadWidth = TxPayloadWidth,
    parameter bit IsRx = 1'b0,
    localparam int unsigned EntryWidth = EntryTagWidth + entry_body_width(EventPayloadWidth)
) (
    input logic clk,
    input logic rst_n,

    // Event FIFO
    input  logic                  rd_valid,
    input  logic [EntryWidth-1:0] rd_data,
    output logic                  rd_en,

    // Port control
    input  logic open,
    input  logic hold,
    output logic restart_waiting,

    // Epoch window, registered
    input logic [EpochWidth-1:0] cur_epoch,
    input logic                  step_pending,

    // Head and frontier
    output logic            head_valid,
    output logic            head_live,
    output elt_merger_rec_t head,
    input  logic            head_take,
    output logic            frontier_valid,
    output elt_capture_t    frontier,

    output logic [EntryLossWidth:0] lost_inc
);

  localparam int unsigned BodyWidth = EntryWidth - EntryTagWidth;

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

  // Rebuild from the base, which is the newest entry taken. A second is a whole number of
  // 2^13 steps of 1/16 ns, so it has no bits below the delta, and a valid base is below
  // one second. The sum therefore reaches the next second exactly when the delta carries
  // into an upper part that is one short of the second, and the time then keeps only its
  // low bits. The upper part and its increment depend on the base alone, so the FIFO read
  // is followed by the low add and the selects.
  localparam int unsigned HighWidth = FineWidth - EntryDeltaWidth;
  localparam logic [HighWidth-1:0] SecondHigh = FinePerSec[FineWidth-1:EntryDeltaWidth];

  elt_capture_t                     base_q;
  elt_capture_t                     next_q;
  logic                             base_valid;
  logic         [    FineWidth-1:0] base_fine;
  logic         [    HighWidth-1:0] base_high;
  logic         [    HighWidth-1:0] base_high_up;
  logic         [  LowSecWidth-1:0] base_sec_up;
  logic                             last_high;
  logic         [EntryDeltaWidth:0] low_sum;
  logic                             wrap;
  elt_capture_t                     rebuilt;

  assign base_fine    = {base_q.ns, base_q.subns};
  assign base_high    = base_fine[FineWidth-1:EntryDeltaWidth];
  assign base_high_up = base_high + 1'b1;
  assign base_sec_up  = base_q.sec + 1'b1;
  assign last_high    = base_high_up == SecondHigh;

  assign low_sum      = {1'b0, base_fine[EntryDeltaWidth-1:0]} + {1'b0, delta};
  assign wrap         = low_sum[EntryDeltaWidth] && last_high;

  always_comb begin
    rebuilt = base_q;
    if (wrap) begin
      {rebuilt.ns, rebuilt.subns} = {{HighWidth{1'b0}}, low_sum[EntryDeltaWidth-1:0]};
      rebuilt.sec = base_sec_up;
    end else begin
      {rebuilt.ns, rebuilt.subns} = {
        low_sum[EntryDeltaWidth] ? base_high_up : base_high, low_sum[EntryDeltaWidth-1:0]
      };
    end
  end

  // The head stores its payload only. Its key is the next possible time, which equals the
  // base from the take until the head leaves, unless marks behind it move the base on.
  logic [EventPayloadWidth-1:0] head_payload_q;
  logic                         entry_two_step;

  if (IsRx) begin : g_rx_record
    elt_rx_payload_t rx_payload;

    assign rx_payload     = elt_rx_payload_t'(head_payload_q);
    assign entry_two_step = 1'b0;

    always_comb begin
      head          = '0;
      head.kind     = KindRxPtp;
      head.unlocked = !rx_payload.locked;
      head.key      = next_q;
      head.payload  = rx_payload.ptp;
    end
  end else begin : g_tx_record
    elt_tx_payload_t tx_payload;

    assign tx_payload     = elt_tx_payload_t'(head_payload_q);
    assign entry_two_step = payload[TxTwoStepBit];

    always_comb begin
      head             = '0;
      head.kind        = elt_kind_e'({1'b0, tx_payload.kind});
      head.unlocked    = !tx_payload.locked;
      head.speculative = tx_payload.speculative;
      head.two_step    = tx_payload.two_step;
      head.key         = next_q;
      head.payload     = tx_payload.frame_id;
    end
  end

  // Entry take
  logic head_drop;
  logic head_free;
  logic take_entry;
  logic take_mark;
  logic take_event;
  logic drop_event;
  logic event_ready;
  logic event_live;
  logic base_live;
  logic mark_live;

  // A restart waits at the FIFO head until the port has closed its old life
  assign restart_waiting = rd_valid && tag == TagRestart && open;

  assign head_live = epoch_live(next_q.epoch, cur_epoch, step_pending);
  assign head_drop = head_valid && (!head_live || !open);
  assign head_free = !head_valid || head_take || head_drop;

  // An event shares the epoch of its base, so its epoch is known before the rebuild. It is
  // dropped, with no need for a free head, while the port is closed, when no mark has come
  // before it, or when its epoch is dead.
  assign base_live = epoch_live(base_q.epoch, cur_epoch, step_pending);
  assign mark_live = epoch_live(mark_capture.epoch, cur_epoch, step_pending);
  assign event_ready = rd_valid && !hold && tag == TagEvent;
  assign event_live = open && base_valid && base_live;
  assign drop_event = event_ready && !event_live;
  assign take_event = event_ready && event_live && head_free;
  assign take_mark = rd_valid && !hold && !restart_waiting && (tag == TagMark || tag == TagRestart);
  assign take_entry = take_mark || take_event || drop_event ||
                      (rd_valid && !hold && tag == TagLoss);
  assign rd_en = take_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_valid <= 1'b0;
      head_valid <= 1'b0;
    end else begin
      if (take_mark) begin
        base_valid <= 1'b1;
      end

      if (take_event) begin
        head_valid <= 1'b1;
      end else if (head_free) begin
        head_valid <= 1'b0;
      end
    end
  end

  // Base, next time and head payload behind clock gates, with no reset: the valid bits
  // cover them. The next time follows the base whenever the stream has no head after
  // this cycle, as long as the base is in a live epoch.
  logic         base_load;
  logic         next_load;
  logic         next_live;
  elt_capture_t base_d;
  logic         base_clk;
  logic         next_clk;
  logic         head_clk;

  assign base_load = take_mark || take_event || (drop_event && base_valid);
  assign base_d    = take_mark ? mark_capture : rebuilt;

  // The base still follows a dead epoch, so its later deltas are judged dead too, but the
  // next time keeps the last live value. A restart is always loaded, because it arrives
  // with the port closed and it is what makes the next time valid after a reset.
  assign next_live = take_mark ? mark_live || tag == TagRestart : base_live;
  assign next_load = head_free && (base_load || head_valid) && next_live;

  elt_clock_gate u_base_gate (
      .clk        (clk),
      .enable     (base_load),
      .test_enable(1'b0),
      .gated_clk  (base_clk)
  );

  elt_clock_gate u_next_gate (
      .clk        (clk),
      .enable     (next_load),
      .test_enable(1'b0),
      .gated_clk  (next_clk)
  );

  elt_clock_gate u_head_gate (
      .clk        (clk),
      .enable     (take_event),
      .test_enable(1'b0),
      .gated_clk  (head_clk)
  );

  always_ff @(posedge base_clk) begin
    base_q <= base_d;
  end

  always_ff @(posedge next_clk) begin
    next_q <= base_load ? base_d : base_q;
  end

  always_ff @(posedge head_clk) begin
    head_payload_q <= payload;
  end

  // The pre-merge reads the frontier only while the head is empty, where it equals the
  // next time, so both outputs come from that one register
  assign frontier_valid = base_valid;
  assign frontier = next_q;

  // Losses seen by this stream. A two-step capture is dropped without a count, because it
  // was never going to the log and the gap records count log records only.
  assign lost_inc = (rd_valid && !hold && tag == TagLoss ? {1'b0, loss_count} : '0) +
                    (EntryLossWidth + 1)'(head_drop && !head.two_step) +
                    (EntryLossWidth + 1)'(drop_event && !entry_two_step);

`ifndef SYNTHESIS
  if (FinePerSec[EntryDeltaWidth-1:0] != '0) begin : g_bad_delta
    $error("elt_merger_reader needs a second with no bits below the delta");
  end

  // Handshakes
  a_take_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_valid);

  a_head_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> head_valid && head_live);

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !head_free |=> head_valid && $stable(
      head
  ));

  a_next_is_base :
  assert property (@(posedge clk) disable iff (!rst_n)
    base_valid && !head_valid && base_live && $past(
      base_live
  ) |-> next_q == base_q);

  // Stream invariants
  a_restart_not_taken_open :
  assert property (@(posedge clk) disable iff (!rst_n) restart_waiting |-> !rd_en);

  a_head_taken_live :
  assert property (@(posedge clk) disable iff (!rst_n) take_event |=> epoch_live(
      next_q.epoch, $past(cur_epoch), $past(step_pending)
  ));

  // Within an epoch the frontier of an open stream only moves forward, and it never moves
  // into a dead epoch
  a_frontier_not_back :
  assert property (@(posedge clk) disable iff (!rst_n) open && frontier_valid && $past(
      open && frontier_valid
  ) && frontier.epoch == $past(
      frontier.epoch
  ) |-> !capture_before(
      frontier, $past(frontier)
  ));

  a_frontier_live :
  assert property (@(posedge clk) disable iff (!rst_n) open && frontier_valid && $past(
      open && frontier_valid
  ) && frontier != $past(
      frontier
  ) |-> epoch_live(
      frontier.epoch, $past(cur_epoch), $past(step_pending)
  ));

`endif

endmodule
