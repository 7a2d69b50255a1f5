// Log buffer reads ahead of the AXI write data channel
//
// The reader walks the burst queue in issue order and reads each RAM word that a burst
// touches once, so a word shared by two bursts is read again for the second and picks up
// whatever the packer has added since. A word waits in the word buffer with its 4-byte
// lane mask, and the W channel sends one or both 16-byte halves of it. When the next word
// lands while one half is still unsent, that half moves to a one-beat buffer, which also
// holds the write-back beat.
module elt_log_reader
  import elt_pkg::*;
#(
  parameter int unsigned PosWidth = 29,
  parameter int unsigned RamWords = 512,
  localparam int unsigned RamAddrWidth = $clog2(RamWords),
  localparam int unsigned WordWidth = 256,
  localparam int unsigned CountWidth = 8
) (
  input logic clk,
  input logic rst_n,

  // Burst queue
  input  logic                  burst_pending,
  input  logic [CountWidth-1:0] burst_count,
  input  logic                  burst_writeback,
  output logic                  burst_take,
  input  logic                  restart_apply,
  input  logic [  PosWidth-1:0] restart_pos,
  input  logic [          31:0] writeback_value,
  input  logic [           1:0] writeback_lane,

  // RAM read port, shared with the packer
  input  logic                    ram_busy,
  output logic                    ram_read,
  output logic [RamAddrWidth-1:0] ram_read_addr,
  input  logic [   WordWidth-1:0] ram_rdata,

  // Write data channel
  output logic                    w_valid,
  input  logic                    w_ready,
  output logic [AxiDataWidth-1:0] w_data,
  output logic [AxiStrbWidth-1:0] w_strb,
  output logic                    w_last
);

  localparam int unsigned QwordsPerWord = 4;
  localparam int unsigned SlotWidth = $clog2(QwordsPerWord);
  localparam int unsigned LanesPerWord = 8;
  localparam int unsigned LanesPerBeat = LanesPerWord / 2;
  localparam int unsigned LaneBytes = 4;
  localparam int unsigned HalfCountWidth = 3;

  // Read cursor
  logic [PosWidth-1:0] read_pos;
  logic [CountWidth-1:0] read_left;
  logic read_active;

  // Read in flight
  logic fetch_valid;
  logic fetch_writeback;
  logic [LanesPerWord-1:0] fetch_lanes;
  logic fetch_last;

  // Word and beat buffers
  logic [WordWidth-1:0] word_data;
  logic [LanesPerWord-1:0] word_lanes;
  logic word_last;
  logic word_low;
  logic word_high;
  logic [AxiDataWidth-1:0] beat_data;
  logic [LanesPerBeat-1:0] beat_lanes;
  logic beat_last;
  logic beat_valid;

  logic w_fire;
  logic [HalfCountWidth-1:0] queued_halves;
  logic writeback_credit;
  logic credit;
  logic start_writeback;
  logic start_burst;
  logic read_go;
  logic [SlotWidth:0] slots_left;
  logic [CountWidth-1:0] take;
  logic [QwordsPerWord-1:0] qword_mask;
  logic [LanesPerWord-1:0] lane_mask;
  logic take_last;

  // Buffer space in halves. A word is read only if at most one half is left once this
  // cycle's beat has gone, so it always lands. This uses w_ready in the same cycle, which
  // keeps the W channel at one beat per cycle with a single word buffer.
  assign w_fire = w_valid && w_ready;
  assign queued_halves = HalfCountWidth'(beat_valid) + HalfCountWidth'(word_low) +
      HalfCountWidth'(word_high) + (fetch_valid ? HalfCountWidth'(2) : '0);
  assign credit = queued_halves <= HalfCountWidth'(1) + HalfCountWidth'(w_fire);
  assign writeback_credit = queued_halves == HalfCountWidth'(w_fire);
  assign start_writeback = !read_active && burst_pending && burst_writeback && writeback_credit;
  assign start_burst = !read_active && burst_pending && !burst_writeback;
  assign read_go = read_active && credit && !ram_busy;
  assign burst_take = start_writeback || start_burst;

  // Qwords of this burst inside the current word
  assign slots_left = (SlotWidth + 1)'(QwordsPerWord) - {1'b0, read_pos[SlotWidth-1:0]};
  assign take = (read_left < CountWidth'(slots_left)) ? read_left : CountWidth'(slots_left);
  assign take_last = take == read_left;

  always_comb begin
    qword_mask = '0;
    for (int unsigned slot = 0; slot < QwordsPerWord; slot++) begin
      if (slot >= read_pos[SlotWidth-1:0] && CountWidth'(slot) < CountWidth'(read_pos[SlotWidth-1:0]) + take) begin
        qword_mask[slot] = 1'b1;
      end
    end
    for (int unsigned lane = 0; lane < LanesPerWord; lane++) begin
      lane_mask[lane] = qword_mask[lane/2];
    end
  end

  assign ram_read = read_go;
  assign ram_read_addr = read_pos[SlotWidth+:RamAddrWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pos <= '0;
      read_left <= '0;
      read_active <= 1'b0;
      fetch_valid <= 1'b0;
      fetch_writeback <= 1'b0;
      fetch_lanes <= '0;
      fetch_last <= 1'b0;
    end else begin
      fetch_valid <= start_writeback || read_go;
      if (start_writeback) begin
        fetch_writeback <= 1'b1;
        fetch_lanes <= LanesPerWord'(1) << writeback_lane;
        fetch_last <= 1'b1;
      end else if (read_go) begin
        fetch_writeback <= 1'b0;
        fetch_lanes <= lane_mask;
        fetch_last <= take_last;
      end

      if (restart_apply) begin
        read_pos <= restart_pos;
        read_active <= 1'b0;
      end else if (start_burst) begin
        read_left   <= burst_count;
        read_active <= 1'b1;
      end else if (read_go) begin
        read_pos <= read_pos + PosWidth'(take);
        read_left <= read_left - take;
        read_active <= !take_last;
      end
    end
  end

  // Buffer fill
  logic send_beat;
  logic send_low;
  logic send_high;
  logic word_fill;
  logic word_spill;
  logic beat_fill;
  logic word_clk;
  logic beat_clk;
  logic [LanesPerBeat-1:0] send_lanes;

  assign send_beat  = beat_valid;
  assign send_low   = !beat_valid && word_low;
  assign send_high  = !beat_valid && !word_low && word_high;
  assign word_fill  = fetch_valid && !fetch_writeback;
  assign word_spill = word_fill && (word_low || word_high) && !w_fire;
  assign beat_fill  = (fetch_valid && fetch_writeback) || word_spill;

  elt_clock_gate u_word_gate (
    .clk        (clk),
    .enable     (word_fill),
    .test_enable(1'b0),
    .gated_clk  (word_clk)
  );

  elt_clock_gate u_beat_gate (
    .clk        (clk),
    .enable     (beat_fill),
    .test_enable(1'b0),
    .gated_clk  (beat_clk)
  );

  always_ff @(posedge word_clk) begin
    word_data <= ram_rdata;
  end

  always_ff @(posedge beat_clk) begin
    if (fetch_writeback) begin
      beat_data <= {(AxiDataWidth / 32) {writeback_value}};
    end else begin
      beat_data <= word_low ? word_data[AxiDataWidth-1:0] : word_data[WordWidth-1:AxiDataWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_lanes <= '0;
      word_last  <= 1'b0;
      word_low   <= 1'b0;
      word_high  <= 1'b0;
      beat_lanes <= '0;
      beat_last  <= 1'b0;
      beat_valid <= 1'b0;
    end else begin
      if (word_fill) begin
        word_lanes <= fetch_lanes;
        word_last  <= fetch_last;
        word_low   <= |fetch_lanes[LanesPerBeat-1:0];
        word_high  <= |fetch_lanes[LanesPerWord-1:LanesPerBeat];
      end else begin
        if (w_fire && send_low) begin
          word_low <= 1'b0;
        end
        if (w_fire && send_high) begin
          word_high <= 1'b0;
        end
      end

      if (beat_fill) begin
        beat_valid <= 1'b1;
        if (fetch_writeback) begin
          beat_lanes <= fetch_lanes[LanesPerBeat-1:0];
          beat_last  <= 1'b1;
        end else begin
          beat_lanes <= word_low ? word_lanes[LanesPerBeat-1:0]
                                 : word_lanes[LanesPerWord-1:LanesPerBeat];
          beat_last <= word_last;
        end
      end else if (w_fire && send_beat) begin
        beat_valid <= 1'b0;
      end
    end
  end

  // Write data channel
  assign w_valid = beat_valid || word_low || word_high;

  always_comb begin
    if (send_beat) begin
      w_data = beat_data;
      send_lanes = beat_lanes;
      w_last = beat_last;
    end else if (send_low) begin
      w_data = word_data[AxiDataWidth-1:0];
      send_lanes = word_lanes[LanesPerBeat-1:0];
      w_last = word_last && !word_high;
    end else begin
      w_data = word_data[WordWidth-1:AxiDataWidth];
      send_lanes = word_lanes[LanesPerWord-1:LanesPerBeat];
      w_last = word_last;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LanesPerBeat; lane++) begin
      w_strb[lane*LaneBytes+:LaneBytes] = {LaneBytes{send_lanes[lane]}};
    end
  end

`ifndef SYNTHESIS
  property p_buffer_no_overflow;
    @(posedge clk) disable iff (!rst_n)
      fetch_valid |-> (HalfCountWidth'(beat_valid) + HalfCountWidth'(word_low) +
                       HalfCountWidth'(word_high)) <= HalfCountWidth'(1);
  endproperty
  a_buffer_no_overflow :
  assert property (p_buffer_no_overflow);

  property p_beat_free_on_fill;
    @(posedge clk) disable iff (!rst_n) beat_fill |-> !beat_valid;
  endproperty
  a_beat_free_on_fill :
  assert property (p_beat_free_on_fill);

  property p_buffer_count_bound;
    @(posedge clk) disable iff (!rst_n) queued_halves <= HalfCountWidth'(3);
  endproperty
  a_buffer_count_bound :
  assert property (p_buffer_count_bound);

  property p_entry_has_lanes;
    @(posedge clk) disable iff (!rst_n) w_valid |-> send_lanes != '0;
  endproperty
  a_entry_has_lanes :
  assert property (p_entry_has_lanes);

  property p_restart_when_idle;
    @(posedge clk) disable iff (!rst_n) restart_apply |-> !read_active && !w_valid && !fetch_valid;
  endproperty
  a_restart_when_idle :
  assert property (p_restart_when_idle);

  property p_read_not_during_write;
    @(posedge clk) disable iff (!rst_n) ram_read |-> !ram_busy;
  endproperty
  a_read_not_during_write :
  assert property (p_read_not_during_write);
`endif

endmodule
