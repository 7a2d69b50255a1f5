// Test plan cover points, observed at the ports of elt_tsu and in the bench
//
// The log is rebuilt from the AXI traffic: data beats inside the ring are kept
// in a byte image, and each producer pointer written back to WB_ADDR releases
// the records below it for decoding. Ring and write-back addresses come from
// the APB writes that set them. Coverage is read from the coverage database,
// so every bin here is named.
module tb_cover
  import elt_pkg::*;
#(
    parameter int NumPorts = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input elt_apb_req_t                 apb_req,
    input elt_apb_rsp_t                 apb_rsp,
    input elt_axi_req_t                 axi_req,
    input elt_axi_rsp_t                 axi_rsp,
    input logic          [NumPorts-1:0] port_clk,
    input logic          [NumPorts-1:0] port_rst_n,
    input elt_axis_tx_t  [NumPorts-1:0] tx_mac,
    input logic          [NumPorts-1:0] tx_mac_ready,
    input elt_decision_t [NumPorts-1:0] decision
);
  timeunit 1ns; timeprecision 1fs;

  localparam int unsigned RingBaseLoAddr = 'h308;
  localparam int unsigned RingBaseHiAddr = 'h30C;
  localparam int unsigned RingLog2Addr = 'h310;
  localparam int unsigned WbAddrLoAddr = 'h31C;
  localparam int unsigned WbAddrHiAddr = 'h320;
  localparam int unsigned StepSecHiAddr = 'h068;
  localparam int unsigned ServoStateAddr = 'h418;
  localparam realtime StepLead = 2000.0;
  localparam realtime StoppedAfter = 20.0;
  localparam longint unsigned Boundary = 4096;
  localparam int MaxBeats = 64;

  // ---------------------------------------------------------------------------
  // Covergroups
  // ---------------------------------------------------------------------------

  // Record kind and size as kind * 2 + size
  int record_kind_size;
  covergroup cg_record;
    kind_size: coverpoint record_kind_size {
      bins tx_sof_8 = {0};
      bins tx_sof_16 = {1};
      bins commit_8 = {2};
      bins commit_16 = {3};
      bins abort_8 = {4};
      bins abort_16 = {5};
      bins rx_ptp_8 = {6};
      bins rx_ptp_16 = {7};
      bins gap_16 = {9};
      bins exclusion_16 = {11};
      bins inclusion_16 = {13};
    }
  endgroup

  // Exclusion reasons 1 to 3 and inclusion reason 3, as kind * 8 + reason
  int membership_cause;
  covergroup cg_membership;
    cause: coverpoint membership_cause {
      bins excluded_timeout = {5 * 8 + 1};
      bins excluded_reset = {5 * 8 + 2};
      bins excluded_not_acquired = {5 * 8 + 3};
      bins included_acquired = {6 * 8 + 3};
    }
  endgroup

  // Lost events by port and stream, as port * 2 + stream
  int lost_stream;
  covergroup cg_loss;
    stream: coverpoint lost_stream {
      bins port0_tx = {0};
      bins port0_rx = {1};
      bins port1_tx = {2};
      bins port1_rx = {3};
      bins port2_tx = {4};
      bins port2_rx = {5};
      bins port3_tx = {6};
      bins port3_rx = {7};
    }
  endgroup

  // Corner cases of the requirement, one bin each
  int corner;
  localparam int CornerRollover = 0;
  localparam int CornerRollover1024 = 1;
  localparam int CornerNegStepInFlight = 2;
  localparam int CornerStopQueued = 3;
  localparam int CornerSyncStraddleEth = 4;
  localparam int CornerSyncStraddleUdp = 5;
  localparam int CornerCommitAtSof = 6;
  localparam int CornerAbortAtSof = 7;
  covergroup cg_corner;
    case_hit: coverpoint corner {
      bins rollover_before_extension = {CornerRollover};
      bins rollover_1024_before_extension = {CornerRollover1024};
      bins negative_step_in_flight = {CornerNegStepInFlight};
      bins clock_stop_with_queue = {CornerStopQueued};
      bins sync_straddle_stalled_ethernet = {CornerSyncStraddleEth};
      bins sync_straddle_stalled_udp = {CornerSyncStraddleUdp};
      bins commit_at_next_sof = {CornerCommitAtSof};
      bins abort_at_next_sof = {CornerAbortAtSof};
    }
  endgroup

  // Servo states and transitions seen in SERVO_STATE reads, as from * 4 + to
  int servo_state;
  int servo_move;
  covergroup cg_servo_state;
    state: coverpoint servo_state {
      bins free_run = {0}; bins acquire = {1}; bins locked = {2}; bins holdover = {3};
    }
  endgroup
  covergroup cg_servo_move;
    move: coverpoint servo_move {
      bins free_run_to_acquire = {0 * 4 + 1};
      bins acquire_to_locked = {1 * 4 + 2};
      bins locked_to_acquire = {2 * 4 + 1};
      bins locked_to_holdover = {2 * 4 + 3};
      bins holdover_to_acquire = {3 * 4 + 1};
      bins acquire_to_free_run = {1 * 4 + 0};
      bins locked_to_free_run = {2 * 4 + 0};
      bins holdover_to_free_run = {3 * 4 + 0};
    }
  endgroup

  // DMA responses and burst placement
  int dma_event;
  localparam int DmaSlvErrData = 0;
  localparam int DmaDecErrData = 1;
  localparam int DmaSlvErrWriteBack = 2;
  localparam int DmaDecErrWriteBack = 3;
  localparam int DmaSplit4k = 4;
  localparam int DmaRingWrap = 5;
  covergroup cg_dma;
    dma: coverpoint dma_event {
      bins slverr_data = {DmaSlvErrData};
      bins decerr_data = {DmaDecErrData};
      bins slverr_write_back = {DmaSlvErrWriteBack};
      bins decerr_write_back = {DmaDecErrWriteBack};
      bins split_at_4k = {DmaSplit4k};
      bins ring_wrap = {DmaRingWrap};
    }
  endgroup

  cg_record      record_cover = new;
  cg_membership  membership_cover = new;
  cg_loss        loss_cover = new;
  cg_corner      corner_cover = new;
  cg_servo_state servo_state_cover = new;
  cg_servo_move  servo_move_cover = new;
  cg_dma         dma_cover = new;

  function automatic void hit_corner(int which);
    corner = which;
    corner_cover.sample();
  endfunction

  function automatic void hit_dma(int which);
    dma_event = which;
    dma_cover.sample();
  endfunction

  // ---------------------------------------------------------------------------
  // Host settings from the APB writes
  // ---------------------------------------------------------------------------

  longint unsigned ring_base;
  int              ring_log2;
  longint unsigned wb_addr;
  bit              neg_step_armed;
  bit              neg_step_old_seen;
  realtime         neg_step_at;
  int              neg_step_epoch;
  int              servo_last;

  function automatic longint unsigned ring_size();
    return 64'd1 << ring_log2;
  endfunction

  function automatic bit [31:0] merged(bit [31:0] old_value);
    bit [31:0] value = old_value;
    for (int b = 0; b < 4; b++) if (apb_req.pstrb[b]) value[8*b+:8] = apb_req.pwdata[8*b+:8];
    return value;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base      = 0;
      ring_log2      = 12;
      wb_addr        = 0;
      neg_step_armed = 0;
      servo_last     = 0;
    end else if (apb_req.psel && apb_req.penable && apb_rsp.pready && !apb_rsp.pslverr) begin
      if (apb_req.pwrite) begin
        case (apb_req.paddr)
          RingBaseLoAddr: ring_base[31:0] = merged(ring_base[31:0]) & 32'hFFFF_F000;
          RingBaseHiAddr: ring_base[63:32] = merged(ring_base[63:32]);
          RingLog2Addr: begin
            ring_log2 = int'(merged(32'(ring_log2)) & 32'h1F);
            if (ring_log2 < 12) ring_log2 = 12;
            if (ring_log2 > 30) ring_log2 = 30;
          end
          WbAddrLoAddr:   wb_addr[31:0] = merged(wb_addr[31:0]) & 32'hFFFF_FFFC;
          WbAddrHiAddr:   wb_addr[63:32] = merged(wb_addr[63:32]);
          StepSecHiAddr: begin
            automatic bit [31:0] step_high = merged(32'h0);
            if (step_high[15] && elt_tb_pkg::phc != null) begin
              neg_step_armed    = 1;
              neg_step_old_seen = 0;
              neg_step_at       = $realtime;
              neg_step_epoch    = elt_tb_pkg::phc.epoch % 16;
            end
          end
          default:        ;
        endcase
      end else if (apb_req.paddr == ServoStateAddr) begin
        servo_state = int'(apb_rsp.prdata[1:0]);
        servo_state_cover.sample();
        if (servo_state != servo_last) begin
          servo_move = servo_last * 4 + servo_state;
          servo_move_cover.sample();
        end
        servo_last = servo_state;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI bursts, the ring image and the write-back
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int              beats;
    bit              write_back;
  } burst_t;

  burst_t                  bursts_to_fill      [       $];
  burst_t                  bursts_to_answer    [       $];
  burst_t                  filling;
  int                      filled_beats;
  bit                      filling_valid;
  bit              [127:0] beats_waiting       [       $];
  bit              [ 15:0] strobes_waiting     [       $];
  bit              [  7:0] ring_image          [longint unsigned];
  realtime                 written_at          [longint unsigned];
  bit                      have_last_data;
  longint unsigned         last_data_end;
  int                      last_data_beats;

  bit              [ 31:0] log_pointer;
  bit                      have_previous;
  int                      previous_epoch;
  longint                  previous_sec;
  longint                  previous_sixteenths;

  // Last edge of each port clock, for clock stops
  realtime                 port_edge           [NumPorts];
  realtime                 stop_begin          [NumPorts];
  realtime                 stop_end            [NumPorts];
  bit                      queued_after_stop   [NumPorts];

  function automatic void take_beat(bit [127:0] data, bit [15:0] strobe);
    longint unsigned addr;
    addr = filling.addr + 16 * filled_beats;
    for (int i = 0; i < 16; i++) begin
      longint unsigned byte_addr = addr + i;
      if (!strobe[i]) continue;
      if (byte_addr >= ring_base && byte_addr < ring_base + ring_size()) begin
        ring_image[byte_addr-ring_base] = data[8*i+:8];
        written_at[byte_addr-ring_base] = $realtime;
      end
    end
    if (filling.write_back && strobe[wb_addr[3:0]]) begin
      bit [31:0] pointer;
      for (int i = 0; i < 4; i++) pointer[8*i+:8] = data[8*(wb_addr[3:0]+i)+:8];
      decode_to(pointer);
    end
    filled_beats++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_to_fill.delete();
      bursts_to_answer.delete();
      beats_waiting.delete();
      strobes_waiting.delete();
      filling_valid  = 0;
      have_last_data = 0;
      log_pointer    = 0;
      have_previous  = 0;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t burst;
        burst.addr = axi_req.aw.addr;
        burst.beats = int'(axi_req.aw.len) + 1;
        burst.write_back = (axi_req.aw.addr == {wb_addr[63:4], 4'h0}) &&
            !(axi_req.aw.addr >= ring_base && axi_req.aw.addr < ring_base + ring_size());
        bursts_to_fill.push_back(burst);
        bursts_to_answer.push_back(burst);
        if (!burst.write_back) begin
          if (have_last_data && burst.addr == last_data_end) begin
            if (last_data_end % Boundary == 0 && last_data_end != ring_base + ring_size() &&
                last_data_beats < MaxBeats)
              hit_dma(DmaSplit4k);
          end
          if (have_last_data && last_data_end == ring_base + ring_size() && burst.addr == ring_base)
            hit_dma(DmaRingWrap);
          have_last_data  = 1;
          last_data_end   = burst.addr + 16 * burst.beats;
          last_data_beats = burst.beats;
        end
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        beats_waiting.push_back(axi_req.w.data);
        strobes_waiting.push_back(axi_req.w.strb);
      end
      while (beats_waiting.size() > 0 && (filling_valid || bursts_to_fill.size() > 0)) begin
        if (!filling_valid) begin
          filling       = bursts_to_fill.pop_front();
          filled_beats  = 0;
          filling_valid = 1;
        end
        take_beat(beats_waiting.pop_front(), strobes_waiting.pop_front());
        if (filled_beats == filling.beats) filling_valid = 0;
      end
      if (axi_rsp.b_valid && axi_req.b_ready && bursts_to_answer.size() > 0) begin
        automatic burst_t answered = bursts_to_answer.pop_front();
        if (axi_rsp.b_resp == AxiRespSlvErr)
          hit_dma(answered.write_back ? DmaSlvErrWriteBack : DmaSlvErrData);
        if (axi_rsp.b_resp == AxiRespDecErr)
          hit_dma(answered.write_back ? DmaDecErrWriteBack : DmaDecErrData);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Records below the written-back pointer
  // ---------------------------------------------------------------------------

  function automatic bit [7:0] log_byte(bit [31:0] pointer);
    longint unsigned offset = longint'(pointer) & (ring_size() - 1);
    return ring_image.exists(offset) ? ring_image[offset] : 8'h00;
  endfunction

  function automatic realtime log_time(bit [31:0] pointer, int length);
    realtime latest = 0;
    for (int i = 0; i < length; i++) begin
      longint unsigned offset = (longint'(pointer) + i) & (ring_size() - 1);
      if (written_at.exists(offset) && written_at[offset] > latest) latest = written_at[offset];
    end
    return latest;
  endfunction

  function automatic void decode_to(bit [31:0] pointer);
    while (pointer - log_pointer >= 8 && pointer - log_pointer < 32'h8000_0000) begin
      bit [127:0] raw;
      int         length;
      for (int i = 0; i < 8; i++) raw[8*i+:8] = log_byte(log_pointer + i);
      length = raw[3] ? 16 : 8;
      if (pointer - log_pointer < length) break;
      for (int i = 8; i < length; i++) raw[8*i+:8] = log_byte(log_pointer + i);
      decode_record(raw, log_time(log_pointer, length));
      log_pointer += length;
    end
  endfunction

  function automatic void decode_record(bit [127:0] raw, realtime written);
    int     kind = int'(raw[2:0]);
    bit     long_record = raw[3];
    int     port = int'(raw[5:4]);
    int     epoch;
    longint sec;
    longint sixteenths;

    record_kind_size = kind * 2 + int'(long_record);
    record_cover.sample();

    // Time of the record, from its own fields or the previous record
    if (long_record) begin
      epoch      = int'(raw[11:8]);
      sec        = longint'({raw[31:16], raw[63:32]});
      sixteenths = longint'(raw[93:64]) * 16 + longint'(raw[15:12]);
      if (kind == 5 || kind == 6) begin
        membership_cause = kind * 8 + int'(raw[99:97]);
        membership_cover.sample();
      end
    end else begin
      epoch      = previous_epoch;
      sec        = previous_sec;
      sixteenths = previous_sixteenths + longint'(raw[31:8]);
      while (sixteenths >= 64'd16_000_000_000) begin
        sixteenths -= 64'd16_000_000_000;
        sec++;
      end
    end
    have_previous       = 1;
    previous_epoch      = epoch;
    previous_sec        = sec;
    previous_sixteenths = sixteenths;
    if (kind > 3) begin
      if (kind == 5 && raw[99:97] == 3'd1 && port < NumPorts && queued_after_stop[port]) begin
        hit_corner(CornerStopQueued);
        queued_after_stop[port] = 0;
      end
      return;
    end

    // A stamp taken before a second boundary that the PHC had passed when the
    // record went out, so the extension saw the next second
    if (elt_tb_pkg::phc != null && sec < elt_tb_pkg::phc.now.sec &&
        elt_tb_pkg::phc.now.sec - sec < 2 && epoch == elt_tb_pkg::phc.epoch % 16) begin
      hit_corner(CornerRollover);
      if (sec % 1024 == 1023) hit_corner(CornerRollover1024);
    end

    // Records of the old epoch still going out after a negative step applied
    if (neg_step_armed) begin
      if (epoch == neg_step_epoch && written > neg_step_at + StepLead) neg_step_old_seen = 1;
      if (epoch != neg_step_epoch && neg_step_old_seen) begin
        hit_corner(CornerNegStepInFlight);
        neg_step_armed = 0;
      end
    end

    // Records of a port that left the log after its clock had stopped
    if (port < NumPorts && stop_begin[port] > 0 && written > stop_begin[port] + StoppedAfter &&
        (stop_end[port] == 0 || written < stop_end[port]))
      queued_after_stop[port] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Port side: clock stops, decisions at a SOF, Syncs under backpressure
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    bit        in_frame;
    int        beat;
    bit [ 7:0] header   [64];
    bit [15:0] stalled;

    always @(posedge port_clk[p]) begin
      if (stop_begin[p] > 0 && $realtime - port_edge[p] > StoppedAfter && stop_end[p] == 0)
        stop_end[p] = $realtime;
      port_edge[p] = $realtime;
    end

    // A clock with no edge for a while has stopped, and a new stop begins
    always begin
      #(StoppedAfter);
      if (port_edge[p] > 0 && $realtime - port_edge[p] > StoppedAfter &&
          (stop_begin[p] < port_edge[p])) begin
        stop_begin[p] = port_edge[p];
        stop_end[p]   = 0;
      end
    end

    always @(posedge port_clk[p]) begin
      if (!port_rst_n[p]) begin
        in_frame = 0;
        beat     = 0;
        stalled  = 0;
      end else begin
        if (tx_mac[p].tvalid && !tx_mac_ready[p] && beat < 16) stalled[beat] = 1;
        if (tx_mac[p].tvalid && tx_mac_ready[p]) begin
          if (!in_frame && decision[p].valid)
            hit_corner(decision[p].is_abort ? CornerAbortAtSof : CornerCommitAtSof);
          if (beat < 8) begin
            for (int i = 0; i < 8; i++) header[8*beat+i] = tx_mac[p].tdata[8*i+:8];
          end
          if (beat == 3 && sync_ethernet(header) && (stalled[2] || stalled[3]))
            hit_corner(CornerSyncStraddleEth);
          if (beat == 7 && sync_udp(header) && (stalled[6] || stalled[7]))
            hit_corner(CornerSyncStraddleUdp);
          in_frame = !tx_mac[p].tlast;
          beat     = tx_mac[p].tlast ? 0 : beat + 1;
          if (tx_mac[p].tlast) stalled = 0;
        end
      end
    end
  end

  // One-step Syncs in the two encapsulations of the specification
  function automatic bit sync_ethernet(bit [7:0] h[64]);
    return h[12] == 8'h88 && h[13] == 8'hF7 && h[14][3:0] == 4'd0 && h[15][3:0] == 4'd2 &&
        !h[20][1];
  endfunction

  function automatic bit sync_udp(bit [7:0] h[64]);
    return h[12] == 8'h08 && h[13] == 8'h00 && h[14] == 8'h45 && h[23] == 8'd17 &&
        h[36] == 8'h01 && h[37] == 8'h3F && h[42][3:0] == 4'd0 && h[43][3:0] == 4'd2 &&
        !h[48][1];
  endfunction

  // ---------------------------------------------------------------------------
  // Losses, from the scoreboard once the test is over
  // ---------------------------------------------------------------------------

  final begin
    if (elt_tb_pkg::sb != null && elt_tb_pkg::sb.gap_total > 0) begin
      foreach (elt_tb_pkg::sb.events[i]) begin
        if (!elt_tb_pkg::sb.events[i].matched) begin
          lost_stream = elt_tb_pkg::sb.events[i].port * 2;
          loss_cover.sample();
        end
      end
      if (elt_tb_pkg::ptp != null) begin
        foreach (elt_tb_pkg::ptp.rx_frames[i]) begin
          if (elt_tb_pkg::ptp.rx_frames[i].event_expected && !elt_tb_pkg::ptp.rx_frames[i].matched) begin
            lost_stream = elt_tb_pkg::ptp.rx_frames[i].port * 2 + 1;
            loss_cover.sample();
          end
        end
      end
    end
  end
endmodule
