// Two-step completion FIFO of one port, with its read shadow
module elt_regs_ts_fifo
  import elt_pkg::*;
#(
  parameter int unsigned Depth = 8,
  parameter int unsigned LevelWidth = 5
) (
  input logic clk,
  input logic rst_n,

  // Completions from the merger
  input  logic                          push,
  input  logic       [FrameIdWidth-1:0] push_frame_id,
  input  elt_stamp_t                    push_stamp,
  output logic                          accepted,
  output logic                          dropped,

  // Host side
  input  logic                          pop,
  input  logic                          overflow_clear,
  output logic       [FrameIdWidth-1:0] head_frame_id,
  output logic       [  LevelWidth-1:0] level,
  output logic                          overflow,
  output logic                          shadow_valid,
  output elt_stamp_t                    shadow_stamp
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);
  localparam logic [LevelWidth-1:0] FullLevel = LevelWidth'(Depth);

  // Storage
  logic       [FrameIdWidth-1:0] frame_id_mem   [Depth];
  elt_stamp_t                    stamp_mem      [Depth];

  logic       [PointerWidth-1:0] write_ptr_q;
  logic       [PointerWidth-1:0] read_ptr_q;
  logic       [  LevelWidth-1:0] level_q;
  logic                          overflow_q;
  logic                          shadow_valid_q;
  elt_stamp_t                    shadow_stamp_q;

  logic                          empty;
  logic                          full;
  logic                          do_pop;

  assign empty = (level_q == '0);
  assign full = (level_q == FullLevel);

  // A pop frees the head in the same cycle, so a push into a full FIFO is
  // still taken when the host reads at that moment.
  assign do_pop = pop & ~empty;
  assign accepted = push & (~full | do_pop);
  assign dropped = push & full & ~do_pop;

  // Pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else begin
      if (accepted) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      if (accepted && !do_pop) begin
        level_q <= level_q + 1'b1;
      end else if (do_pop && !accepted) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // Entries, each written through its own clock gate instead of an enable
  // multiplexer, because the four FIFOs are most of the register block
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    localparam logic [PointerWidth-1:0] Slot = PointerWidth'(i);

    logic                          entry_clk;
    logic       [FrameIdWidth-1:0] frame_id_q;
    elt_stamp_t                    stamp_q;

    elt_clock_gate u_gate (
      .clk        (clk),
      .enable     (accepted && write_ptr_q == Slot),
      .test_enable(1'b0),
      .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      frame_id_q <= push_frame_id;
      stamp_q <= push_stamp;
    end

    assign frame_id_mem[i] = frame_id_q;
    assign stamp_mem[i] = stamp_q;
  end

  // Read shadow, loaded by every pop and clocked in reset
  logic shadow_clk;

  elt_clock_gate u_shadow_gate (
    .clk        (clk),
    .enable     (pop | ~rst_n),
    .test_enable(1'b0),
    .gated_clk  (shadow_clk)
  );

  always_ff @(posedge shadow_clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= 1'b0;
      shadow_stamp_q <= '0;
    end else begin
      shadow_valid_q <= ~empty;
      shadow_stamp_q <= empty ? '0 : stamp_mem[read_ptr_q];
    end
  end

  // Sticky overflow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= (overflow_q & ~overflow_clear) | dropped;
    end
  end

  assign head_frame_id = empty ? '0 : frame_id_mem[read_ptr_q];
  assign level = level_q;
  assign overflow = overflow_q;
  assign shadow_valid = shadow_valid_q;
  assign shadow_stamp = shadow_stamp_q;

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 1 && Depth < (1 << LevelWidth))
    else $error("elt_regs_ts_fifo: Depth %0d does not fit the level field", Depth);
  end

  property p_level_bounded;
    @(posedge clk) disable iff (!rst_n) level_q <= FullLevel;
  endproperty
  assert property (p_level_bounded);

  property p_full_drops_push;
    @(posedge clk) disable iff (!rst_n) push && full && !pop |-> dropped && !accepted;
  endproperty
  assert property (p_full_drops_push);

  property p_level_tracks;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> level_q == $past(
        level_q
    ) + LevelWidth'($past(
        accepted
    )) - LevelWidth'($past(
        do_pop
    ));
  endproperty
  assert property (p_level_tracks);

  property p_pointer_distance;
    @(posedge clk) disable iff (!rst_n)
      (level_q == '0 || level_q == FullLevel) |-> write_ptr_q == read_ptr_q;
  endproperty
  assert property (p_pointer_distance);

  property p_overflow_sticky;
    @(posedge clk) disable iff (!rst_n) overflow_q && !overflow_clear |=> overflow_q;
  endproperty
  assert property (p_overflow_sticky);
`endif

endmodule
