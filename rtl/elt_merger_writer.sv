// Port-side writer of a port's TX and RX event streams
//
// Both streams share one write port, which takes one entry a cycle, in the order held TX
// event, new TX event, RX event, then loss entries and watermarks. The TX side keeps one
// held event for a decision and a SOF of one cycle, and an RX event that finds the port
// taken waits in a register of its own. Each entry carries its whole capture. An idle
// stream writes its frontier as a watermark once its FIFO holds no event, and events that
// find no room are counted into a loss entry.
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

    // FIFO write side
    output logic                                     wr_en,
    output logic                                     wr_flush,
    output logic                                     wr_stream,
    output elt_entry_t                               wr_data,
    input  logic       [Streams-1:0]                 wr_full,
    input  logic       [Streams-1:0][LevelWidth-1:0] wr_level
);

  localparam int unsigned IdleWidth = $clog2(IdleCycles);
  localparam int unsigned DropWidth = 2;
  localparam int unsigned RxWaitLimit = 2;
  localparam int unsigned RxWaitWidth = 2;
  localparam logic [EntryLossWidth-1:0] LossMax = '1;

  typedef struct packed {
    elt_capture_t    stamp;
    elt_tx_payload_t payload;
  } tx_event_t;

  // Per-stream state
  logic            [    Streams-1:0]                     restart_q;
  logic            [    Streams-1:0][EntryLossWidth-1:0] loss_q;
  logic            [    Streams-1:0][     IdleWidth-1:0] idle_q;
  logic            [    Streams-1:0][    LevelWidth-1:0] tail_marks_q;
  logic            [    Streams-1:0]                     room;
  logic            [    Streams-1:0]                     loss_pending;
  logic            [    Streams-1:0]                     marks_only;
  logic            [    Streams-1:0]                     idle_done;
  elt_capture_t    [    Streams-1:0]                     frontier;

  // TX hold and RX register
  logic                                                  held_valid_q;
  tx_event_t                                             held_q;
  logic                                                  rx_valid_q;
  logic            [RxWaitWidth-1:0]                     rx_wait_q;
  elt_capture_t                                          rx_stamp_q;
  elt_rx_payload_t                                       rx_payload_q;

  assign frontier[StreamTx] = tx_frontier;

  for (genvar s = 0; s < Streams; s++) begin : g_stream_state
    assign room[s] = !port_reset && !wr_full[s];
    assign loss_pending[s] = loss_q[s] != '0;
    assign marks_only[s] = wr_level[s] <= tail_marks_q[s] && wr_level[s] < LevelWidth'(MarksQueued);
    assign idle_done[s] = idle_q[s] == IdleWidth'(IdleCycles - 1);
  end

  // TX arrivals. The first lane's stamp serves both lanes, which the TX stamp unit
  // guarantees by stamping a decision and a SOF of one cycle alike.
  logic      first_valid;
  logic      second_valid;
  tx_event_t first_event;
  tx_event_t second_event;

  assign first_valid = tx_valid[0] || tx_valid[1];
  assign second_valid = tx_valid[0] && tx_valid[1];
  assign first_event = '{
          stamp: tx_valid[0] ? tx_stamp[0] : tx_stamp[1],
          payload: tx_valid[0] ? tx_payload[0] : tx_payload[1]
      };
  assign second_event = '{stamp: tx_stamp[0], payload: tx_payload[1]};

  // Write port: the held TX event or the TX restart, else a new TX event, then the RX
  // event or the RX restart, then a loss entry and last a watermark
  logic tx_slot;
  logic write_tx_restart;
  logic write_held;
  logic write_first;
  logic write_rx_restart;
  logic write_rx;
  logic write_rx_now;
  logic write_tx_loss;
  logic write_rx_loss;
  logic write_tx_mark;
  logic write_rx_mark;
  logic tx_busy;

  // An RX event that has waited two cycles goes ahead of TX, so TX events in every
  // cycle cannot hold it back for as long as they last. It waits on while the hold is
  // full or a pair arrives, because the next RX event is a frame away, while a TX event
  // would be dropped at once. Judging the hold alone keeps the new TX events out of the
  // held write.
  logic tx_yield;

  // The held TX event and the waiting RX event were taken before any port reset, so they
  // are still written ahead of their stream's restart, in the reset or after it.
  assign write_held = !wr_full[StreamTx] && !tx_yield && held_valid_q;
  assign write_tx_restart = room[StreamTx] && !tx_yield && restart_q[StreamTx] && !held_valid_q;
  assign write_first = room[StreamTx] && !tx_yield && !restart_q[StreamTx] && !held_valid_q &&
                       first_valid;
  assign tx_slot = write_tx_restart || write_held || write_first;

  // Each write below is its own condition and the higher ones' readiness, not the higher
  // writes themselves, which keeps the chain flat. Whatever is ready leads to a write, so
  // the enable is the OR of the ready conditions.
  logic               rx_event_ready;
  logic [Streams-1:0] loss_ready;
  logic [Streams-1:0] mark_ready;

  assign loss_ready[StreamTx] = room[StreamTx] && loss_pending[StreamTx];
  assign mark_ready[StreamTx] = room[StreamTx] && !restart_q[StreamTx] && !held_valid_q &&
                                !first_valid && idle_done[StreamTx] && marks_only[StreamTx] &&
                                !loss_pending[StreamTx];

  if (HasRx) begin : g_rx_write
    logic tx_absorbs;

    assign write_rx_restart = !tx_slot && room[StreamRx] && restart_q[StreamRx] && !rx_valid_q;
    assign tx_absorbs = !held_valid_q && !second_valid;
    assign tx_yield = rx_valid_q && rx_wait_q == RxWaitWidth'(RxWaitLimit) && !wr_full[StreamRx] &&
                      tx_absorbs;
    assign write_rx = !tx_slot && !wr_full[StreamRx] && rx_valid_q;
    assign write_rx_now = !tx_slot && room[StreamRx] && !restart_q[StreamRx] && !rx_valid_q &&
                          rx_valid;
    assign rx_event_ready = (room[StreamRx] && restart_q[StreamRx] && !rx_valid_q) ||
                            (!wr_full[StreamRx] && rx_valid_q) ||
                            (room[StreamRx] && !restart_q[StreamRx] && !rx_valid_q && rx_valid);
    assign loss_ready[StreamRx] = room[StreamRx] && loss_pending[StreamRx];
    assign mark_ready[StreamRx] = room[StreamRx] && !restart_q[StreamRx] && !rx_valid_q &&
                                  !rx_valid && idle_done[StreamRx] && marks_only[StreamRx] &&
                                  !loss_pending[StreamRx];
    assign write_rx_loss = !tx_slot && !rx_event_ready && !loss_ready[StreamTx] &&
                           loss_ready[StreamRx];
    assign write_rx_mark = !tx_slot && !rx_event_ready && loss_ready == '0 &&
                           !mark_ready[StreamTx] && mark_ready[StreamRx];
    assign frontier[StreamRx] = rx_frontier;
  end else begin : g_no_rx_write
    assign tx_yield = 1'b0;
    assign write_rx_restart = 1'b0;
    assign write_rx = 1'b0;
    assign write_rx_now = 1'b0;
    assign rx_event_ready = 1'b0;
    assign write_rx_loss = 1'b0;
    assign write_rx_mark = 1'b0;
  end

  assign write_tx_loss = !tx_slot && !rx_event_ready && loss_ready[StreamTx];
  assign write_tx_mark = !tx_slot && !rx_event_ready && loss_ready == '0 && mark_ready[StreamTx];
  assign tx_busy = tx_slot || write_tx_loss || write_tx_mark;

  assign wr_en = tx_slot || rx_event_ready || loss_ready != '0 || mark_ready != '0;
  assign wr_flush = port_reset && wr_en;

  // Entry
  always_comb begin
    wr_data = '0;
    if (write_tx_restart) begin
      wr_data.tag     = TagRestart;
      wr_data.capture = tx_frontier;
    end else if (write_held) begin
      wr_data.tag     = TagEvent;
      wr_data.capture = held_q.stamp;
      wr_data.payload = EntryPayloadWidth'(held_q.payload);
    end else if (write_first) begin
      wr_data.tag     = TagEvent;
      wr_data.capture = first_event.stamp;
      wr_data.payload = EntryPayloadWidth'(first_event.payload);
    end else if (write_rx_restart) begin
      wr_data.tag     = TagRestart;
      wr_data.capture = frontier[Streams-1];
    end else if (write_rx) begin
      wr_data.tag     = TagEvent;
      wr_data.capture = rx_stamp_q;
      wr_data.payload = EntryPayloadWidth'(rx_payload_q);
    end else if (write_rx_now) begin
      wr_data.tag     = TagEvent;
      wr_data.capture = rx_stamp;
      wr_data.payload = EntryPayloadWidth'(rx_payload);
    end else if (write_tx_loss) begin
      wr_data.tag     = TagLoss;
      wr_data.capture = elt_capture_t'(CaptureWidth'(loss_q[StreamTx]));
    end else if (write_rx_loss) begin
      wr_data.tag     = TagLoss;
      wr_data.capture = elt_capture_t'(CaptureWidth'(loss_q[Streams-1]));
    end else begin
      // Only marks are left here, and a ready TX mark is the one written
      wr_data.tag     = TagMark;
      wr_data.capture = mark_ready[StreamTx] ? tx_frontier : frontier[Streams-1];
    end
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

  always_ff @(posedge held_clk) begin
    held_q <= take_second ? second_event : first_event;
  end

  // RX register: a new event replaces one written this cycle
  logic rx_take;
  logic rx_clk;

  if (HasRx) begin : g_rx_register
    assign rx_take = !port_reset && rx_valid && !restart_q[StreamRx] && !write_rx_now &&
                     (!rx_valid_q || write_rx);

    elt_clock_gate u_rx_gate (
        .clk        (clk),
        .enable     (rx_take),
        .test_enable(1'b0),
        .gated_clk  (rx_clk)
    );

    always_ff @(posedge rx_clk) begin
      rx_stamp_q   <= rx_stamp;
      rx_payload_q <= rx_payload;
    end
  end else begin : g_no_rx_register
    logic unused_rx;

    assign rx_take      = 1'b0;
    assign rx_clk       = 1'b0;
    assign rx_stamp_q   = '0;
    assign rx_payload_q = '0;
    assign unused_rx    = ^{rx_valid, rx_stamp, rx_payload, rx_frontier, rx_clk};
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
      dropped[Streams-1] = DropWidth'(rx_valid && !rx_take && !write_rx_now);
    end
  end

  // Per-stream control
  logic [Streams-1:0] loss_written;
  logic [Streams-1:0] event_written;
  logic [Streams-1:0] mark_written;
  logic [Streams-1:0] stream_busy;
  logic [Streams-1:0] stream_active;

  assign loss_written[StreamTx]  = write_tx_loss;
  assign event_written[StreamTx] = write_held || write_first;
  assign mark_written[StreamTx]  = write_tx_restart || write_tx_mark;
  assign stream_busy[StreamTx]   = tx_busy;
  assign stream_active[StreamTx] = first_valid || held_valid_q;

  if (HasRx) begin : g_rx_control
    assign loss_written[StreamRx]  = write_rx_loss;
    assign event_written[StreamRx] = write_rx || write_rx_now;
    assign mark_written[StreamRx]  = write_rx_restart || write_rx_mark;
    assign stream_busy[StreamRx]   = (!tx_slot && rx_event_ready) || write_rx_loss || write_rx_mark;
    assign stream_active[StreamRx] = rx_valid || rx_valid_q;
  end

  // The write goes to RX exactly when the RX stream writes
  assign wr_stream = HasRx && stream_busy[Streams-1];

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

        // Marks written since the last event or loss entry
        if (event_written[s] || loss_written[s]) begin
          tail_marks_q[s] <= '0;
        end else if (mark_written[s] && tail_marks_q[s] != '1) begin
          tail_marks_q[s] <= tail_marks_q[s] + 1'b1;
        end

        if (stream_active[s] || stream_busy[s] || port_reset) begin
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
      rx_valid_q   <= 1'b0;
      rx_wait_q    <= '0;
    end else begin
      held_valid_q <= held_next;
      rx_valid_q   <= HasRx && ((rx_valid_q && !write_rx) || rx_take);
      if (rx_take) begin
        rx_wait_q <= '0;
      end else if (rx_valid_q && rx_wait_q != RxWaitWidth'(RxWaitLimit)) begin
        rx_wait_q <= rx_wait_q + 1'b1;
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

  // Handshake
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!checked)
      wr_en |-> !wr_full[HasRx && wr_stream ? Streams - 1 : StreamTx]);

  a_only_flush_in_port_reset :
  assert property (@(posedge clk) disable iff (!checked)
      port_reset && wr_en |-> write_held || write_rx);

  a_write_known :
  assert property (@(posedge clk) disable iff (!checked) wr_en |-> !$isunknown(wr_data.tag));

  a_lanes_one_stamp :
  assert property (@(posedge clk) disable iff (!checked)
      tx_valid[0] && tx_valid[1] |-> tx_stamp[0] == tx_stamp[1]);

  // Write order
  a_one_entry :
  assert property (@(posedge clk) disable iff (!checked) $onehot0(
      {
        write_tx_restart,
        write_held,
        write_first,
        write_rx_restart,
        write_rx,
        write_rx_now,
        write_tx_loss,
        write_rx_loss,
        write_tx_mark,
        write_rx_mark
      }
  ));

  a_enable_is_a_write :
  assert property (@(posedge clk) disable iff (!checked) wr_en == (tx_busy || write_rx_restart ||
      write_rx || write_rx_now || write_rx_loss || write_rx_mark) && (wr_stream == !tx_busy || !wr_en));

  a_watermark_only_marks :
  assert property (@(posedge clk) disable iff (!checked)
      write_tx_mark |-> wr_level[StreamTx] < LevelWidth'(MarksQueued));

  a_held_then_written :
  assert property (@(posedge clk) disable iff (!checked)
      held_valid_q && !wr_full[StreamTx] && !tx_yield |-> wr_en && !wr_stream);
`endif

endmodule
