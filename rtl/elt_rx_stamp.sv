// RX stamp unit: SOF sideband stamp and PTP event messages
//
// The stream passes from rx_mac to rx_client on wires. A frame reaches the
// client only if its first beat was taken, so after a port reset we follow
// frame boundaries at rx_mac and drop a frame that began before the stream
// opened. At the SOF we load one copy of local time minus the ingress latency
// through a clock gate, and the sideband of the last beat reads that copy. A
// parser on the taken beats raises the RX event the cycle after the beat
// holding sequenceId. The frontier is the live difference, held at the copy
// while a frame may still give an event.
module elt_rx_stamp
  import elt_pkg::*;
#(
  parameter elt_cfg_t Cfg = DefaultCfg,
  parameter type axis_rx_t = elt_axis_rx_t,
  parameter type axis_rx_client_t = elt_axis_rx_client_t
) (
  input  logic                  port_clk,
  input  logic                  port_rst_n,
  input  logic                  stream_rst_n,
  input  logic                  track_rst_n,

  // Settings (port clock, quasi-static)
  input  elt_port_cfg_t         port_cfg,

  // Local time
  input  elt_port_time_t        local_time,
  input  logic [EpochWidth-1:0] local_epoch,
  input  logic                  local_locked,
  input  logic                  time_valid,

  // Stream
  input  axis_rx_t              rx_mac,
  output axis_rx_client_t       rx_client,

  // Event stream
  output elt_rx_event_t         rx_event,
  output elt_capture_t          rx_frontier
);

  localparam int unsigned LatencyFracWidth = 8;
  localparam int unsigned LowNsWidth = LatencyWidth - LatencyFracWidth;
  localparam int unsigned UpperNsWidth = NsWidth - LowNsWidth;
  localparam int unsigned SubNsShift = LatencyFracWidth - SubNsWidth;
  localparam int unsigned Lanes = AxisKeepWidth;
  localparam int unsigned BeatWidth = 4;

  localparam logic [UpperNsWidth-1:0] LastUpperNs = UpperNsWidth'((32'(NsPerSec) >> LowNsWidth) - 32'd1);

  localparam logic [15:0] EtherTypePtp = 16'h88F7;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [7:0] Ipv4VersionIhl = 8'h45;
  localparam logic [7:0] ProtocolUdp = 8'd17;
  localparam logic [15:0] PtpEventPort = 16'd319;
  localparam logic [3:0] VersionPtp = 4'd2;

  // Where sequenceId ends
  localparam logic [BeatWidth-1:0] EthernetSequenceBeat = 4'd5;
  localparam logic [BeatWidth-1:0] UdpSequenceBeat = 4'd9;
  localparam int unsigned EthernetSequenceLastLane = 5;
  localparam int unsigned UdpSequenceLastLane = 1;

  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [Lanes-1:0][7:0] lanes_t;

  typedef struct packed {
    logic                    locked;
    logic [EpochWidth-1:0]   epoch;
    logic [HighSecWidth-1:0] high_sec;
    logic [LowSecWidth-1:0]  sec;
    logic [NsWidth-1:0]      ns;
    logic [SubNsWidth-1:0]   subns;
  } stamp_t;

  // Ingress subtract
  // The latency is below 128 ns, so only the low 7 ns bits and the kept
  // fraction are subtracted. The upper ns, seconds and high seconds take the
  // borrow through decrements formed beside it.
  logic   [    LatencyWidth:0] low_diff;
  logic   [  UpperNsWidth-1:0] upper_ns;
  logic   [  UpperNsWidth-1:0] upper_next;
  logic                        borrow;
  logic                        underflow;
  logic                        sec_wrap;
  stamp_t                      now;

  // Borrow select on the nanosecond part, so that the fraction's borrow only
  // picks a result
  logic   [LatencyFracWidth:0] frac_diff;
  logic   [      LowNsWidth:0] ns_diff;
  logic   [      LowNsWidth:0] ns_diff_down;

  assign upper_ns = local_time.ns[NsWidth-1:LowNsWidth];

  assign frac_diff = {1'b0, local_time.frac[PortFracWidth-1-:LatencyFracWidth]} -
      {1'b0, port_cfg.ingress[LatencyFracWidth-1:0]};
  assign ns_diff = {1'b0, local_time.ns[LowNsWidth-1:0]} -
      {1'b0, port_cfg.ingress[LatencyWidth-1:LatencyFracWidth]};
  assign ns_diff_down = ns_diff - 1'b1;
  assign low_diff = {
    frac_diff[LatencyFracWidth] ? ns_diff_down : ns_diff, frac_diff[LatencyFracWidth-1:0]
  };
  assign borrow = low_diff[LatencyWidth];
  assign underflow = borrow && upper_ns == '0;
  assign sec_wrap = underflow && local_time.sec == '0;

  // Decrements are cut into 8-bit groups whose borrows come from all-zeros
  // checks, because a ripple through 23 or 38 bits misses the clock
  localparam int unsigned StepGroup = 8;
  localparam int unsigned StepWidth = 40;

  function automatic logic [StepWidth-1:0] decrement(input logic [StepWidth-1:0] value);
    logic [StepWidth-1:0] result;
    logic                 borrow_in;
    borrow_in = 1'b1;
    for (int unsigned g = 0; g < StepWidth / StepGroup; g++) begin
      result[g*StepGroup+:StepGroup] = value[g*StepGroup+:StepGroup] - StepGroup'(borrow_in);
      borrow_in = borrow_in && !(|value[g*StepGroup+:StepGroup]);
    end
    return result;
  endfunction

  logic [  StepWidth-1:0] upper_down;
  logic [  StepWidth-1:0] high_sec_down;
  logic [LowSecWidth-1:0] sec_down;
  logic                   unused_step_bits;

  assign upper_down = decrement(StepWidth'(upper_ns));
  assign high_sec_down = decrement(StepWidth'(local_time.high_sec));
  assign sec_down = local_time.sec - 1'b1;
  assign unused_step_bits = ^{upper_down[StepWidth-1:UpperNsWidth],
                              high_sec_down[StepWidth-1:HighSecWidth]};

  always_comb begin
    upper_next = upper_ns;
    if (underflow) begin
      upper_next = LastUpperNs;
    end else if (borrow) begin
      upper_next = upper_down[UpperNsWidth-1:0];
    end
  end

  always_comb begin
    now.locked   = local_locked;
    now.epoch    = local_epoch;
    now.high_sec = sec_wrap ? high_sec_down[HighSecWidth-1:0] : local_time.high_sec;
    now.sec      = underflow ? sec_down : local_time.sec;
    now.ns       = {upper_next, low_diff[LatencyWidth-1:LatencyFracWidth]};
    now.subns    = low_diff[LatencyFracWidth-1:SubNsShift];
  end

  // Frame boundaries at rx_mac
  // This runs through a port reset, so that the rest of a frame that began
  // before the stream opened is recognized and dropped. Its reset, taken only
  // when both the port and the core are reset, leaves it inside a frame of
  // unknown length, which drops beats up to the first tlast.
  logic mac_in_frame_q;
  logic pass_q;
  logic take;

  always_ff @(posedge port_clk or negedge track_rst_n) begin
    if (!track_rst_n) begin
      mac_in_frame_q <= 1'b1;
    end else if (rx_mac.tvalid) begin
      mac_in_frame_q <= !rx_mac.tlast;
    end
  end

  // A frame passes if the stream was open at its first beat
  always_ff @(posedge port_clk or negedge stream_rst_n) begin
    if (!stream_rst_n) begin
      pass_q <= 1'b0;
    end else if (rx_mac.tvalid && !mac_in_frame_q) begin
      pass_q <= 1'b1;
    end
  end

  // The stream gate closes the client side as soon as the port reset falls
  assign take = rx_mac.tvalid && stream_rst_n && (pass_q || !mac_in_frame_q);

  // Beat count and match flags
  lanes_t in_bytes;
  beat_t  beat_q;
  logic   sof;
  logic   match_q;
  logic   udp_q;
  logic   stamped_q;
  logic   sideband_q;
  logic   ethernet_event;
  logic   ipv4;
  logic   sequence_beat;

  assign in_bytes = rx_mac.tdata;
  assign sof = take && beat_q == '0;

  assign ethernet_event = {in_bytes[4], in_bytes[5]} == EtherTypePtp &&
      in_bytes[6][3:2] == 2'b00 && in_bytes[7][3:0] == VersionPtp;
  assign ipv4 = {in_bytes[4], in_bytes[5]} == EtherTypeIpv4 && in_bytes[6] == Ipv4VersionIhl;
  assign sequence_beat = match_q && beat_q == (udp_q ? UdpSequenceBeat : EthernetSequenceBeat);

  always_ff @(posedge port_clk or negedge stream_rst_n) begin
    if (!stream_rst_n) begin
      beat_q  <= '0;
      match_q <= 1'b0;
      udp_q   <= 1'b0;
    end else if (take) begin
      if (rx_mac.tlast) begin
        beat_q <= '0;
      end else if (beat_q != '1) begin
        beat_q <= beat_q + 1'b1;
      end

      // A frame stops holding the frontier once it cannot give an event
      if (rx_mac.tlast || sequence_beat) begin
        match_q <= 1'b0;
      end else begin
        case (beat_q)
          beat_t'(0): begin
            match_q <= 1'b1;
          end
          beat_t'(1): begin
            match_q <= ethernet_event || ipv4;
            udp_q   <= ipv4;
          end
          beat_t'(2): begin
            if (udp_q) begin
              match_q <= match_q && in_bytes[7] == ProtocolUdp;
            end
          end
          beat_t'(4): begin
            if (udp_q) begin
              match_q <= match_q && {in_bytes[4], in_bytes[5]} == PtpEventPort;
            end
          end
          beat_t'(5): begin
            if (udp_q) begin
              match_q <= match_q && in_bytes[2][3:2] == 2'b00 && in_bytes[3][3:0] == VersionPtp;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // The stamp of a frame in flight is dropped by a core reset as well. Local
  // time that has not been set since a reset or restart still gives events,
  // which the log marks by their lock flag, but no sideband.
  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      stamped_q  <= 1'b0;
      sideband_q <= 1'b0;
    end else if (sof) begin
      stamped_q  <= port_cfg.enable;
      sideband_q <= port_cfg.enable && time_valid;
    end
  end

  // Stamp copy, loaded at every SOF. It holds the complement, so that the
  // sideband and the event leave from the flip-flops' inverted outputs.
  logic   stamp_clk;
  stamp_t stamp_n_q;
  stamp_t stamp_q;

  elt_clock_gate u_stamp_gate (
    .clk        (port_clk),
    .enable     (sof),
    .test_enable(1'b0),
    .gated_clk  (stamp_clk)
  );

  always_ff @(posedge stamp_clk) begin
    stamp_n_q <= ~now;
  end

  assign stamp_q = ~stamp_n_q;

  // messageType and domainNumber
  logic       type_load;
  logic       domain_load;
  logic       type_clk;
  logic       domain_clk;
  logic [3:0] msg_type_q;
  logic [7:0] domain_q;

  assign type_load   = take && (beat_q == beat_t'(1) || (udp_q && beat_q == beat_t'(5)));
  assign domain_load = take && beat_q == (udp_q ? beat_t'(5) : beat_t'(2));

  elt_clock_gate u_type_gate (
    .clk        (port_clk),
    .enable     (type_load),
    .test_enable(1'b0),
    .gated_clk  (type_clk)
  );

  elt_clock_gate u_domain_gate (
    .clk        (port_clk),
    .enable     (domain_load),
    .test_enable(1'b0),
    .gated_clk  (domain_clk)
  );

  always_ff @(posedge type_clk) begin
    msg_type_q <= (beat_q == beat_t'(1)) ? in_bytes[6][3:0] : in_bytes[2][3:0];
  end

  always_ff @(posedge domain_clk) begin
    domain_q <= udp_q ? in_bytes[6] : in_bytes[2];
  end

  // sequenceId, from the beat that ends it
  logic        sequence_load;
  logic        sequence_clk;
  logic [15:0] sequence_q;

  assign sequence_load = take && sequence_beat;

  elt_clock_gate u_sequence_gate (
    .clk        (port_clk),
    .enable     (sequence_load),
    .test_enable(1'b0),
    .gated_clk  (sequence_clk)
  );

  always_ff @(posedge sequence_clk) begin
    sequence_q <= udp_q ? {in_bytes[0], in_bytes[1]} : {in_bytes[4], in_bytes[5]};
  end

  // Event, a cycle after the sequenceId beat, if the frame did not end inside it
  logic event_valid_q;
  logic sequence_whole;

  assign sequence_whole = udp_q ? rx_mac.tkeep[UdpSequenceLastLane] :
      rx_mac.tkeep[EthernetSequenceLastLane];

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= take && stamped_q && sequence_beat && sequence_whole;
    end
  end

  always_comb begin
    rx_event.valid = event_valid_q;
    rx_event.stamp.epoch = stamp_q.epoch;
    rx_event.stamp.sec = stamp_q.sec;
    rx_event.stamp.ns = stamp_q.ns;
    rx_event.stamp.subns = stamp_q.subns;
    rx_event.locked = stamp_q.locked;
    rx_event.ptp.msg_type = msg_type_q;
    rx_event.ptp.reserved = '0;
    rx_event.ptp.domain = domain_q;
    rx_event.ptp.sequence_id = sequence_q;
  end

  // Frontier
  logic         event_pending;
  elt_capture_t live_frontier;

  assign event_pending = (stamped_q && match_q) || event_valid_q;

  always_comb begin
    if (event_pending) begin
      live_frontier.epoch = stamp_q.epoch;
      live_frontier.sec   = stamp_q.sec;
      live_frontier.ns    = stamp_q.ns;
      live_frontier.subns = stamp_q.subns;
    end else begin
      live_frontier.epoch = now.epoch;
      live_frontier.sec   = now.sec;
      live_frontier.ns    = now.ns;
      live_frontier.subns = now.subns;
    end
  end

  // Local time is cleared only on the event writer's reset edge, so the live
  // value never offers cleared time to a running writer
  assign rx_frontier = live_frontier;

  // Client stream with the sideband on the last beat. A frame of one beat
  // ends before its copy is loaded and gets no sideband, which costs nothing
  // real, because no Ethernet frame is that short.
  always_comb begin
    rx_client              = '0;
    rx_client.tvalid       = take;
    rx_client.tdata        = rx_mac.tdata;
    rx_client.tkeep        = rx_mac.tkeep;
    rx_client.tlast        = rx_mac.tlast;
    rx_client.tuser        = rx_mac.tuser;
    rx_client.stamp.valid  = take && rx_mac.tlast && !sof && sideband_q;
    rx_client.stamp.sof_valid = Cfg.HasHist && take && !sof && sideband_q;
    rx_client.stamp.locked = stamp_q.locked;
    rx_client.stamp.epoch  = stamp_q.epoch;
    rx_client.stamp.sec    = {stamp_q.high_sec, stamp_q.sec};
    rx_client.stamp.ns     = stamp_q.ns;
    rx_client.stamp.subns  = stamp_q.subns;
  end

  // Egress latency and the bytes no field lives in
  logic unused_fields;
  assign unused_fields = ^port_cfg.egress;

`ifndef SYNTHESIS
  a_grouped_decrement :
  assert property (@(posedge port_clk)
    high_sec_down[HighSecWidth-1:0] == local_time.high_sec - 1'b1 &&
        upper_down[UpperNsWidth-1:0] == upper_ns - 1'b1)
  else $error("grouped decrement wrong");

  if ((NsPerSec & ((1 << LowNsWidth) - 1)) != 0) begin : g_bad_split
    $error("the second is not a whole number of upper ns steps");
  end

  // The event reset is asserted synchronously, so from a random start it can
  // read high for two edges while local time still holds its start state.
  // The range check waits until the reset has been seen once.
  // The flag rises an edge after the reset is sampled, because disable iff
  // reads it after the edge that sets it.
  logic reset_sampled;
  logic reset_seen;

  initial begin
    reset_sampled = 1'b0;
    reset_seen    = 1'b0;
  end

  always @(posedge port_clk) begin
    if (!port_rst_n) reset_sampled <= 1'b1;
    reset_seen <= reset_sampled;
  end

  a_ns_in_range :
  assert property (@(posedge port_clk) disable iff (!port_rst_n || !reset_seen)
    rx_frontier.ns < NsPerSec)
  else $error("RX stamp nanoseconds out of range");

  // Watermark never goes back
  // Only a step may take it back. A PHC step moves the epoch on by one, and a
  // port-only step, which stays in its epoch, meets only an unlocked port.
  elt_capture_t shown_q;
  logic         shown_checked_q;

  always @(posedge port_clk) begin
    shown_q         <= rx_frontier;
    shown_checked_q <= port_rst_n && time_valid && local_locked;
  end

  // Local time is cleared at the edge the reset takes effect, so a reset of
  // a single cycle shows the cleared time at the edge it ends, where the
  // disable no longer holds. The sampled reset keeps that edge out.
  a_frontier_never_back :
  assert property (@(posedge port_clk) disable iff (!port_rst_n || !reset_seen)
    shown_checked_q && port_rst_n |-> elt_frontier_follows(shown_q, rx_frontier))
  else $error("RX frontier went back");

  a_event_after_sequence :
  assert property (@(posedge port_clk) disable iff (!port_rst_n || !stream_rst_n)
    rx_event.valid |-> $past(
      sequence_load
  ))
  else $error("RX event without the sequenceId beat the cycle before");

  if (Cfg.HasHist) begin : g_early_check
    a_early_stamp_in_frame :
    assert property (@(posedge port_clk)
      rx_client.stamp.sof_valid |-> rx_client.tvalid && beat_q != '0)
    else $error("RX early stamp outside a frame's later beats");
  end

  a_sideband_on_last :
  assert property (@(posedge port_clk) rx_client.stamp.valid |-> rx_client.tvalid && rx_client.tlast)
  else $error("RX sideband valid away from a last beat");

  a_count_saturates :
  assert property (@(posedge port_clk) disable iff (!stream_rst_n)
    stream_rst_n && take && !rx_mac.tlast |=> beat_q != '0)
  else $error("beat count wrapped inside a frame");

  // Every frame given to the client begins with the beat that followed a tlast
  a_client_from_first_beat :
  assert property (@(posedge port_clk) disable iff (!stream_rst_n || !track_rst_n)
    take && beat_q == '0 |-> !mac_in_frame_q)
  else $error("frame passed to the client without its first beat");

  a_parser_follows_mac :
  assert property (@(posedge port_clk) disable iff (!stream_rst_n || !track_rst_n)
    take |-> (beat_q == '0) == !mac_in_frame_q)
  else $error("taken beats out of step with the frame boundaries at rx_mac");
`endif

endmodule
