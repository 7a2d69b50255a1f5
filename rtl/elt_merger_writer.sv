// Port-side writer of a port's TX and RX event streams
//
// Each stream has a write port of its own and takes one entry a cycle. The TX side keeps
// one held event for a decision and a SOF of one cycle, and writes the held event, then a
// new event, then a loss entry and last a watermark. Each entry carries its whole capture.
// An idle stream writes its frontier as a watermark once its FIFO holds no event, and
// events that find no room are counted into a loss entry.
module elt_merger_writer
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter bit HasRx = 1'b1,
    parameter int unsigned FifoDepth = 32,
    parameter int unsigned IdleCycles = 2,
    parameter int unsigned MarksQueued = 3,
    localparam int unsigned Streams = HasRx ? 2 : 1,
    localparam int unsigned LevelWidth = $clog2(FifoDepth) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic port_reset,

    // TX events, lane 0 first in time order
    input logic            [1:0] tx_valid,
    input elt_capture_t    [1:0] tx_stamp,
    input elt_tx_payload_t [1:0] tx_payload,
    input elt_capture_t          tx_frontier,

    // RX event
    input logic            rx_valid,
    input elt_capture_t    rx_stamp,
    input elt_rx_payload_t rx_payload,
    input elt_capture_t    rx_frontier,

    // FIFO write side, one port a stream
    output logic       [Streams-1:0]                 wr_en,
    output logic                                     wr_flush,
    output elt_entry_t [Streams-1:0]                 wr_data,
    input  logic       [Streams-1:0]                 wr_full,
    input  logic       [Streams-1:0][LevelWidth-1:0] wr_level
);

  localparam int unsigned IdleWidth = $clog2(IdleCycles);
  localparam int unsigned DropWidth = 2;
  localparam int unsigned TailWidth = $clog2(MarksQueued + 1);
  localparam logic [EntryLossWidth-1:0] LossMax = '1;

  typedef struct packed {
    elt_capture_t    stamp;
    elt_tx_payload_t payload;
  } tx_event_t;

  // Per-stream state
  logic      [Streams-1:0]                     restart_q;
  logic      [Streams-1:0][EntryLossWidth-1:0] loss_q;
  logic      [Streams-1:0][     IdleWidth-1:0] idle_q;
  logic      [Streams-1:0][     TailWidth-1:0] tail_marks_q;
  logic      [Streams-1:0]                     room;
  logic      [Streams-1:0]                     loss_pending;
  logic      [Streams-1:0]                     marks_only;
  logic      [Streams-1:0]                     idle_done;
  logic      [Streams-1:0]                     loss_ready;
  logic      [Streams-1:0]                     mark_ready;

  // TX hold
  logic                                        held_valid_q;
  tx_event_t                                   held_q;

  for (genvar s = 0; s < Streams; s++) begin : g_stream_state
    assign room[s] = !port_reset && !wr_full[s];
    assign loss_pending[s] = loss_q[s] != '0;
    assign marks_only[s] = wr_level[s] <= LevelWidth'(tail_marks_q[s]) &&
                           wr_level[s] < LevelWidth'(MarksQueued);
    assign idle_done[s] = idle_q[s] == IdleWidth'(IdleCycles - 1);
    assign loss_ready[s] = room[s] && loss_pending[s];
  end

  // TX arrivals. The first lane's stamp serves both lanes, which the TX stamp unit
  // guarantees by stamping a decision and a SOF of one cycle alike.
  logic      first_valid;
  logic      second_valid;
  tx_event_t first_event;

  assign first_valid = tx_valid[0] || tx_valid[1];
  assign second_valid = tx_valid[0] && tx_valid[1];
  assign first_event = '{
          stamp: tx_valid[0] ? tx_stamp[0] : tx_stamp[1],
          payload: tx_valid[0] ? tx_payload[0] : tx_payload[1]
      };

  // TX writes. The held event was taken before any port reset, so it is still written
  // ahead of the stream's restart, in the reset or after it.
  logic write_tx_restart;
  logic write_held;
  logic write_first;
  logic write_tx_loss;
  logic write_tx_mark;
  logic tx_slot;

  assign write_held = !wr_full[StreamTx] && held_valid_q;
  assign write_tx_restart = room[StreamTx] && restart_q[StreamTx] && !held_valid_q;
  assign write_first = room[StreamTx] && !restart_q[StreamTx] && !held_valid_q && first_valid;
  assign tx_slot = write_tx_restart || write_held || write_first;
  assign mark_ready[StreamTx] = room[StreamTx] && !restart_q[StreamTx] && !held_valid_q &&
                                !first_valid && idle_done[StreamTx] && marks_only[StreamTx] &&
                                !loss_pending[StreamTx];
  assign write_tx_loss = !tx_slot && loss_ready[StreamTx];
  assign write_tx_mark = mark_ready[StreamTx];

  assign wr_en[StreamTx] = tx_slot || loss_ready[StreamTx] || mark_ready[StreamTx];
  assign wr_flush = port_reset && write_held;

  // TX entry. Restarts, loss entries and marks carry whatever payload is on the lanes,
  // because the reader looks at a payload only in an event.
  always_comb begin
    wr_data[StreamTx] = '0;
    if (held_valid_q) begin
      wr_data[StreamTx].tag     = TagEvent;
      wr_data[StreamTx].capture = held_q.stamp;
      wr_data[StreamTx].payload = EntryPayloadWidth'(held_q.payload);
    end else begin
      wr_data[StreamTx].payload = EntryPayloadWidth'(first_event.payload);
      if (restart_q[StreamTx]) begin
        wr_data[StreamTx].tag     = TagRestart;
        wr_data[StreamTx].capture = tx_frontier;
      end else if (first_valid) begin
        wr_data[StreamTx].tag     = TagEvent;
        wr_data[StreamTx].capture = first_event.stamp;
      end else if (loss_pending[StreamTx]) begin
        wr_data[StreamTx].tag     = TagLoss;
        wr_data[StreamTx].capture = elt_capture_t'(CaptureWidth'(loss_q[StreamTx]));
      end else begin
        wr_data[StreamTx].tag     = TagMark;
        wr_data[StreamTx].capture = tx_frontier;
      end
    end
  end

  // RX writes. An RX event with no room is counted, because the next one is a frame away
  // and the stream has rows of its own.
  logic write_rx_restart;
  logic write_rx;
  logic write_rx_loss;
  logic write_rx_mark;

  if (HasRx) begin : g_rx_write
    assign write_rx_restart = room[StreamRx] && restart_q[StreamRx];
    assign write_rx = room[StreamRx] && !restart_q[StreamRx] && rx_valid;
    assign mark_ready[StreamRx] = room[StreamRx] && !restart_q[StreamRx] && !rx_valid &&
                                  idle_done[StreamRx] && marks_only[StreamRx] &&
                                  !loss_pending[StreamRx];
    assign write_rx_loss = !write_rx_restart && !write_rx && loss_ready[StreamRx];
    assign write_rx_mark = mark_ready[StreamRx];

    assign wr_en[StreamRx] = write_rx_restart || write_rx || loss_ready[StreamRx] ||
                             mark_ready[StreamRx];

    always_comb begin
      wr_data[StreamRx]         = '0;
      wr_data[StreamRx].payload = EntryPayloadWidth'(rx_payload);
      if (restart_q[StreamRx]) begin
        wr_data[StreamRx].tag     = TagRestart;
        wr_data[StreamRx].capture = rx_frontier;
      end else if (rx_valid) begin
        wr_data[StreamRx].tag     = TagEvent;
        wr_data[StreamRx].capture = rx_stamp;
      end else if (loss_pending[StreamRx]) begin
        wr_data[StreamRx].tag     = TagLoss;
        wr_data[StreamRx].capture = elt_capture_t'(CaptureWidth'(loss_q[StreamRx]));
      end else begin
        wr_data[StreamRx].tag     = TagMark;
        wr_data[StreamRx].capture = rx_frontier;
      end
    end
  end else begin : g_no_rx_write
    logic unused_rx;

    assign write_rx_restart = 1'b0;
    assign write_rx         = 1'b0;
    assign write_rx_loss    = 1'b0;
    assign write_rx_mark    = 1'b0;
    assign unused_rx        = ^{rx_valid, rx_stamp, rx_payload, rx_frontier};
  end

  // TX hold. A held event leaves when the port writes it, and then a new first event may
  // take its place. A second event of a cycle needs the first written at once.
  logic held_load;
  logic take_first_to_held;
  logic take_second;
  logic held_next;
  logic held_clk;

  assign take_first_to_held = !port_reset && first_valid && !restart_q[StreamTx] &&
                              !write_first && (!held_valid_q || write_held);
  assign take_second = !port_reset && second_valid && write_first;
  assign held_load = take_first_to_held || take_second;
  assign held_next = (held_valid_q && !write_held) || held_load;

  elt_clock_gate u_held_gate (
      .clk        (clk),
      .enable     (held_load),
      .test_enable(1'b0),
      .gated_clk  (held_clk)
  );

  // A second event shares the first lane's stamp, so only the payload is chosen here
  always_ff @(posedge held_clk) begin
    held_q.stamp   <= first_event.stamp;
    held_q.payload <= tx_valid[0] && !take_second ? tx_payload[0] : tx_payload[1];
  end

  // Drops. Two-step captures go without a count, because a gap record counts log
  // records only.
  logic [Streams-1:0][DropWidth-1:0] dropped;

  always_comb begin
    dropped = '0;
    dropped[StreamTx] = DropWidth'(first_valid && !write_first && !take_first_to_held &&
                                   !first_event.payload.two_step) +
                        DropWidth'(second_valid && !take_second && !tx_payload[1].two_step);
    if (HasRx) begin
      dropped[Streams-1] = DropWidth'(rx_valid && !write_rx);
    end
  end

  // Per-stream control
  logic [Streams-1:0] loss_written;
  logic [Streams-1:0] event_written;
  logic [Streams-1:0] mark_written;
  logic [Streams-1:0] stream_active;

  assign loss_written[StreamTx]  = write_tx_loss;
  assign event_written[StreamTx] = write_held || write_first;
  assign mark_written[StreamTx]  = write_tx_restart || write_tx_mark;
  assign stream_active[StreamTx] = first_valid || held_valid_q;

  if (HasRx) begin : g_rx_control
    assign loss_written[StreamRx]  = write_rx_loss;
    assign event_written[StreamRx] = write_rx;
    assign mark_written[StreamRx]  = write_rx_restart || write_rx_mark;
    assign stream_active[StreamRx] = rx_valid;
  end

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    logic [  EntryLossWidth:0] plus_one;
    logic [  EntryLossWidth:0] plus_two;
    logic [EntryLossWidth-1:0] loss_next;

    // Both increments come from the register alone, so the late write and drop decisions
    // only select. An adder behind them missed the port clock.
    assign plus_one = {1'b0, loss_q[s]} + (EntryLossWidth + 1)'(1);
    assign plus_two = {1'b0, loss_q[s]} + (EntryLossWidth + 1)'(2);

    always_comb begin
      if (loss_written[s]) begin
        loss_next = EntryLossWidth'(dropped[s]);
      end else if (dropped[s] == '0) begin
        loss_next = loss_q[s];
      end else if (dropped[s] == DropWidth'(1)) begin
        loss_next = plus_one[EntryLossWidth] ? LossMax : plus_one[EntryLossWidth-1:0];
      end else begin
        loss_next = plus_two[EntryLossWidth] ? LossMax : plus_two[EntryLossWidth-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restart_q[s]    <= 1'b1;
        loss_q[s]       <= '0;
        idle_q[s]       <= '0;
        tail_marks_q[s] <= '0;
      end else begin
        loss_q[s] <= loss_next;

        if (port_reset) begin
          restart_q[s] <= 1'b1;
        end else if (mark_written[s] && restart_q[s]) begin
          restart_q[s] <= 1'b0;
        end

        // Marks written since the last event or loss entry. The count stops at the
        // queued limit, because a level at the limit allows no mark whatever the count.
        if (event_written[s] || loss_written[s]) begin
          tail_marks_q[s] <= '0;
        end else if (mark_written[s] && tail_marks_q[s] != TailWidth'(MarksQueued)) begin
          tail_marks_q[s] <= tail_marks_q[s] + 1'b1;
        end

        if (stream_active[s] || wr_en[s] || port_reset) begin
          idle_q[s] <= '0;
        end else if (!idle_done[s]) begin
          idle_q[s] <= idle_q[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= held_next;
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

  // Handshake
  for (genvar s = 0; s < Streams; s++) begin : g_check
    a_no_write_when_full :
    assert property (@(posedge clk) disable iff (!checked) wr_en[s] |-> !wr_full[s]);

    a_write_known :
    assert property (@(posedge clk) disable iff (!checked) wr_en[s] |-> !$isunknown(
        wr_data[s].tag
    ));

    a_watermark_only_marks :
    assert property (@(posedge clk) disable iff (!checked)
        mark_ready[s] |-> wr_level[s] < LevelWidth'(MarksQueued));
  end

  a_only_flush_in_port_reset :
  assert property (@(posedge clk) disable iff (!checked)
      port_reset && wr_en != '0 |-> write_held && wr_en == Streams'(1));

  a_lanes_one_stamp :
  assert property (@(posedge clk) disable iff (!checked)
      tx_valid[0] && tx_valid[1] |-> tx_stamp[0] == tx_stamp[1]);

  // Write order
  a_one_tx_entry :
  assert property (@(posedge clk) disable iff (!checked) $onehot0(
      {write_tx_restart, write_held, write_first, write_tx_loss, write_tx_mark}
  ));

  a_one_rx_entry :
  assert property (@(posedge clk) disable iff (!checked) $onehot0(
      {write_rx_restart, write_rx, write_rx_loss, write_rx_mark}
  ));

  a_enable_is_a_write :
  assert property (@(posedge clk) disable iff (!checked)
      wr_en[StreamTx] == (tx_slot || write_tx_loss || write_tx_mark) &&
      (!HasRx || wr_en[Streams-1] == (write_rx_restart || write_rx || write_rx_loss ||
                                      write_rx_mark)));

  a_tx_entry_matches :
  assert property (@(posedge clk) disable iff (!checked)
      wr_en[StreamTx] |-> wr_data[StreamTx].tag == (write_tx_restart ? TagRestart :
                                                    write_tx_loss ? TagLoss :
                                                    write_tx_mark ? TagMark : TagEvent));

  a_held_then_written :
  assert property (@(posedge clk) disable iff (!checked)
      held_valid_q && !wr_full[StreamTx] |-> wr_en[StreamTx]);
`endif

endmodule
