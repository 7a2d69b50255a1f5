// Read side of an RX event stream
//
// RX entries carry their capture whole, so an event moves from the FIFO into the stream
// head as it is and needs no rebuild. Marks and loss entries are taken as soon as they
// arrive, also while the head waits, and the frontier follows every entry taken. An
// event from a dead epoch, or any event while the port is closed, is dropped and counted
// before it meets a comparator.
module elt_merger_rx_reader
  import elt_pkg::*;
  import elt_merger_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event FIFO
    input  logic          rd_valid,
    input  elt_rx_entry_t rd_data,
    output logic          rd_en,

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

  typedef struct packed {
    elt_rx_payload_t payload;
    elt_capture_t    capture;
  } head_entry_t;

  head_entry_t head_q;

  always_comb begin
    head                = '0;
    head.kind           = KindRxPtp;
    head.unlocked       = !head_q.payload.locked;
    head.key            = head_q.capture;
    head.payload[31:28] = head_q.payload.msg_type;
    head.payload[23:16] = head_q.payload.domain;
    head.payload[15:0]  = head_q.payload.sequence_id;
  end

  // Entry take. A restart waits at the FIFO head until the port has closed its old life.
  logic head_drop;
  logic head_free;
  logic take_mark;
  logic take_event;
  logic drop_event;
  logic take_loss;

  assign restart_waiting = rd_valid && rd_data.tag == TagRestart && open;
  assign head_live = epoch_live(head_q.capture.epoch, cur_epoch, step_pending);
  assign head_drop = head_valid && (!head_live || !open);
  assign head_free = !head_valid || head_take || head_drop;

  assign take_mark = rd_valid && !hold && !restart_waiting &&
                     (rd_data.tag == TagMark || rd_data.tag == TagRestart);
  assign take_event = rd_valid && !hold && rd_data.tag == TagEvent && open && head_free;
  assign drop_event = rd_valid && !hold && rd_data.tag == TagEvent && !open;
  assign take_loss = rd_valid && !hold && rd_data.tag == TagLoss;
  assign rd_en = take_mark || take_event || drop_event || take_loss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_valid <= 1'b0;
      head_valid     <= 1'b0;
    end else begin
      if (take_mark || take_event || drop_event) begin
        frontier_valid <= 1'b1;
      end

      if (take_event) begin
        head_valid <= 1'b1;
      end else if (head_free) begin
        head_valid <= 1'b0;
      end
    end
  end

  // Head and frontier behind clock gates, with no reset: the valid bits cover them
  logic frontier_clk;
  logic head_clk;

  elt_clock_gate u_frontier_gate (
      .clk        (clk),
      .enable     (take_mark || take_event || drop_event),
      .test_enable(1'b0),
      .gated_clk  (frontier_clk)
  );

  elt_clock_gate u_head_gate (
      .clk        (clk),
      .enable     (take_event),
      .test_enable(1'b0),
      .gated_clk  (head_clk)
  );

  always_ff @(posedge frontier_clk) begin
    frontier <= rd_data.capture;
  end

  always_ff @(posedge head_clk) begin
    head_q <= '{payload: rd_data.payload, capture: rd_data.capture};
  end

  assign lost_inc = (take_loss ? {1'b0, rd_data.capture[EntryLossWidth-1:0]} : '0) +
                    (EntryLossWidth + 1)'(head_drop) + (EntryLossWidth + 1)'(drop_event);

`ifndef SYNTHESIS
  // Handshakes
  a_take_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_valid);

  a_head_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> head_valid && head_live);

  a_take_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_take && head_drop));

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !head_free |=> head_valid && $stable(
      head_q
  ));

  // Stream invariants
  a_restart_not_taken_open :
  assert property (@(posedge clk) disable iff (!rst_n) restart_waiting |-> !rd_en);
`endif

endmodule
