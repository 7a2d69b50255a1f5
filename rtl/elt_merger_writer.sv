// Port-side writer of one event stream
//
// We encode each event in the cycle it arrives, as a delta from the previous entry,
// and write it to the FIFO from an output register in the next cycle. The TX writer
// can hold one more event behind that register, and a mark still to be written waits
// in the reference register, so a decision and a SOF of one cycle that need a mark
// are both kept. An idle stream writes its frontier as a mark once its FIFO holds no
// event, and events that find no room are counted and reported in a loss entry.
module elt_merger_writer
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned EventPayloadWidth = TxPayloadWidth,
    parameter int unsigned SkidDepth = 3,
    parameter int unsigned IdleCycles = 2,
    parameter int unsigned FifoDepth = 16,
    parameter int unsigned MarksQueued = 3,
    parameter bit HasTwoStep = 1'b0,
    parameter int unsigned TwoStepBit = 0,
    localparam int unsigned LevelWidth = $clog2(FifoDepth) + 1,
    localparam int unsigned EntryWidth = EntryTagWidth + entry_body_width(EventPayloadWidth)
) (
    input logic clk,
    input logic rst_n,
    input logic port_reset,

    // Events, lane 0 first in time order
    input logic         [Lanes-1:0]                        event_valid,
    input elt_capture_t [Lanes-1:0]                        event_stamp,
    input logic         [Lanes-1:0][EventPayloadWidth-1:0] event_payload,
    input elt_capture_t                                    frontier,

    // FIFO write side
    output logic                  wr_en,
    output logic [EntryWidth-1:0] wr_data,
    input  logic                  wr_full,
    input  logic [LevelWidth-1:0] wr_level
);

  localparam int unsigned IdleWidth = $clog2(IdleCycles);
  localparam int unsigned HighWidth = FineWidth - EntryDeltaWidth;
  localparam int unsigned DropWidth = $clog2(Lanes + 3);
  localparam logic [EntryLossWidth-1:0] LossMax = '1;

  // An RX stream has at most one event per frame, so its events never meet in
  // the writer and the RX writer keeps no held event
  localparam bit HasHeld = Lanes > 1;

  // A second in 1/16 ns, split where the delta ends
  localparam logic [HighWidth-1:0] SecondHigh = FinePerSec[FineWidth-1:EntryDeltaWidth];
  localparam logic [EntryDeltaWidth-1:0] SecondLow = FinePerSec[EntryDeltaWidth-1:0];

  typedef struct packed {
    logic [EventPayloadWidth-1:0] payload;
    logic [EntryDeltaWidth-1:0]   delta;
  } event_entry_t;

  // Arrivals
  logic                              first_valid;
  logic                              second_valid;
  elt_capture_t                      stamp;

  // State
  logic                              out_valid_q;
  logic                              held_valid_q;
  logic                              mark_front_q;
  logic                              front_watermark_q;
  logic                              mark_mid_q;
  logic                              mark_restart_q;
  logic                              ref_valid_q;
  logic                              loss_pending_q;
  logic         [EntryLossWidth-1:0] loss_q;
  logic         [     IdleWidth-1:0] idle_q;
  logic         [    LevelWidth-1:0] tail_marks_q;
  event_entry_t                      out_q;
  event_entry_t                      held_q;
  elt_capture_t                      ref_q;

  // FIFO write: the front mark, then the output entry, then a mark for an event
  // arriving now, then a loss entry
  logic                              write_ok;
  logic                              direct_mark;
  logic                              select_front;
  logic                              select_event;
  logic                              select_direct;
  logic                              select_loss;
  logic                              write_any;
  logic                              mark_written;
  logic                              event_written;
  logic                              direct_written;
  logic                              loss_written;

  assign write_ok = !port_reset && !wr_full;
  assign select_direct = direct_mark && !out_valid_q && (!mark_front_q || front_watermark_q);
  assign select_front = mark_front_q && !select_direct;
  assign select_event = !mark_front_q && out_valid_q;
  assign select_loss = !mark_front_q && !out_valid_q && !direct_mark && loss_pending_q;
  assign write_any = write_ok && (select_front || select_event || select_direct || select_loss);
  assign mark_written = write_ok && select_front;
  assign event_written = write_ok && select_event;
  assign direct_written = write_ok && select_direct;
  assign loss_written = write_ok && select_loss;
  assign wr_en = write_any;

  always_comb begin
    wr_data = '0;
    if (select_front) begin
      wr_data[EntryWidth-1-:EntryTagWidth] = mark_restart_q ? TagRestart : TagMark;
      wr_data[CaptureWidth-1:0]            = ref_q;
    end else if (select_event) begin
      wr_data[EntryWidth-1-:EntryTagWidth]           = TagEvent;
      wr_data[EntryDeltaWidth+EventPayloadWidth-1:0] = out_q;
    end else if (select_direct) begin
      wr_data[EntryWidth-1-:EntryTagWidth] = ref_valid_q ? TagMark : TagRestart;
      wr_data[CaptureWidth-1:0]            = stamp;
    end else begin
      wr_data[EntryWidth-1-:EntryTagWidth] = TagLoss;
      wr_data[EntryLossWidth-1:0]          = loss_q;
    end
  end

  // What is left once this cycle's write is done
  logic left_out_valid;
  logic left_held_valid;
  logic left_mark;
  logic front_kept;
  logic held_moves;

  assign held_moves      = event_written && held_valid_q;
  assign left_out_valid  = event_written ? held_valid_q : out_valid_q;
  assign left_held_valid = held_valid_q && !event_written;
  assign front_kept      = mark_front_q && !mark_written && !direct_written;
  assign left_mark       = front_kept || mark_mid_q;

  // Arrivals. The first lane's stamp serves every lane, which the TX stamp unit
  // guarantees by stamping a decision and a SOF of one cycle alike. With no event
  // the frontier takes its place, for a watermark.
  logic [EventPayloadWidth-1:0] first_payload;
  logic [EventPayloadWidth-1:0] second_payload;

  if (Lanes == 1) begin : g_one_lane
    assign first_valid    = event_valid[0];
    assign second_valid   = 1'b0;
    assign stamp          = event_valid[0] ? event_stamp[0] : frontier;
    assign first_payload  = event_payload[0];
    assign second_payload = '0;
  end else begin : g_two_lanes
    assign first_valid = event_valid[0] || event_valid[1];
    assign second_valid = event_valid[0] && event_valid[1];
    assign stamp = elt_capture_t'(({CaptureWidth{event_valid[0]}} & event_stamp[0]) |
                                  ({CaptureWidth{!event_valid[0] && event_valid[1]}} & event_stamp[1]) |
                                  ({CaptureWidth{!first_valid}} & frontier));
    assign first_payload = event_valid[0] ? event_payload[0] : event_payload[1];
    assign second_payload = event_payload[1];
  end

  // Delta from the reference, on the low 11 bits only. The upper bits need just
  // equality checks, and the next-second case is the same difference plus the low
  // part of one second.
  logic [      FineWidth-1:0] stamp_fine;
  logic [      FineWidth-1:0] ref_fine;
  logic [EntryDeltaWidth+1:0] low_diff;
  logic [EntryDeltaWidth+1:0] next_diff;
  logic                       borrow;
  logic                       same_sec;
  logic                       next_sec;
  logic                       same_fits;
  logic                       next_fits;
  logic [EntryDeltaWidth-1:0] delta;
  logic                       need_mark;

  assign stamp_fine = {stamp.ns, stamp.subns};
  assign ref_fine   = {ref_q.ns, ref_q.subns};

  always_comb begin
    low_diff = {2'b00, stamp_fine[EntryDeltaWidth-1:0]} - {2'b00, ref_fine[EntryDeltaWidth-1:0]};
    next_diff = low_diff + {2'b00, SecondLow};
    borrow = low_diff[EntryDeltaWidth+1];
    same_sec = stamp.sec == ref_q.sec;
    next_sec = stamp.sec == ref_q.sec + 1'b1;

    same_fits = same_sec && (borrow ?
        stamp_fine[FineWidth-1:EntryDeltaWidth] == ref_fine[FineWidth-1:EntryDeltaWidth] + 1'b1 :
        stamp_fine[FineWidth-1:EntryDeltaWidth] == ref_fine[FineWidth-1:EntryDeltaWidth]);

    // Across the second the stamp must sit in its first 128 ns and the reference in
    // the last 128 ns of the second before, so the upper part compares to constants
    next_fits = next_sec && stamp_fine[FineWidth-1:EntryDeltaWidth] == '0 && (
        (next_diff[EntryDeltaWidth+1:EntryDeltaWidth] == 2'b00 &&
         ref_fine[FineWidth-1:EntryDeltaWidth] == SecondHigh) ||
        (next_diff[EntryDeltaWidth+1:EntryDeltaWidth] == 2'b11 &&
         ref_fine[FineWidth-1:EntryDeltaWidth] == SecondHigh - 1'b1));

    delta = same_sec ? low_diff[EntryDeltaWidth-1:0] : next_diff[EntryDeltaWidth-1:0];
    need_mark = !ref_valid_q || stamp.epoch != ref_q.epoch || !(same_fits || next_fits);
  end

  // A new epoch or a restart needs no delta logic to see, so when the writer is
  // empty its mark goes to the FIFO in the cycle the event arrives. This keeps the
  // FIFO slot of that cycle, which a decision and a SOF at a step need. Such a mark
  // also replaces a watermark still waiting, because it carries a later time.
  assign direct_mark = first_valid && (!ref_valid_q || stamp.epoch != ref_q.epoch);

  // Room: the output register, the held event and one mark kept in the reference.
  // A mark still waiting from an earlier cycle pins the reference, so nothing new
  // is taken then.
  logic take_first;
  logic take_second;
  logic first_to_held;

  assign take_first = !port_reset && first_valid && !left_mark &&
                      (HasHeld ? !left_held_valid : !left_out_valid);
  assign take_second = take_first && second_valid && !left_out_valid;
  assign first_to_held = HasHeld && left_out_valid;

  event_entry_t first_entry;
  event_entry_t second_entry;

  assign first_entry  = '{payload: first_payload, delta: need_mark ? '0 : delta};
  assign second_entry = '{payload: second_payload, delta: '0};

  // Watermark once the stream has been idle and every entry it still sees in the FIFO
  // is a mark. The reader takes marks without waiting, so we do not wait for the pointer
  // round trip to show an empty FIFO, which would space the watermarks about 8 port
  // cycles apart. At most MarksQueued marks are left unread.
  logic idle_now;
  logic frontier_ahead;
  logic marks_only;
  logic write_watermark;

  assign idle_now = !first_valid && !out_valid_q && !held_valid_q && !mark_front_q && !mark_mid_q;
  assign frontier_ahead = !ref_valid_q || capture_before(ref_q, frontier);
  assign marks_only = wr_level <= tail_marks_q && wr_level < LevelWidth'(MarksQueued);
  assign write_watermark = !port_reset && idle_now && !loss_pending_q && marks_only &&
                           idle_q == IdleWidth'(IdleCycles - 1) && frontier_ahead;

  // Event registers and reference, each behind its own clock gate
  logic out_load;
  logic held_load;
  logic ref_load;
  logic out_clk;
  logic ref_clk;

  assign out_load  = held_moves || (take_first && !first_to_held);
  assign held_load = (take_first && first_to_held) || take_second;
  assign ref_load  = take_first || write_watermark;

  elt_clock_gate u_out_gate (
      .clk        (clk),
      .enable     (out_load),
      .test_enable(1'b0),
      .gated_clk  (out_clk)
  );

  elt_clock_gate u_ref_gate (
      .clk        (clk),
      .enable     (ref_load),
      .test_enable(1'b0),
      .gated_clk  (ref_clk)
  );

  always_ff @(posedge out_clk) begin
    out_q <= held_moves ? held_q : first_entry;
  end

  always_ff @(posedge ref_clk) begin
    ref_q <= stamp;
  end

  // Held event and the mark ahead of it
  if (HasHeld) begin : g_held
    logic held_clk;

    elt_clock_gate u_held_gate (
        .clk        (clk),
        .enable     (held_load),
        .test_enable(1'b0),
        .gated_clk  (held_clk)
    );

    always_ff @(posedge held_clk) begin
      held_q <= first_to_held ? first_entry : second_entry;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_valid_q <= 1'b0;
        mark_mid_q   <= 1'b0;
      end else if (port_reset) begin
        held_valid_q <= 1'b0;
        mark_mid_q   <= 1'b0;
      end else begin
        held_valid_q <= left_held_valid || (take_first && first_to_held) || take_second;
        mark_mid_q <= (mark_mid_q && !event_written) || (take_first && need_mark && first_to_held);
      end
    end
  end else begin : g_no_held
    logic unused_held;

    assign held_valid_q = 1'b0;
    assign mark_mid_q   = 1'b0;
    assign held_q       = '0;
    assign unused_held  = ^{held_load, second_entry, first_to_held};
  end

  // Two-step captures that find no room are dropped without a count, because a gap
  // record counts log records only
  logic first_counted;
  logic second_counted;
  logic out_counted;
  logic held_counted;

  if (HasTwoStep) begin : g_two_step
    assign first_counted  = !first_payload[TwoStepBit];
    assign second_counted = !second_payload[TwoStepBit];
    assign out_counted    = !out_q.payload[TwoStepBit];
    assign held_counted   = !held_q.payload[TwoStepBit];
  end else begin : g_no_two_step
    assign first_counted  = 1'b1;
    assign second_counted = 1'b1;
    assign out_counted    = 1'b1;
    assign held_counted   = 1'b1;
  end

  // Losses, saturating. A port reset drops the held events into the count. We add the
  // drops of a cycle in the next one, from a register, because the drop decision comes
  // late and the add and the saturation behind it missed the port clock.
  logic [     DropWidth-1:0] dropped;
  logic [     DropWidth-1:0] dropped_q;
  logic [  EntryLossWidth:0] loss_sum;
  logic [EntryLossWidth-1:0] loss_next;

  always_comb begin
    dropped = DropWidth'(first_valid && !take_first && first_counted) +
              DropWidth'(second_valid && !take_second && second_counted);
    if (port_reset) begin
      dropped = dropped + DropWidth'(out_valid_q && out_counted) +
                DropWidth'(held_valid_q && held_counted);
    end
    loss_sum = {1'b0, loss_q} + (EntryLossWidth + 1)'(dropped_q);
    if (loss_written) begin
      loss_next = EntryLossWidth'(dropped_q);
    end else begin
      loss_next = loss_sum[EntryLossWidth] ? LossMax : loss_sum[EntryLossWidth-1:0];
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q       <= 1'b0;
      mark_front_q      <= 1'b0;
      front_watermark_q <= 1'b0;
      mark_restart_q    <= 1'b0;
      ref_valid_q       <= 1'b0;
      loss_q            <= '0;
      dropped_q         <= '0;
      loss_pending_q    <= 1'b0;
      idle_q            <= '0;
      tail_marks_q      <= '0;
    end else begin
      dropped_q      <= dropped;
      loss_q         <= loss_next;
      loss_pending_q <= (loss_pending_q && !loss_written) || dropped_q != '0;

      // Marks written since the last event or loss entry
      if (event_written || loss_written) begin
        tail_marks_q <= '0;
      end else if ((mark_written || direct_written) && tail_marks_q != '1) begin
        tail_marks_q <= tail_marks_q + 1'b1;
      end

      if (port_reset) begin
        out_valid_q <= 1'b0;
        mark_front_q <= 1'b0;
        front_watermark_q <= 1'b0;
        ref_valid_q <= 1'b0;
      end else begin
        out_valid_q <= left_out_valid || take_first;
        mark_front_q <= front_kept || (mark_mid_q && event_written) || write_watermark ||
                        (take_first && need_mark && !first_to_held && !direct_written);
        front_watermark_q <= write_watermark || (front_kept && front_watermark_q);
        if (ref_load) begin
          mark_restart_q <= !ref_valid_q;
          ref_valid_q    <= 1'b1;
        end
      end

      if (!idle_now || write_any || port_reset) begin
        idle_q <= '0;
      end else if (idle_q != IdleWidth'(IdleCycles - 1)) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // The writer's state is random until this domain has been reset once. Its reset comes
  // through a synchronizer whose output is itself random before its first edge, so the
  // checks wait for the first reset rather than for rst_n alone.
  logic reset_seen;
  logic checked;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checked = rst_n && reset_seen;

  if (Lanes < 1 || Lanes > 2) begin : g_bad_lanes
    $error("elt_merger_writer takes one or two lanes");
  end

  // Handshake
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!checked) wr_en |-> !wr_full);

  a_no_write_in_port_reset :
  assert property (@(posedge clk) disable iff (!checked) port_reset |-> !wr_en);

  a_write_known :
  assert property (@(posedge clk) disable iff (!checked) wr_en |-> !$isunknown(wr_data));

  // Lanes of one cycle carry one stamp
  if (Lanes == 2) begin : g_lane_check
    a_lanes_one_stamp :
    assert property (@(posedge clk) disable iff (!checked)
        event_valid[0] && event_valid[1] |-> event_stamp[0] == event_stamp[1]);
  end

  // Ordering of marks and events
  a_event_after_mark :
  assert property (@(posedge clk) disable iff (!checked) event_written |-> ref_valid_q);

  a_direct_mark_with_event :
  assert property (@(posedge clk) disable iff (!checked) direct_written |-> take_first && need_mark);

  a_one_mark :
  assert property (@(posedge clk) disable iff (!checked) !(mark_front_q && mark_mid_q));

  a_mid_mark_between_events :
  assert property (@(posedge clk) disable iff (!checked) mark_mid_q |-> out_valid_q && held_valid_q);

  a_held_behind_out :
  assert property (@(posedge clk) disable iff (!checked) held_valid_q |-> out_valid_q);

  a_reference_pinned :
  assert property (@(posedge clk) disable iff (!checked) left_mark |-> !ref_load);

  a_watermark_only_idle :
  assert property (@(posedge clk) disable iff (!checked)
      write_watermark |-> wr_level < LevelWidth'(MarksQueued) && !out_valid_q && !held_valid_q);

  a_loss_pending :
  assert property (@(posedge clk) disable iff (!checked) loss_pending_q == (loss_q != '0));

  a_mark_then_written :
  assert property (@(posedge clk) disable iff (!checked)
      mark_front_q && !wr_full && !port_reset |-> wr_en);
`endif

endmodule
