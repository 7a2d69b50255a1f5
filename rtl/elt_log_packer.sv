// Packs log records into 256-bit words of the log buffer
//
// Records are 8 or 16 bytes and land back to back, in 8-byte units (qwords). The word
// is written to the RAM in the cycle its last qword arrives, with the record's qwords
// taken straight from the record and the earlier ones from an image of the first three
// qword slots. On a flush the partial image is written as it is, and the same word is
// written again, whole, once it fills.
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

  localparam int unsigned ImageSlots = QwordsPerWord - 1;

  logic [PosWidth-1:0] write_pos;
  logic [QwordWidth-1:0] image[ImageSlots];
  logic flush_pending;
  logic [IdleWidth-1:0] idle_count;
  logic ready_q;

  logic accept;
  logic [SlotWidth-1:0] fill;
  logic [SlotWidth:0] fill_end;
  logic word_done;
  logic flush_go;
  logic flush_finish;
  logic idle_trigger;

  // Record intake
  assign accept = log_rec.valid && ready_q;
  assign fill = write_pos[SlotWidth-1:0];
  assign fill_end = {1'b0, fill} + (log_rec.long_rec ? 2 : 1);
  assign word_done = accept && (fill_end >= (SlotWidth + 1)'(QwordsPerWord));

  // Write position, clocked only when a record arrives and in reset
  logic write_clk;

  elt_clock_gate u_write_gate (
    .clk        (clk),
    .enable     (accept || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (write_clk)
  );

  always_ff @(posedge write_clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pos <= '0;
    end else begin
      write_pos <= write_pos + (log_rec.long_rec ? 2 : 1);
    end
  end

  // Word image, one clock gate per qword slot
  //
  // The last slot needs no image, because the word is written in the cycle
  // it fills. A flushed word is written again whole when it fills, and the
  // RAM has no write mask, so the first three slots must stay. The high qword
  // of a 16-byte record goes to the slot after its low qword, wrapping to
  // slot 0. The slots hold the complement, so that the inverters sit once on
  // the record instead of on every stored bit.
  logic [SlotWidth-1:0] high_slot;

  assign high_slot = fill + 1'b1;

  for (genvar slot = 0; slot < ImageSlots; slot++) begin : g_slot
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
        slot_q <= ~log_rec.data[QwordWidth-1:0];
      end else begin
        slot_q <= ~log_rec.data[2*QwordWidth-1:QwordWidth];
      end
    end

    assign image[slot] = ~slot_q;
  end

  // Idle and flush
  assign idle_trigger = !accept && (idle_count == IdleWidth'(IdleFlush - 1));
  assign flush_go = flush_pending && !word_done && (ram_pos != write_pos);
  assign flush_finish = flush_pending && !word_done;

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
  //
  // A word fills only from slot 2 (a 16-byte record) or slot 3, so slot 2
  // comes from the record when it starts there, and slot 3 always does. In a
  // flush the slots from the fill level up are not yet valid.
  localparam logic [SlotWidth-1:0] LongFillSlot = SlotWidth'(QwordsPerWord - 2);

  logic [QwordWidth-1:0] record_low;
  logic [QwordWidth-1:0] record_high;

  assign record_low = log_rec.data[QwordWidth-1:0];
  assign record_high = log_rec.data[2*QwordWidth-1:QwordWidth];
  assign ram_write = word_done || flush_go;
  assign ram_write_addr = write_pos[SlotWidth+:RamAddrWidth];

  always_comb begin
    for (int unsigned slot = 0; slot < ImageSlots - 1; slot++) begin
      ram_write_data[slot*QwordWidth+:QwordWidth] = image[slot];
    end
    ram_write_data[(ImageSlots-1)*QwordWidth+:QwordWidth] =
        (fill == LongFillSlot) ? record_low : image[ImageSlots-1];
    ram_write_data[WordWidth-1-:QwordWidth] =
        (fill == LongFillSlot && log_rec.long_rec) ? record_high : record_low;
  end

  // RAM position, clocked only on a RAM write and in reset
  logic ram_pos_clk;

  elt_clock_gate u_ram_pos_gate (
    .clk        (clk),
    .enable     (ram_write || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (ram_pos_clk)
  );

  always_ff @(posedge ram_pos_clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_pos <= '0;
    end else if (word_done) begin
      ram_pos <= {write_pos[PosWidth-1:SlotWidth] + 1'b1, SlotWidth'(0)};
    end else begin
      ram_pos <= write_pos;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done <= 1'b0;
    end else begin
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

  // The RAM holds everything up to the current word, so the image covers the rest
  property p_ram_behind_writer;
    @(posedge clk) disable iff (!rst_n) (write_pos - ram_pos) < PosWidth'(QwordsPerWord);
  endproperty
  a_ram_behind_writer :
  assert property (p_ram_behind_writer);
`endif

endmodule
