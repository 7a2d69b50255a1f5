// Two-step completion FIFO of one port, read in place
//
// Entries keep the frame ID and the capture as the ports take it (epoch,
// 10-bit seconds, nanoseconds, sub-nanoseconds), and the host reads the head
// entry where it lies. The register block arms the read and gives the pop.
module elt_regs_ts_fifo
  import elt_pkg::*;
#(
  parameter int unsigned Depth = 4,
  parameter int unsigned LevelWidth = 5
) (
  input logic clk,
  input logic rst_n,

  // Completions from the merger
  input  logic                            push,
  input  logic         [FrameIdWidth-1:0] push_frame_id,
  input  elt_capture_t                    push_capture,
  output logic                            accepted,
  output logic                            dropped,

  // Host side
  input  logic                            pop,
  input  logic                            overflow_clear,
  output logic         [FrameIdWidth-1:0] head_frame_id,
  output logic                            head_valid,
  output elt_capture_t                    head_capture,
  output logic         [  LevelWidth-1:0] level,
  output logic                            overflow
);

  // Pointers carry one wrap bit above the slot index, so the level is their
  // difference
  localparam int unsigned SlotWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PointerWidth = SlotWidth + 1;
  localparam logic [PointerWidth-1:0] FullLevel = PointerWidth'(Depth);

  typedef struct packed {
    logic [FrameIdWidth-1:0] frame_id;
    elt_capture_t            capture;
  } entry_t;

  entry_t                    entry_mem   [Depth];
  entry_t                    head;

  logic   [PointerWidth-1:0] write_ptr_q;
  logic   [PointerWidth-1:0] read_ptr_q;
  logic   [PointerWidth-1:0] level_q;
  logic                      overflow_q;

  logic                      empty;
  logic                      full;
  logic                      do_pop;

  assign level_q = write_ptr_q - read_ptr_q;
  assign empty = (level_q == '0);
  assign full = (level_q == FullLevel);

  // A pop frees the head in the same cycle, so a push into a full FIFO is
  // still taken when the host finishes a read at that moment.
  assign do_pop = pop & ~empty;
  assign accepted = push & (~full | do_pop);
  assign dropped = push & full & ~do_pop;

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (accepted) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // Entries, one clock gate each
  //
  // The library's flip-flops have only an inverted output, so the entries
  // hold the complement. The inverters then sit once on the push data
  // instead of on every stored bit.
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    localparam logic [SlotWidth-1:0] Slot = SlotWidth'(i);

    logic   entry_clk;
    entry_t entry_q;

    elt_clock_gate u_gate (
      .clk        (clk),
      .enable     (accepted && write_ptr_q[SlotWidth-1:0] == Slot),
      .test_enable(1'b0),
      .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= ~{push_frame_id, push_capture};
    end

    assign entry_mem[i] = ~entry_q;
  end

  // Only the frame ID is masked when empty. The capture is read only while
  // armed, which needs a head, so it is left unmasked.
  assign head = entry_mem[read_ptr_q[SlotWidth-1:0]];

  // Sticky overflow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= (overflow_q & ~overflow_clear) | dropped;
    end
  end

  assign head_frame_id = empty ? '0 : head.frame_id;
  assign head_capture = head.capture;
  assign head_valid = ~empty;
  assign level = LevelWidth'(level_q);
  assign overflow = overflow_q;

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2 && Depth < (1 << LevelWidth) && (Depth & (Depth - 1)) == 0)
    else
      $error("elt_regs_ts_fifo: Depth %0d is not a power of two that fits the level field", Depth);
  end

  property p_level_bounded;
    @(posedge clk) disable iff (!rst_n) level_q <= FullLevel;
  endproperty
  assert property (p_level_bounded);

  property p_full_drops_push;
    @(posedge clk) disable iff (!rst_n) push && full && !do_pop |-> dropped && !accepted;
  endproperty
  assert property (p_full_drops_push);

  property p_level_tracks;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> level_q == $past(
        level_q
    ) + PointerWidth'($past(
        accepted
    )) - PointerWidth'($past(
        do_pop
    ));
  endproperty
  assert property (p_level_tracks);

  property p_pointer_distance;
    @(posedge clk) disable iff (!rst_n)
      (level_q == '0 || level_q == FullLevel) |->
        write_ptr_q[SlotWidth-1:0] == read_ptr_q[SlotWidth-1:0];
  endproperty
  assert property (p_pointer_distance);

  property p_overflow_sticky;
    @(posedge clk) disable iff (!rst_n) overflow_q && !overflow_clear |=> overflow_q;
  endproperty
  assert property (p_overflow_sticky);

  property p_pop_not_empty;
    @(posedge clk) disable iff (!rst_n) pop |-> !empty;
  endproperty
  assert property (p_pop_not_empty);
`endif

endmodule
