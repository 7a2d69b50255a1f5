// Log buffer reads ahead of the AXI write data channel
//
// The reader walks the burst queue in issue order and reads each RAM word that a burst
// touches once, so a word shared by two bursts is read again for the second and picks up
// whatever the packer has added since. Words wait in a two-entry buffer with their
// 4-byte lane mask, and the W channel sends one or both 16-byte halves of each.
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
  localparam int unsigned BufferDepth = 2;

  // Read cursor
  logic [PosWidth-1:0] read_pos;
  logic [CountWidth-1:0] read_left;
  logic read_active;

  // Read in flight
  logic fetch_valid;
  logic fetch_writeback;
  logic [LanesPerWord-1:0] fetch_lanes;
  logic fetch_last;

  // Word buffer
  logic [WordWidth-1:0] buffer_data[BufferDepth];
  logic [LanesPerWord-1:0] buffer_lanes[BufferDepth];
  logic buffer_last[BufferDepth];
  logic buffer_head;
  logic buffer_tail;
  logic [1:0] buffer_count;
  logic beat_high;

  logic credit;
  logic start_writeback;
  logic start_burst;
  logic read_go;
  logic [SlotWidth:0] slots_left;
  logic [CountWidth-1:0] take;
  logic [QwordsPerWord-1:0] qword_mask;
  logic [LanesPerWord-1:0] lane_mask;
  logic take_last;

  assign credit = (buffer_count + 2'(fetch_valid)) < 2'(BufferDepth);
  assign start_writeback = !read_active && burst_pending && burst_writeback && credit;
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

  // Word buffer
  logic head_low;
  logic head_high;
  logic send_high;
  logic final_beat;
  logic w_fire;
  logic pop;
  logic [LanesPerWord-1:0] head_lanes;
  logic [LanesPerBeat-1:0] beat_lanes;

  assign head_lanes = buffer_lanes[buffer_head];
  assign head_low = |head_lanes[LanesPerBeat-1:0];
  assign head_high = |head_lanes[LanesPerWord-1:LanesPerBeat];
  assign send_high = beat_high || !head_low;
  assign final_beat = send_high || !head_high;
  assign w_fire = w_valid && w_ready;
  assign pop = w_fire && final_beat;

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      buffer_data[buffer_tail] <= fetch_writeback ? {(WordWidth / 32) {writeback_value}} : ram_rdata;
      buffer_lanes[buffer_tail] <= fetch_lanes;
      buffer_last[buffer_tail] <= fetch_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_head <= 1'b0;
      buffer_tail <= 1'b0;
      buffer_count <= '0;
      beat_high <= 1'b0;
    end else begin
      if (fetch_valid) begin
        buffer_tail <= !buffer_tail;
      end
      if (pop) begin
        buffer_head <= !buffer_head;
      end
      buffer_count <= buffer_count + 2'(fetch_valid) - 2'(pop);
      if (pop) begin
        beat_high <= 1'b0;
      end else if (w_fire) begin
        beat_high <= 1'b1;
      end
    end
  end

  // Write data channel
  assign w_valid = buffer_count != '0;
  assign beat_lanes = send_high ? head_lanes[LanesPerWord-1:LanesPerBeat] : head_lanes[LanesPerBeat-1:0];
  assign w_data = send_high ? buffer_data[buffer_head][WordWidth-1:AxiDataWidth]
                            : buffer_data[buffer_head][AxiDataWidth-1:0];
  assign w_last = buffer_last[buffer_head] && final_beat;

  always_comb begin
    for (int unsigned lane = 0; lane < LanesPerBeat; lane++) begin
      w_strb[lane*LaneBytes+:LaneBytes] = {LaneBytes{beat_lanes[lane]}};
    end
  end

`ifndef SYNTHESIS
  property p_buffer_no_overflow;
    @(posedge clk) disable iff (!rst_n) fetch_valid |-> (buffer_count < 2'(BufferDepth)) || pop;
  endproperty
  a_buffer_no_overflow :
  assert property (p_buffer_no_overflow);

  property p_buffer_count_bound;
    @(posedge clk) disable iff (!rst_n) buffer_count <= 2'(BufferDepth);
  endproperty
  a_buffer_count_bound :
  assert property (p_buffer_count_bound);

  property p_entry_has_lanes;
    @(posedge clk) disable iff (!rst_n) w_valid |-> head_lanes != '0;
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
