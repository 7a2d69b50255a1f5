// Packs log records into 256-bit words of the log buffer
//
// Records are 8 or 16 bytes and land back to back, in 8-byte units (qwords), in a
// register image of the current word. A completed word is written to the RAM in the
// following cycle from that image. A 16-byte record that spills into the next word
// writes the completed word in its own cycle, with its low qword taken straight from
// the record, so that its high qword can go to the image at once. On a flush the
// partial image is written as it is, and the same word is written again, whole, once
// it fills.
module elt_log_packer
  import elt_pkg::*;
#(
  parameter int unsigned PosWidth = 29,
  parameter int unsigned RamWords = 512,
  parameter int unsigned IdleFlush = 64,
  localparam int unsigned RamAddrWidth = $clog2(RamWords),
  localparam int unsigned WordWidth = 256
) (
  input logic clk,
  input logic rst_n,

  input  elt_log_rec_t log_rec,
  output logic         log_ready,

  input logic [PosWidth-1:0] ack_pos,
  input logic                flush_request,

  output logic                    ram_write,
  output logic [RamAddrWidth-1:0] ram_write_addr,
  output logic [   WordWidth-1:0] ram_write_data,

  output logic [PosWidth-1:0] ram_pos,
  output logic                flush_done
);

  localparam int unsigned QwordWidth = 64;
  localparam int unsigned QwordsPerWord = WordWidth / QwordWidth;
  localparam int unsigned SlotWidth = $clog2(QwordsPerWord);
  localparam int unsigned IdleWidth = $clog2(IdleFlush) + 1;
  // Word arithmetic for the space check: wide enough for the buffer plus one word
  localparam int unsigned SpaceWidth = RamAddrWidth + 2;

  logic [PosWidth-1:0] write_pos;
  logic [QwordWidth-1:0] image[QwordsPerWord];
  logic write_pending;
  logic flush_pending;
  logic [IdleWidth-1:0] idle_count;
  logic ready_q;

  logic accept;
  logic [SlotWidth-1:0] fill;
  logic [SlotWidth:0] fill_end;
  logic word_done;
  logic straddle;
  logic flush_go;
  logic flush_finish;
  logic idle_trigger;

  // Record intake
  assign accept = log_rec.valid && ready_q;
  assign fill = write_pos[SlotWidth-1:0];
  assign fill_end = {1'b0, fill} + (log_rec.long_rec ? 2 : 1);
  assign word_done = accept && (fill_end >= (SlotWidth + 1)'(QwordsPerWord));
  assign straddle = accept && (fill_end > (SlotWidth + 1)'(QwordsPerWord));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pos <= '0;
      write_pending <= 1'b0;
    end else begin
      if (accept) begin
        write_pos <= write_pos + (log_rec.long_rec ? 2 : 1);
      end
      write_pending <= word_done && !straddle;
    end
  end

  // Word image, one clock gate per qword slot. The high qword of a 16-byte
  // record goes to the slot after its low qword, wrapping to slot 0.
  logic [SlotWidth-1:0] high_slot;

  assign high_slot = fill + 1'b1;

  for (genvar slot = 0; slot < QwordsPerWord; slot++) begin : g_slot
    logic from_low;
    logic from_high;
    logic slot_clk;
    logic [QwordWidth-1:0] slot_q;

    assign from_low  = accept && fill == SlotWidth'(slot);
    assign from_high = accept && log_rec.long_rec && high_slot == SlotWidth'(slot);

    elt_clock_gate u_gate (
      .clk        (clk),
      .enable     (from_low || from_high),
      .test_enable(1'b0),
      .gated_clk  (slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      if (from_low) begin
        slot_q <= log_rec.data[QwordWidth-1:0];
      end else begin
        slot_q <= log_rec.data[2*QwordWidth-1:QwordWidth];
      end
    end

    assign image[slot] = slot_q;
  end

  // Idle and flush
  assign idle_trigger = !accept && (idle_count == IdleWidth'(IdleFlush - 1));
  assign flush_go = flush_pending && !write_pending && !straddle && (ram_pos != write_pos);
  assign flush_finish = flush_pending && !write_pending && !straddle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= '0;
      flush_pending <= 1'b0;
    end else begin
      if (accept) begin
        idle_count <= '0;
      end else if (idle_count != IdleWidth'(IdleFlush)) begin
        idle_count <= idle_count + 1'b1;
      end

      if (idle_trigger || flush_request) begin
        flush_pending <= 1'b1;
      end else if (flush_finish) begin
        flush_pending <= 1'b0;
      end
    end
  end

  // RAM write
  assign ram_write = write_pending || straddle || flush_go;
  assign ram_write_addr = write_pending ? RamAddrWidth'(write_pos[PosWidth-1:SlotWidth] - 1'b1)
                                        : write_pos[SlotWidth+:RamAddrWidth];
  always_comb begin
    for (int unsigned slot = 0; slot < QwordsPerWord - 1; slot++) begin
      ram_write_data[slot*QwordWidth+:QwordWidth] = image[slot];
    end
    ram_write_data[WordWidth-1-:QwordWidth] = straddle ? log_rec.data[QwordWidth-1:0]
                                                       : image[QwordsPerWord-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_pos <= '0;
      flush_done <= 1'b0;
    end else begin
      if (write_pending) begin
        ram_pos <= {write_pos[PosWidth-1:SlotWidth], SlotWidth'(0)};
      end else if (straddle) begin
        ram_pos <= {write_pos[PosWidth-1:SlotWidth] + 1'b1, SlotWidth'(0)};
      end else if (flush_go) begin
        ram_pos <= write_pos;
      end
      flush_done <= flush_finish;
    end
  end

  // Space for a 16-byte record in the next cycle
  logic [SpaceWidth-1:0] last_word;
  logic [SpaceWidth-1:0] ack_word;
  logic [SpaceWidth-1:0] words_used;

  assign last_word  = SpaceWidth'((write_pos + PosWidth'(3)) >> SlotWidth);
  assign ack_word   = SpaceWidth'(ack_pos >> SlotWidth);
  assign words_used = last_word - ack_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= words_used < SpaceWidth'(RamWords);
    end
  end

  assign log_ready = ready_q;

`ifndef SYNTHESIS
  property p_record_only_when_ready;
    @(posedge clk) disable iff (!rst_n) log_rec.valid |-> ready_q;
  endproperty
  a_record_only_when_ready :
  assert property (p_record_only_when_ready);

  property p_space_kept;
    @(posedge clk) disable iff (!rst_n)
      (write_pos - ack_pos) <= PosWidth'(RamWords * QwordsPerWord);
  endproperty
  a_space_kept :
  assert property (p_space_kept);

  property p_ram_behind_writer;
    @(posedge clk) disable iff (!rst_n) (write_pos - ram_pos) <= PosWidth'(QwordsPerWord + 1);
  endproperty
  a_ram_behind_writer :
  assert property (p_ram_behind_writer);

  // A spilling record needs three qwords since the last completed word, so its
  // write never meets the delayed write of that word
  property p_spill_alone;
    @(posedge clk) disable iff (!rst_n) straddle |-> !write_pending;
  endproperty
  a_spill_alone :
  assert property (p_spill_alone);
`endif

endmodule
