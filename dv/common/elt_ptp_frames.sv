// PTP test frames and a byte-offset model of the one-step and RX rules
package elt_ptp_frames;

  typedef bit [7:0] byte_q_t[$];

  typedef enum int {
    FrameEthernet,
    FrameUdp,
    FrameVlan,
    FrameIpOptions,
    FrameUdpOtherPort,
    FrameTcpPort319,
    FrameOther,
    NumFrameKinds
  } frame_kind_e;

  typedef struct {
    frame_kind_e kind;
    int          msg_type;
    int          version;
    bit          two_step;
    int          length;
  } frame_spec_t;

  // Encapsulations as the specification gives them
  localparam int EthernetPtpOffset = 14;
  localparam int UdpPtpOffset = 42;
  localparam int UdpChecksumOffset = 40;
  localparam int FlagsOffset = 6;
  localparam int CorrectionOffset = 8;
  localparam int SequenceOffset = 30;
  localparam int OriginOffset = 34;
  localparam int DomainOffset = 4;
  localparam int PtpSyncLength = 44;

  typedef struct {
    bit ptp;
    bit udp;
    int start;
    int msg_type;
    bit two_step;
    int domain;
    int sequence_id;
  } ptp_view_t;

  // Data and keep of one 8-byte beat of a frame, random past its end. They
  // are kept two-state, because Verilator draws a random start value for a
  // four-state call temporary and so shifts the bench's random stream.
  typedef struct packed {
    bit [7:0]  keep;
    bit [63:0] data;
  } beat_bytes_t;

  function automatic beat_bytes_t frame_beat(input byte_q_t bytes, input int index);
    beat_bytes_t beat;
    beat.data = {$urandom, $urandom};
    beat.keep = '0;
    for (int lane = 0; lane < 8; lane++) begin
      if (8 * index + lane < bytes.size()) begin
        beat.data[8*lane+:8] = bytes[8*index+lane];
        beat.keep[lane]      = 1'b1;
      end
    end
    return beat;
  endfunction

  function automatic bit [7:0] random_byte();
    return 8'($urandom);
  endfunction

  function automatic void put16(ref byte_q_t bytes, input int offset, input int value);
    bytes[offset]   = 8'(value >> 8);
    bytes[offset+1] = 8'(value);
  endfunction

  // PTP header and Sync body at start, random where the rules do not look
  function automatic void put_ptp(ref byte_q_t bytes, input int start, input frame_spec_t spec);
    bytes[start]   = {4'($urandom), 4'(spec.msg_type)};
    bytes[start+1] = {4'($urandom), 4'(spec.version)};
    put16(bytes, start + 2, PtpSyncLength);
    bytes[start+FlagsOffset] = {random_byte()} & 8'hFD | (spec.two_step ? 8'h02 : 8'h00);
  endfunction

  function automatic byte_q_t make_frame(frame_spec_t spec);
    byte_q_t bytes;
    int      length;
    int      start;
    length = spec.length;
    for (int i = 0; i < length || i < 128; i++) bytes.push_back(random_byte());

    unique case (spec.kind)
      FrameEthernet: begin
        put16(bytes, 12, 16'h88F7);
        put_ptp(bytes, EthernetPtpOffset, spec);
      end
      FrameVlan: begin
        put16(bytes, 12, 16'h8100);
        put16(bytes, 16, 16'h88F7);
        put_ptp(bytes, 18, spec);
      end
      FrameUdp, FrameIpOptions, FrameUdpOtherPort, FrameTcpPort319: begin
        start = (spec.kind == FrameIpOptions) ? 4 : 0;
        put16(bytes, 12, 16'h0800);
        bytes[14] = (spec.kind == FrameIpOptions) ? 8'h46 : 8'h45;
        bytes[23] = (spec.kind == FrameTcpPort319) ? 8'd6 : 8'd17;
        put16(bytes, 36 + start, (spec.kind == FrameUdpOtherPort) ? 320 : 319);
        put_ptp(bytes, UdpPtpOffset + start, spec);
      end
      default: begin
        put16(bytes, 12, 16'h0800);
        bytes[14] = 8'h45;
        bytes[23] = 8'd6;
      end
    endcase

    // A truncated frame keeps its first bytes
    while (bytes.size() > length) void'(bytes.pop_back());
    return bytes;
  endfunction

  function automatic int get16(byte_q_t bytes, int offset);
    return {bytes[offset], bytes[offset+1]};
  endfunction

  // Independent reading of a frame by byte offsets. Fields past the end read 0.
  function automatic ptp_view_t view(byte_q_t bytes);
    ptp_view_t result;
    byte_q_t   padded;
    padded = bytes;
    while (padded.size() < 128) padded.push_back(8'h00);
    result = '{default: 0};
    if (get16(padded, 12) == 16'h88F7) begin
      result.ptp   = 1'b1;
      result.start = EthernetPtpOffset;
    end else if (get16(
        padded, 12
      ) == 16'h0800 && padded[14] == 8'h45 && padded[23] == 8'd17 && get16(
        padded, 36
      ) == 319) begin
      result.ptp   = 1'b1;
      result.udp   = 1'b1;
      result.start = UdpPtpOffset;
    end
    if (result.ptp && padded[result.start+1][3:0] != 4'd2) result.ptp = 1'b0;
    if (result.ptp) begin
      result.msg_type    = padded[result.start][3:0];
      result.two_step    = padded[result.start+FlagsOffset][1];
      result.domain      = padded[result.start+DomainOffset];
      result.sequence_id = get16(padded, result.start + SequenceOffset);
    end
    return result;
  endfunction

  // Expected frame at the MAC for a SOF stamp of seconds, ns and 1/16 ns
  function automatic byte_q_t one_step(byte_q_t bytes, bit stamped, longint sec, longint ns,
                                       int subns);
    byte_q_t result;
    ptp_view_t ptp;
    bit [79:0] origin;
    bit [63:0] correction;
    result = bytes;
    ptp = view(bytes);
    if (!stamped || !ptp.ptp || ptp.msg_type != 0) return result;

    if (ptp.udp) begin
      for (int i = 0; i < 2; i++) begin
        if (UdpChecksumOffset + i < result.size()) result[UdpChecksumOffset+i] = 8'h00;
      end
    end
    if (ptp.two_step) return result;

    origin = {48'(sec), 32'(ns)};
    correction = 64'(subns) * 64'd4096;
    for (int i = 0; i < 8; i++) begin
      if (ptp.start + CorrectionOffset + i < result.size()) begin
        result[ptp.start+CorrectionOffset+i] = correction[63-8*i-:8];
      end
    end
    for (int i = 0; i < 10; i++) begin
      if (ptp.start + OriginOffset + i < result.size()) begin
        result[ptp.start+OriginOffset+i] = origin[79-8*i-:8];
      end
    end
    return result;
  endfunction

  // An RX event needs a PTP event message whose sequenceId arrived whole
  function automatic bit rx_event_expected(byte_q_t bytes);
    ptp_view_t ptp;
    ptp = view(bytes);
    return ptp.ptp && ptp.msg_type <= 3 && bytes.size() >= ptp.start + SequenceOffset + 2;
  endfunction

  // Random frame of one kind, sometimes cut short but never inside a field
  // that decides a rewrite
  function automatic frame_spec_t random_spec(frame_kind_e kind, bit rx_types);
    frame_spec_t spec;
    int          start;
    int          full;
    spec.kind = kind;
    case ($urandom_range(
      9
    ))
      0: spec.msg_type = rx_types ? $urandom_range(1, 3) : 1;
      1: spec.msg_type = 8 + $urandom_range(0, 5);
      default: spec.msg_type = rx_types ? $urandom_range(0, 3) : 0;
    endcase
    spec.version = ($urandom_range(9) == 0) ? 1 : 2;
    spec.two_step = 1'($urandom_range(2) == 0);
    start = (kind == FrameEthernet) ? EthernetPtpOffset : UdpPtpOffset;
    full = start + PtpSyncLength;
    case ($urandom_range(
      9
    ))
      0: spec.length = $urandom_range(start + FlagsOffset + 1, full - 1);
      1: spec.length = full + $urandom_range(100, 400);
      default: spec.length = full + $urandom_range(0, 24);
    endcase
    if (kind == FrameOther) spec.length = $urandom_range(1, 80);
    // Keep the sequenceId whole or absent
    if (spec.length == start + SequenceOffset + 1) spec.length++;
    return spec;
  endfunction

  // PTP over Ethernet and over UDP in a share (percent) of frames each, any
  // other kind in the rest
  function automatic frame_spec_t random_frame_spec(input int share, input bit rx_types);
    int pick;
    pick = $urandom_range(99);
    if (pick < share) return random_spec(FrameEthernet, rx_types);
    if (pick < 2 * share) return random_spec(FrameUdp, rx_types);
    return random_spec(frame_kind_e'($urandom_range(FrameVlan, FrameOther)), rx_types);
  endfunction
endpackage
