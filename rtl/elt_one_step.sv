// One-step engine: rewrites PTP version 2 Sync messages on the TX wires
//
// Beats are counted at the MAC handshake, and two flags say whether the frame
// still matches a Sync and whether it came over UDP. The SOF stamp is copied
// whole in the SOF cycle, and a frame is rewritten only if that copy was
// loaded, so a frame is either rewritten throughout with its own SOF stamp or
// passed unchanged. The copy is also the stamp of the port's SOF event. Each
// patched byte is picked by beat position from the copy, with at most one bit
// or nibble of its own beat, so a beat held by backpressure is patched the
// same way in every cycle it waits.
module elt_one_step
  import elt_pkg::*;
#(
  parameter type axis_tx_t = elt_axis_tx_t
) (
  input  logic                    port_clk,
  input  logic                    stream_rst_n,

  // SOF stamp from the TX stamp unit, in the SOF cycle
  input  logic                    sof_stamp_valid,
  input  elt_capture_t            sof_stamp,
  input  logic [HighSecWidth-1:0] sof_high_sec,
  input  logic                    time_valid,

  // Stream
  input  axis_tx_t                tx_in,
  input  logic                    tx_ready,
  output axis_tx_t                tx_out,

  // SOF stamp copy, from the cycle after sof_stamp_valid
  output elt_capture_t            sof_copy
);

  localparam int unsigned Lanes = AxisKeepWidth;
  localparam int unsigned BeatWidth = 4;
  localparam int unsigned OriginBytes = 10;
  localparam int unsigned CorrectionBytes = 8;

  // Field bytes seen from the start of the frame
  localparam logic [15:0] EtherTypePtp = 16'h88F7;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [7:0] Ipv4VersionIhl = 8'h45;
  localparam logic [7:0] ProtocolUdp = 8'd17;
  localparam logic [15:0] PtpEventPort = 16'd319;
  localparam logic [3:0] MessageSync = 4'd0;
  localparam logic [3:0] VersionPtp = 4'd2;
  localparam int unsigned TwoStepBit = 1;

  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [Lanes-1:0][7:0] lanes_t;

  typedef struct packed {
    logic [EpochWidth-1:0]   epoch;
    logic [HighSecWidth-1:0] high_sec;
    logic [LowSecWidth-1:0]  sec;
    logic [NsWidth-1:0]      ns;
    logic [SubNsWidth-1:0]   subns;
  } stamp_t;

  lanes_t in_bytes;
  beat_t  beat_q;
  logic   beat;
  logic   sof;

  assign in_bytes = tx_in.tdata;
  assign beat = tx_in.tvalid && tx_ready;
  assign sof = beat && beat_q == '0;

  // Beat count and match flags. A flag is only used in a later beat of its
  // frame, so it is only used when read from a full beat. A decision made
  // within a beat checks tkeep of the lanes it reads, because the last beat
  // can end before them.
  logic match_q;
  logic udp_q;
  logic stamped_q;
  logic ethernet_sync;
  logic ipv4;

  assign ethernet_sync = {in_bytes[4], in_bytes[5]} == EtherTypePtp &&
      in_bytes[6][3:0] == MessageSync && in_bytes[7][3:0] == VersionPtp;
  assign ipv4 = {in_bytes[4], in_bytes[5]} == EtherTypeIpv4 && in_bytes[6] == Ipv4VersionIhl;

  always_ff @(posedge port_clk or negedge stream_rst_n) begin
    if (!stream_rst_n) begin
      beat_q  <= '0;
      match_q <= 1'b0;
      udp_q   <= 1'b0;
    end else if (beat) begin
      if (tx_in.tlast) begin
        beat_q <= '0;
      end else if (beat_q != '1) begin
        beat_q <= beat_q + 1'b1;
      end

      case (beat_q)
        beat_t'(1): begin
          match_q <= ethernet_sync || ipv4;
          udp_q   <= ipv4;
        end
        beat_t'(2): begin
          if (udp_q) begin
            match_q <= match_q && in_bytes[7] == ProtocolUdp;
          end else begin
            match_q <= match_q && !in_bytes[4][TwoStepBit];
          end
        end
        beat_t'(4): begin
          if (udp_q) begin
            match_q <= match_q && {in_bytes[4], in_bytes[5]} == PtpEventPort;
          end
        end
        beat_t'(5): begin
          if (udp_q) begin
            match_q <= match_q && in_bytes[2][3:0] == MessageSync && in_bytes[3][3:0] == VersionPtp;
          end
        end
        beat_t'(6): begin
          if (udp_q) begin
            match_q <= match_q && !in_bytes[0][TwoStepBit];
          end
        end
        default: ;
      endcase
    end
  end

  // A frame is rewritten if the TX stamp unit stamped its SOF from a local
  // time that has been set since the last reset or restart
  always_ff @(posedge port_clk or negedge stream_rst_n) begin
    if (!stream_rst_n) begin
      stamped_q <= 1'b0;
    end else if (sof) begin
      stamped_q <= sof_stamp_valid && time_valid;
    end
  end

  // Stamp copy, held as its complement like the TX stamp unit's event stamp,
  // so that both take one set of inverters on the adder and the patch
  // multiplexers read the flip-flops' inverted outputs
  logic   stamp_clk;
  stamp_t stamp_n_q;
  stamp_t stamp_q;

  elt_clock_gate u_stamp_gate (
    .clk        (port_clk),
    .enable     (sof_stamp_valid),
    .test_enable(1'b0),
    .gated_clk  (stamp_clk)
  );

  always_ff @(posedge stamp_clk) begin
    stamp_n_q.epoch    <= ~sof_stamp.epoch;
    stamp_n_q.high_sec <= ~sof_high_sec;
    stamp_n_q.sec      <= ~sof_stamp.sec;
    stamp_n_q.ns       <= ~sof_stamp.ns;
    stamp_n_q.subns    <= ~sof_stamp.subns;
  end

  assign stamp_q = ~stamp_n_q;

  always_comb begin
    sof_copy.epoch = stamp_q.epoch;
    sof_copy.sec   = stamp_q.sec;
    sof_copy.ns    = stamp_q.ns;
    sof_copy.subns = stamp_q.subns;
  end

  // The lane no field lives in
  logic unused_fields;
  assign unused_fields = ^in_bytes[1];

  // Field bytes, first byte on the wire at index 0
  logic [    OriginBytes*8-1:0] origin;
  logic [CorrectionBytes*8-1:0] correction;

  assign origin = {stamp_q.high_sec, stamp_q.sec, 2'b00, stamp_q.ns};
  // correctionField counts 2^-16 ns, so the 1/16 ns nibble lands at bit 12
  assign correction = 64'(stamp_q.subns) << 12;

  function automatic logic [7:0] origin_byte(int unsigned index);
    return origin[(OriginBytes-1-index)*8+:8];
  endfunction

  function automatic logic [7:0] correction_byte(int unsigned index);
    return correction[(CorrectionBytes-1-index)*8+:8];
  endfunction

  // Patch by beat position
  lanes_t             patch;
  logic   [Lanes-1:0] patch_lanes;

  always_comb begin
    patch       = '0;
    patch_lanes = '0;

    if (stamped_q && match_q) begin
      if (!udp_q) begin
        case (beat_q)
          beat_t'(2): begin
            if (tx_in.tkeep[4] && !in_bytes[4][TwoStepBit]) begin
              patch_lanes = 8'hC0;
            end
          end
          beat_t'(3): begin
            patch_lanes = 8'h3F;
            for (int lane = 0; lane < 6; lane++) begin
              patch[lane] = correction_byte(lane + 2);
            end
          end
          beat_t'(6): begin
            patch_lanes = 8'hFF;
            for (int lane = 0; lane < 8; lane++) begin
              patch[lane] = origin_byte(lane);
            end
          end
          beat_t'(7): begin
            patch_lanes = 8'h03;
            for (int lane = 0; lane < 2; lane++) begin
              patch[lane] = origin_byte(lane + 8);
            end
          end
          default: ;
        endcase
      end else begin
        case (beat_q)
          beat_t'(5): begin
            if (&tx_in.tkeep[3:2] && in_bytes[2][3:0] == MessageSync &&
                in_bytes[3][3:0] == VersionPtp) begin
              patch_lanes = 8'h03;
            end
          end
          beat_t'(6): begin
            if (tx_in.tkeep[0] && !in_bytes[0][TwoStepBit]) begin
              patch_lanes = 8'hFC;
            end
          end
          beat_t'(7): begin
            patch_lanes = 8'h03;
            for (int lane = 0; lane < 2; lane++) begin
              patch[lane] = correction_byte(lane + 6);
            end
          end
          beat_t'(9): begin
            patch_lanes = 8'hF0;
            for (int lane = 4; lane < 8; lane++) begin
              patch[lane] = origin_byte(lane - 4);
            end
          end
          beat_t'(10): begin
            patch_lanes = 8'h3F;
            for (int lane = 0; lane < 6; lane++) begin
              patch[lane] = origin_byte(lane + 4);
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Stream out
  always_comb begin
    tx_out = tx_in;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (patch_lanes[lane]) begin
        tx_out.tdata[lane*8+:8] = patch[lane];
      end
    end
  end

`ifndef SYNTHESIS
  a_count_saturates :
  assert property (@(posedge port_clk) disable iff (!stream_rst_n)
    stream_rst_n && beat && !tx_in.tlast |=> beat_q != '0)
  else $error("beat count wrapped inside a frame");

  a_controls_pass :
  assert property (@(posedge port_clk)
    tx_out.tvalid == tx_in.tvalid && tx_out.tlast == tx_in.tlast && tx_out.tkeep == tx_in.tkeep &&
        tx_out.tuser == tx_in.tuser)
  else $error("one-step engine changed a control field");

  a_stamp_at_sof :
  assert property (@(posedge port_clk) disable iff (!stream_rst_n) sof_stamp_valid |-> sof)
  else $error("SOF stamp away from the SOF handshake");
`endif

endmodule
