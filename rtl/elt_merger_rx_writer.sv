// Port-side writer of an RX event stream
//
// An RX stream has at most one event per frame, so we write each event whole, capture
// and payload, to the FIFO in the cycle it arrives, with no delta coding and no register
// stage. An idle stream writes its frontier as a mark once its FIFO holds no event, and
// events that find no room are counted and reported in a loss entry.
module elt_merger_rx_writer
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter  int unsigned IdleCycles  = 2,
    parameter  int unsigned FifoDepth   = 4,
    parameter  int unsigned MarksQueued = 3,
    localparam int unsigned LevelWidth  = $clog2(FifoDepth) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic port_reset,

    // Event and frontier
    input logic            event_valid,
    input elt_capture_t    event_stamp,
    input elt_rx_payload_t event_payload,
    input elt_capture_t    frontier,

    // FIFO write side
    output logic                           wr_en,
    output elt_rx_entry_t                  wr_data,
    input  logic                           wr_full,
    input  logic          [LevelWidth-1:0] wr_level
);

  localparam int unsigned IdleWidth = $clog2(IdleCycles);
  localparam logic [EntryLossWidth-1:0] LossMax = '1;

  logic                      restart_q;
  logic [EntryLossWidth-1:0] loss_q;
  logic [     IdleWidth-1:0] idle_q;
  logic [    LevelWidth-1:0] tail_marks_q;

  // Entry choice: the restart mark first after a reset, then an event, then a loss
  // entry, then a watermark
  logic                      write_ok;
  logic                      loss_pending;
  logic                      marks_only;
  logic                      idle_done;
  logic                      write_restart;
  logic                      write_event;
  logic                      write_loss;
  logic                      write_mark;

  assign write_ok = !port_reset && !wr_full;
  assign loss_pending = loss_q != '0;
  assign marks_only = wr_level <= tail_marks_q && wr_level < LevelWidth'(MarksQueued);
  assign idle_done = idle_q == IdleWidth'(IdleCycles - 1);

  assign write_restart = write_ok && restart_q;
  assign write_event = write_ok && !restart_q && event_valid;
  assign write_loss = write_ok && !restart_q && !event_valid && loss_pending;
  assign write_mark = write_ok && !restart_q && !event_valid && !loss_pending && idle_done &&
                      marks_only;
  assign wr_en = write_restart || write_event || write_loss || write_mark;

  // The restart takes the event's time when one arrives with it. That event is counted
  // as lost, as the reader would, since the port is closed until the restart is read.
  always_comb begin
    wr_data         = '0;
    wr_data.payload = event_payload;
    wr_data.capture = event_valid ? event_stamp : frontier;
    if (write_restart) begin
      wr_data.tag = TagRestart;
    end else if (write_event) begin
      wr_data.tag = TagEvent;
    end else if (write_loss) begin
      wr_data.tag     = TagLoss;
      wr_data.capture = elt_capture_t'(CaptureWidth'(loss_q));
    end else begin
      wr_data.tag = TagMark;
    end
  end

  // Losses, saturating
  logic                      dropped;
  logic [EntryLossWidth-1:0] loss_base;
  logic [  EntryLossWidth:0] loss_sum;

  assign dropped   = event_valid && !write_event;
  assign loss_base = write_loss ? '0 : loss_q;
  assign loss_sum  = {1'b0, loss_base} + (EntryLossWidth + 1)'(dropped);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q    <= 1'b1;
      loss_q       <= '0;
      idle_q       <= '0;
      tail_marks_q <= '0;
    end else begin
      loss_q <= loss_sum[EntryLossWidth] ? LossMax : loss_sum[EntryLossWidth-1:0];

      if (port_reset) begin
        restart_q <= 1'b1;
      end else if (write_restart) begin
        restart_q <= 1'b0;
      end

      // Marks written since the last event or loss entry
      if (write_event || write_loss) begin
        tail_marks_q <= '0;
      end else if ((write_restart || write_mark) && tail_marks_q != '1) begin
        tail_marks_q <= tail_marks_q + 1'b1;
      end

      if (event_valid || wr_en || port_reset) begin
        idle_q <= '0;
      end else if (!idle_done) begin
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

  // Handshake
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!checked) wr_en |-> !wr_full);

  a_no_write_in_port_reset :
  assert property (@(posedge clk) disable iff (!checked) port_reset |-> !wr_en);

  a_write_known :
  assert property (@(posedge clk) disable iff (!checked) wr_en |-> !$isunknown(wr_data.tag));

  // Stream invariants
  a_one_entry :
  assert property (@(posedge clk) disable iff (!checked) $onehot0(
      {write_restart, write_event, write_loss, write_mark}
  ));

  a_watermark_only_marks :
  assert property (@(posedge clk) disable iff (!checked)
      write_mark |-> wr_level < LevelWidth'(MarksQueued));
`endif

endmodule
