// Port-side writer of one event stream
//
// Events pass a small skid queue and enter the event FIFO one per port cycle as deltas
// from the previous entry. A mark with the full capture is written first whenever a delta
// cannot be used, and an idle stream writes its frontier as a mark once its FIFO has
// drained. Events that find the skid full, or are still in it at a port reset, are counted
// and reported in a loss entry.
module elt_merger_writer
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned EventPayloadWidth = TxPayloadWidth,
    parameter int unsigned SkidDepth = 3,
    parameter int unsigned IdleCycles = 4,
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
    input  logic                  wr_empty
);

  localparam int unsigned CountWidth = $clog2(SkidDepth + 1);
  localparam int unsigned IndexWidth = (SkidDepth > 1) ? $clog2(SkidDepth) : 1;
  localparam int unsigned IdleWidth = $clog2(IdleCycles + 1);
  localparam logic [EntryLossWidth-1:0] LossMax = '1;

  typedef struct packed {
    elt_capture_t                 stamp;
    logic [EventPayloadWidth-1:0] payload;
  } skid_t;

  function automatic logic [IndexWidth-1:0] next_index(logic [IndexWidth-1:0] index);
    return (index == IndexWidth'(SkidDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  // Skid queue, reference and frontier
  skid_t        [     SkidDepth-1:0] skid_q;
  logic         [    IndexWidth-1:0] skid_head_q;
  logic         [    IndexWidth-1:0] skid_tail_q;
  logic         [    CountWidth-1:0] skid_count_q;
  elt_capture_t                      frontier_q;
  elt_capture_t                      ref_q;
  logic                              ref_valid_q;
  logic         [EntryLossWidth-1:0] loss_q;
  logic         [     IdleWidth-1:0] idle_q;

  skid_t                             head;
  logic                              head_valid;

  assign head       = skid_q[skid_head_q];
  assign head_valid = skid_count_q != '0;

  // Delta from the reference. Both candidates are formed in parallel, so the second
  // rollover adds no adder in series.
  logic               same_sec;
  logic               next_sec;
  logic [FineWidth:0] same_delta;
  logic [FineWidth:0] next_delta;
  logic [FineWidth:0] fine_delta;
  logic               delta_fits;
  logic               need_mark;

  always_comb begin
    same_sec = head.stamp.sec == ref_q.sec;
    next_sec = head.stamp.sec == ref_q.sec + 1'b1;
    same_delta = {1'b0, head.stamp.ns, head.stamp.subns} - {1'b0, ref_q.ns, ref_q.subns};
    next_delta = {1'b0, head.stamp.ns, head.stamp.subns} + {1'b0, FinePerSec} -
                 {1'b0, ref_q.ns, ref_q.subns};
    fine_delta = next_sec ? next_delta : same_delta;
    delta_fits = (same_sec || next_sec) && fine_delta[FineWidth:EntryDeltaWidth] == '0;
    need_mark = !ref_valid_q || head.stamp.epoch != ref_q.epoch || !delta_fits;
  end

  // Entry choice: loss, then events, then an idle mark
  logic write_loss;
  logic write_head;
  logic write_event;
  logic write_base;
  logic write_watermark;
  logic frontier_ahead;

  assign frontier_ahead = !ref_valid_q || capture_before(ref_q, frontier_q);
  assign write_loss = !port_reset && loss_q != '0 && !wr_full;
  assign write_head = !port_reset && !write_loss && head_valid && !wr_full;
  assign write_event = write_head && !need_mark;
  assign write_base = write_head && need_mark;
  assign write_watermark = !port_reset && !write_loss && !head_valid && event_valid == '0 &&
                           idle_q == IdleCycles[IdleWidth-1:0] && wr_empty && !wr_full &&
                           frontier_ahead;

  assign wr_en = write_loss || write_head || write_watermark;

  always_comb begin
    wr_data = '0;
    if (write_loss) begin
      wr_data[EntryWidth-1-:EntryTagWidth] = TagLoss;
      wr_data[EntryLossWidth-1:0]          = loss_q;
    end else if (write_event) begin
      wr_data[EntryWidth-1-:EntryTagWidth]        = TagEvent;
      wr_data[EntryDeltaWidth-1:0]                = fine_delta[EntryDeltaWidth-1:0];
      wr_data[EntryDeltaWidth+:EventPayloadWidth] = head.payload;
    end else if (write_base) begin
      wr_data[EntryWidth-1-:EntryTagWidth] = ref_valid_q ? TagMark : TagRestart;
      wr_data[CaptureWidth-1:0]            = head.stamp;
    end else begin
      wr_data[EntryWidth-1-:EntryTagWidth] = ref_valid_q ? TagMark : TagRestart;
      wr_data[CaptureWidth-1:0]            = frontier_q;
    end
  end

  // Skid update: lanes append in order behind the head. Room is judged without this
  // cycle's pop, which keeps the delta check out of the storage enables.
  logic [     Lanes-1:0] lane_accept;
  logic [     Lanes-1:0] lane_dropped;
  logic [CountWidth-1:0] count_room;
  logic [CountWidth-1:0] count_next;

  always_comb begin
    count_room   = skid_count_q;
    lane_accept  = '0;
    lane_dropped = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (event_valid[lane]) begin
        if (!port_reset && count_room < CountWidth'(SkidDepth)) begin
          lane_accept[lane] = 1'b1;
          count_room        = count_room + 1'b1;
        end else begin
          lane_dropped[lane] = 1'b1;
        end
      end
    end
    count_next = count_room - CountWidth'(write_event);
  end

  // Skid storage, written at the tail
  logic [     Lanes-1:0][IndexWidth-1:0] lane_index;
  logic [IndexWidth-1:0]                 tail_next;

  always_comb begin
    tail_next = skid_tail_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_index[lane] = tail_next;
      if (lane_accept[lane]) begin
        tail_next = next_index(tail_next);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_accept[lane]) begin
        skid_q[lane_index[lane]] <= '{stamp: event_stamp[lane], payload: event_payload[lane]};
      end
    end
  end

  // Losses, saturating. A port reset empties the skid into the count.
  logic [EntryLossWidth-1:0] loss_base;
  logic [  EntryLossWidth:0] loss_sum;

  always_comb begin
    loss_base = write_loss ? '0 : loss_q;
    loss_sum  = {1'b0, loss_base} + (EntryLossWidth + 1)'($countones(lane_dropped));
    if (port_reset) begin
      loss_sum = loss_sum + (EntryLossWidth + 1)'(skid_count_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_head_q  <= '0;
      skid_tail_q  <= '0;
      skid_count_q <= '0;
      frontier_q   <= '0;
      ref_q        <= '0;
      ref_valid_q  <= 1'b0;
      loss_q       <= '0;
      idle_q       <= '0;
    end else begin
      frontier_q <= frontier;
      loss_q     <= loss_sum[EntryLossWidth] ? LossMax : loss_sum[EntryLossWidth-1:0];

      if (port_reset) begin
        skid_head_q  <= '0;
        skid_tail_q  <= '0;
        skid_count_q <= '0;
      end else begin
        skid_count_q <= count_next;
        if (write_event) begin
          skid_head_q <= next_index(skid_head_q);
        end
        skid_tail_q <= tail_next;
      end

      if (port_reset) begin
        ref_valid_q <= 1'b0;
      end else if (write_head) begin
        ref_q       <= head.stamp;
        ref_valid_q <= 1'b1;
      end else if (write_watermark) begin
        ref_q       <= frontier_q;
        ref_valid_q <= 1'b1;
      end

      if (port_reset || wr_en || head_valid || event_valid != '0) begin
        idle_q <= '0;
      end else if (idle_q != IdleCycles[IdleWidth-1:0]) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Handshake and queue checks
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !wr_full);

  a_no_write_in_port_reset :
  assert property (@(posedge clk) disable iff (!rst_n) port_reset |-> !wr_en);


  a_event_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) write_event |-> ref_valid_q);

  a_watermark_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) write_watermark |-> wr_empty && !head_valid);

  a_base_then_event :
  assert property (@(posedge clk) disable iff (!rst_n) write_base && !wr_full |=> head_valid);
`endif

endmodule
