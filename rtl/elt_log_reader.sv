// Log buffer reads for the AXI write data channel, one beat at a time
//
// The reader walks the burst queue in issue order and reads the RAM word of
// every 16-byte beat just before the beat is sent, so a word shared by two
// bursts picks up whatever the packer has added since. The RAM output goes
// straight to the W channel in the cycle after the read, and a one-beat
// register holds it only while W is stalled. A read is issued only when that
// register will be free, which keeps W at one beat per cycle without a word
// buffer. The write-back beat takes the same path.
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
  localparam int unsigned QwordsPerBeat = 2;
  localparam int unsigned LanesPerBeat = 4;
  localparam int unsigned LaneBytes = 4;

  // Read cursor
  logic [    PosWidth-1:0] read_pos;
  logic [  CountWidth-1:0] read_left;
  logic                    read_active;

  // Beat in flight from the RAM
  logic                    fetch_valid;
  logic                    fetch_writeback;
  logic                    fetch_high;
  logic [LanesPerBeat-1:0] fetch_lanes;
  logic                    fetch_last;
  logic [AxiDataWidth-1:0] fetch_data;

  // Beat held while W is stalled
  logic                    hold_valid;
  logic [AxiDataWidth-1:0] hold_data;
  logic [LanesPerBeat-1:0] hold_lanes;
  logic                    hold_last;

  logic                    room;
  logic                    start_writeback;
  logic                    start_burst;
  logic                    read_go;
  logic [             1:0] take;
  logic                    take_last;
  logic [LanesPerBeat-1:0] lane_mask;

  // The beat slot is free next cycle unless a beat is left unsent now
  assign room = w_ready || !(hold_valid || fetch_valid);
  assign start_writeback = !read_active && burst_pending && burst_writeback && room;
  assign start_burst = !read_active && burst_pending && !burst_writeback;
  assign read_go = read_active && room && !ram_busy;
  assign burst_take = start_writeback || start_burst;

  // Qwords of this burst inside the current beat
  assign take = (read_pos[0] || read_left == CountWidth'(1)) ? 2'd1 : 2'd2;
  assign take_last = CountWidth'(take) == read_left;

  always_comb begin
    for (int unsigned qword = 0; qword < QwordsPerBeat; qword++) begin
      logic used;
      used = (qword >= 32'(read_pos[0])) && (qword < 32'(read_pos[0]) + 32'(take));
      lane_mask[2*qword+:2] = {2{used}};
    end
  end

  assign ram_read = read_go;
  assign ram_read_addr = read_pos[SlotWidth+:RamAddrWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= start_writeback || read_go;
      if (restart_apply) begin
        read_active <= 1'b0;
      end else if (start_burst) begin
        read_active <= 1'b1;
      end else if (read_go) begin
        read_active <= !take_last;
      end
    end
  end

  // The beat's lanes and place are used only while fetch_valid is set, so
  // they are loaded in every cycle
  always_ff @(posedge clk) begin
    fetch_writeback <= start_writeback;
    fetch_high <= read_pos[1];
    fetch_lanes <= start_writeback ? LanesPerBeat'(1) << writeback_lane : lane_mask;
    fetch_last <= start_writeback || take_last;
  end

  // Cursor, clocked only when it moves and in reset
  logic cursor_move;
  logic left_move;
  logic cursor_clk;
  logic left_clk;

  assign cursor_move = restart_apply || read_go;
  assign left_move   = start_burst || read_go;

  elt_clock_gate u_cursor_gate (
    .clk        (clk),
    .enable     (cursor_move || !rst_n),
    .test_enable(1'b0),
    .gated_clk  (cursor_clk)
  );

  elt_clock_gate u_left_gate (
    .clk        (clk),
    .enable     (left_move),
    .test_enable(1'b0),
    .gated_clk  (left_clk)
  );

  always_ff @(posedge cursor_clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pos <= '0;
    end else if (restart_apply) begin
      read_pos <= restart_pos;
    end else begin
      read_pos <= read_pos + PosWidth'(take);
    end
  end

  // The count left matters only while a burst is active
  always_ff @(posedge left_clk) begin
    if (start_burst) begin
      read_left <= burst_count;
    end else begin
      read_left <= read_left - CountWidth'(take);
    end
  end

  // The RAM output is valid only in the cycle after the read, and the
  // write-back value holds still until that burst is answered
  assign fetch_data = fetch_writeback ? {(AxiDataWidth / 32) {writeback_value}} :
      fetch_high ? ram_rdata[WordWidth-1:AxiDataWidth] : ram_rdata[AxiDataWidth-1:0];

  // Hold register
  logic hold_load;
  logic hold_clk;

  assign hold_load = fetch_valid && !w_ready;

  elt_clock_gate u_hold_gate (
    .clk        (clk),
    .enable     (hold_load),
    .test_enable(1'b0),
    .gated_clk  (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    hold_data  <= fetch_data;
    hold_lanes <= fetch_lanes;
    hold_last  <= fetch_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else begin
      hold_valid <= (hold_valid || fetch_valid) && !w_ready;
    end
  end

  // Write data channel
  logic [LanesPerBeat-1:0] send_lanes;

  assign w_valid = hold_valid || fetch_valid;
  assign w_data = hold_valid ? hold_data : fetch_data;
  assign send_lanes = hold_valid ? hold_lanes : fetch_lanes;
  assign w_last = hold_valid ? hold_last : fetch_last;

  always_comb begin
    for (int unsigned lane = 0; lane < LanesPerBeat; lane++) begin
      w_strb[lane*LaneBytes+:LaneBytes] = {LaneBytes{send_lanes[lane]}};
    end
  end

`ifndef SYNTHESIS
  property p_one_beat_slot;
    @(posedge clk) disable iff (!rst_n) !(hold_valid && fetch_valid);
  endproperty
  a_one_beat_slot :
  assert property (p_one_beat_slot);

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
