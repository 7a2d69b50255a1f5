// Read side of an RX event stream
//
// RX entries carry their capture whole, so an event moves from the FIFO into the stream
// head as it is and needs no rebuild. Marks and loss entries are taken as soon as they
// arrive, also while the head waits, and the base follows every entry taken. The next
// possible time (the head's capture, or the base without a head) has its own register,
// which the pre-merge compares directly. An event from a dead epoch, or any event while
// the port is closed, is dropped and counted before it meets a comparator, and an entry
// from a dead epoch leaves the base and the next time as they were.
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

  elt_capture_t    base_q;
  elt_capture_t    next_q;
  elt_rx_payload_t head_payload_q;
  logic            base_valid;

  always_comb begin
    head                = '0;
    head.kind           = KindRxPtp;
    head.unlocked       = !head_payload_q.locked;
    head.key            = next_q;
    head.payload[31:28] = head_payload_q.msg_type;
    head.payload[23:16] = head_payload_q.domain;
    head.payload[15:0]  = head_payload_q.sequence_id;
  end

  // Entry take. A restart waits at the FIFO head until the port has closed its old life.
  logic head_drop;
  logic head_free;
  logic take_mark;
  logic take_event;
  logic drop_event;
  logic take_loss;
  logic entry_live;
  logic base_load;

  assign restart_waiting = rd_valid && rd_data.tag == TagRestart && open;
  assign head_live = epoch_live(next_q.epoch, cur_epoch, step_pending);
  assign head_drop = head_valid && (!head_live || !open);
  assign head_free = !head_valid || head_take || head_drop;

  // An event from a dead epoch is dropped as it leaves the FIFO and needs no free head
  assign entry_live = epoch_live(rd_data.capture.epoch, cur_epoch, step_pending);
  assign take_mark = rd_valid && !hold && !restart_waiting &&
                     (rd_data.tag == TagMark || rd_data.tag == TagRestart);
  assign take_event = rd_valid && !hold && rd_data.tag == TagEvent && open && entry_live &&
                      head_free;
  assign drop_event = rd_valid && !hold && rd_data.tag == TagEvent && (!open || !entry_live);
  assign take_loss = rd_valid && !hold && rd_data.tag == TagLoss;
  assign rd_en = take_mark || take_event || drop_event || take_loss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_valid <= 1'b0;
      head_valid <= 1'b0;
    end else begin
      if (base_load) begin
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
  // this cycle.
  logic mark_behind;
  logic next_load;
  logic base_clk;
  logic next_clk;
  logic head_clk;

  // A watermark below the base is read but not used. The RX frontier at the port can fall
  // back to an old SOF copy for a cycle, and the release check, which sees frontiers two
  // cycles late, needs frontiers that never go back.
  assign mark_behind = base_valid && rd_data.tag == TagMark && capture_before(
      rd_data.capture, base_q
  );
  // A restart is loaded whatever its epoch, because it arrives with the port closed and
  // it is what makes the base valid after a reset
  assign base_load = (take_mark && !mark_behind && (entry_live || rd_data.tag == TagRestart)) ||
                     take_event || (drop_event && entry_live);
  assign next_load = head_free && (base_load || head_valid);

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
    base_q <= rd_data.capture;
  end

  always_ff @(posedge next_clk) begin
    next_q <= base_load ? rd_data.capture : base_q;
  end

  always_ff @(posedge head_clk) begin
    head_payload_q <= rd_data.payload;
  end

  // The pre-merge reads the frontier only while the head is empty, where it equals the
  // next time, so both outputs come from that one register
  assign frontier_valid = base_valid;
  assign frontier = next_q;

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
      head
  ));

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

  a_next_is_base :
  assert property (@(posedge clk) disable iff (!rst_n) base_valid && !head_valid |-> next_q == base_q);

  // Stream invariants
  a_restart_not_taken_open :
  assert property (@(posedge clk) disable iff (!rst_n) restart_waiting |-> !rd_en);
`endif

endmodule
