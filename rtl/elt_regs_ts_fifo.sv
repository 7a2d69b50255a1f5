// Two-step completion FIFOs of every port, kept in one register file
//
// Each port owns Depth rows of the register file and keeps its pointers and
// sticky overflow in flip-flops. The register block names a port in the setup
// phase of an APB read, the head row of that port is read at the end of it,
// and the entry is on head_frame_id and head_capture in the access phase.
// A level counts an entry only from the cycle after its row is written, so a
// read that samples a head row in the cycle of its write finds the FIFO empty
// and never shows the undefined data of that read.
module elt_regs_ts_fifo
  import elt_pkg::*;
#(
  parameter int unsigned NumPorts = 4,
  parameter int unsigned Depth = 4,
  parameter int unsigned LevelWidth = 5
) (
  input logic clk,
  input logic rst_n,

  // Completions from the merger
  input  logic                            push,
  input  logic         [             1:0] push_port,
  input  logic         [FrameIdWidth-1:0] push_frame_id,
  input  elt_capture_t                    push_capture,
  output logic         [    NumPorts-1:0] accepted,
  output logic         [    NumPorts-1:0] dropped,

  // Host side: the read is named in the setup phase and returned in the
  // access phase
  input  logic                                            read,
  input  logic         [             1:0]                 read_port,
  input  logic         [    NumPorts-1:0]                 pop,
  input  logic         [    NumPorts-1:0]                 overflow_clear,
  output logic         [FrameIdWidth-1:0]                 head_frame_id,
  output elt_capture_t                                    head_capture,
  output logic         [    NumPorts-1:0]                 head_valid,
  output logic         [    NumPorts-1:0][LevelWidth-1:0] level,
  output logic         [    NumPorts-1:0]                 overflow
);

  localparam int unsigned PortWidth = 2;
  localparam int unsigned SlotWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PointerWidth = SlotWidth + 1;
  localparam int unsigned Rows = (1 << PortWidth) * (1 << SlotWidth);
  localparam int unsigned RowWidth = FrameIdWidth + $bits(elt_capture_t);
  localparam logic [PointerWidth-1:0] FullLevel = PointerWidth'(Depth);

  typedef struct packed {
    logic [FrameIdWidth-1:0] frame_id;
    elt_capture_t            capture;
  } entry_t;

  logic   [(1 << PortWidth)-1:0][   SlotWidth-1:0] write_slot;
  logic   [(1 << PortWidth)-1:0][   SlotWidth-1:0] read_slot;
  logic   [        NumPorts-1:0][PointerWidth-1:0] fill;
  logic   [        NumPorts-1:0]                   empty;
  logic   [        NumPorts-1:0]                   full;
  logic   [        NumPorts-1:0]                   push_here;
  logic   [        NumPorts-1:0]                   do_pop;
  entry_t                                          head;

  // Pointers, level and overflow of each port
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [PointerWidth-1:0] write_ptr_q;
    logic [PointerWidth-1:0] read_ptr_q;
    logic                    overflow_q;

    // Pointers carry one wrap bit above the slot, so the level is their
    // difference
    assign fill[p] = write_ptr_q - read_ptr_q;
    assign empty[p] = (fill[p] == '0);
    assign full[p] = (fill[p] == FullLevel);
    assign push_here[p] = push && push_port == PortWidth'(p);

    // A pop frees the head in the same cycle, so a push into a full FIFO is
    // still taken when the host finishes a read at that moment. The pop
    // reads no row, so the push may take the row being freed.
    assign do_pop[p] = pop[p] & ~empty[p];
    assign accepted[p] = push_here[p] & (~full[p] | do_pop[p]);
    assign dropped[p] = push_here[p] & full[p] & ~do_pop[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (accepted[p]) begin
          write_ptr_q <= write_ptr_q + 1'b1;
        end
        if (do_pop[p]) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflow_q <= 1'b0;
      end else begin
        overflow_q <= (overflow_q & ~overflow_clear[p]) | dropped[p];
      end
    end

    assign write_slot[p] = write_ptr_q[SlotWidth-1:0];
    assign read_slot[p] = read_ptr_q[SlotWidth-1:0];
    assign head_valid[p] = ~empty[p];
    assign level[p] = LevelWidth'(fill[p]);
    assign overflow[p] = overflow_q;
  end

  for (genvar p = NumPorts; p < (1 << PortWidth); p++) begin : g_absent_port
    assign write_slot[p] = '0;
    assign read_slot[p]  = '0;
  end

  // Shared register file, one row per port and slot
  logic                    write_row_en;
  logic [$clog2(Rows)-1:0] write_row;
  logic [$clog2(Rows)-1:0] read_row;
  logic [    RowWidth-1:0] read_data;

  assign write_row_en = |accepted;
  assign write_row = {push_port, write_slot[push_port]};
  assign read_row = {read_port, read_slot[read_port]};

  elt_regfile #(
    .Words(Rows),
    .Width(RowWidth)
  ) u_entries (
    .wr_clk (clk),
    .wr_en  (write_row_en),
    .wr_addr(write_row),
    .wr_data({push_frame_id, push_capture}),
    .wr_mask('1),
    .rd_clk (clk),
    .rd_en  (read),
    .rd_addr(read_row),
    .rd_data(read_data)
  );

  assign head = read_data;
  assign head_frame_id = head.frame_id;
  assign head_capture = head.capture;

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2 && Depth < (1 << LevelWidth) && (Depth & (Depth - 1)) == 0)
    else
      $error("elt_regs_ts_fifo: Depth %0d is not a power of two that fits the level field", Depth);
    assert (NumPorts >= 1 && NumPorts <= (1 << PortWidth))
    else $error("elt_regs_ts_fifo: NumPorts %0d does not fit the port field", NumPorts);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_props
    property p_level_bounded;
      @(posedge clk) disable iff (!rst_n) fill[p] <= FullLevel;
    endproperty
    assert property (p_level_bounded);

    property p_full_drops_push;
      @(posedge clk) disable iff (!rst_n)
        push_here[p] && full[p] && !do_pop[p] |-> dropped[p] && !accepted[p];
    endproperty
    assert property (p_full_drops_push);

    property p_level_tracks;
      @(posedge clk) disable iff (!rst_n) 1'b1 |=> fill[p] == $past(
          fill[p]
      ) + PointerWidth'($past(
          accepted[p]
      )) - PointerWidth'($past(
          do_pop[p]
      ));
    endproperty
    assert property (p_level_tracks);

    property p_overflow_sticky;
      @(posedge clk) disable iff (!rst_n) overflow[p] && !overflow_clear[p] |=> overflow[p];
    endproperty
    assert property (p_overflow_sticky);

    property p_pop_not_empty;
      @(posedge clk) disable iff (!rst_n) pop[p] |-> !empty[p];
    endproperty
    assert property (p_pop_not_empty);

    // A read never samples a row at the edge that writes it, unless the
    // FIFO it belongs to is empty
    property p_no_head_collision;
      @(posedge clk) disable iff (!rst_n)
        read && write_row_en && read_row == write_row && read_port == PortWidth'(p) |->
          empty[p];
    endproperty
    assert property (p_no_head_collision);
  end

  // One push a cycle reaches the shared write port
  property p_one_write;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        accepted | dropped
    );
  endproperty
  assert property (p_one_write);
`endif

endmodule
