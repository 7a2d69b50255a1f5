// RX stamp unit test: stream, sideband, events and frontier against a byte model
module tb_rx_stamp;
  timeunit 1ps; timeprecision 1ps;
  import elt_pkg::*;
  import elt_port_stim_pkg::*;
  import elt_ptp_frames::*;

  localparam int NumSegments = 48;
  localparam int SegmentCycles = 2500;

  // DUT
  bit                                   clk;
  logic                                 port_rst_n;
  logic                                 core_rst_n;
  logic                                 stream_rst_n;
  logic                                 event_rst_n;
  logic                                 track_rst_n;
  elt_port_cfg_t                        port_cfg;
  elt_port_time_t                       local_time;
  logic                [EpochWidth-1:0] local_epoch;
  logic                                 local_locked;
  logic                                 time_valid;
  elt_axis_rx_t                         rx_mac;
  elt_axis_rx_client_t                  rx_client;
  elt_rx_event_t                        rx_event;
  elt_capture_t                         rx_frontier;

  always #1280 clk = ~clk;

  // Resets as the port wires them
  elt_tb_port_resets u_resets (
    .clk         (clk),
    .port_rst_n  (port_rst_n),
    .core_rst_n  (core_rst_n),
    .stream_rst_n(stream_rst_n),
    .event_rst_n (event_rst_n),
    .track_rst_n (track_rst_n)
  );

  elt_rx_stamp #(
    .Cfg(BuildCfg)
  ) u_dut (
    .port_clk    (clk),
    .port_rst_n  (event_rst_n),
    .stream_rst_n(stream_rst_n),
    .track_rst_n (track_rst_n),
    .port_cfg    (port_cfg),
    .local_time  (local_time),
    .local_epoch (local_epoch),
    .local_locked(local_locked),
    .time_valid  (time_valid),
    .rx_mac      (rx_mac),
    .rx_client   (rx_client),
    .rx_event    (rx_event),
    .rx_frontier (rx_frontier)
  );

  // Local time
  longint full_sec;
  longint time_ns;
  longint time_frac;

  assign local_time = port_time(full_sec, time_ns, time_frac);

  // Results
  int frames_stamped;
  int frames_unstamped;
  int events_seen;
  int events_udp;
  int events_ethernet;
  int event_types[4];
  int long_event_frames;
  int borrow_second;
  int borrow_wrap;
  int idle_frontier_checks;
  int pending_frontier_checks;
  int reset_pulses;
  int first_cycle_frames;
  int cut_frames;
  int unset_time_frames;
  int unset_time_events;
  int events_at_reset[3];

  // Reference stamp: local time minus ingress in 2^-24 ns, sub-ns truncated
  typedef struct {
    bit                    locked;
    logic [EpochWidth-1:0] epoch;
    longint                sec;
    longint                ns;
    int                    subns;
  } ref_stamp_t;

  function automatic ref_stamp_t reference_stamp();
    ref_stamp_t result;
    longint     total;
    total = time_ns * FracPerNs + time_frac - longint'(port_cfg.ingress) * (64'd1 << 16);
    result.sec = full_sec;
    if (total < 0) begin
      total = total + NsPerSecond * FracPerNs;
      result.sec = full_sec - 1;
    end
    result.ns     = total / FracPerNs;
    result.subns  = int'((total % FracPerNs) >> 20);
    result.epoch  = local_epoch;
    result.locked = local_locked;
    return result;
  endfunction

  function automatic elt_capture_t capture_of(ref_stamp_t stamp);
    elt_capture_t capture;
    capture.epoch = stamp.epoch;
    capture.sec   = stamp.sec[LowSecWidth-1:0];
    capture.ns    = stamp.ns[NsWidth-1:0];
    capture.subns = stamp.subns[SubNsWidth-1:0];
    return capture;
  endfunction

  // a is not above b, with the 10-bit seconds compared across their wrap. A
  // capture one epoch behind is below.
  function automatic bit capture_not_above(elt_capture_t a, elt_capture_t b);
    logic [LowSecWidth-1:0] sec_delta;
    if (a.epoch != b.epoch) return a.epoch + 1'b1 == b.epoch;
    sec_delta = b.sec - a.sec;
    if (sec_delta != 0) return !sec_delta[LowSecWidth-1];
    return {a.ns, a.subns} <= {b.ns, b.subns};
  endfunction

  // Model of the frames the client sees
  bit            in_frame;
  byte_q_t       frame_bytes;
  ref_stamp_t    frame_stamp;
  bit            frame_stamped;
  bit            frame_time_set;
  bit            frame_pending;
  bit            frame_will_event;
  int            frame_beats;
  int            single_beat_frames;
  int            early_beats;
  bit            event_due;
  elt_rx_event_t event_expected;
  int            idle_cycles;

  // Model of the resets, counted in edges since each reset input last rose
  int            stream_edges;
  int            track_edges;
  bit            both_seen       [2];
  bit            mac_in_frame;
  bit            frame_passes;

  // Stimulus settings
  int            segment;
  int            segment_cycle;
  int            reset_at;
  int            reset_armed;
  int            reset_left;
  int            reset_count;
  int            reset_kind;
  bit            mac_cuts;
  bit            reset_after_sequence;
  int            restart_delay;
  int            enable_at;
  int            step_at;
  int            steps;
  int            steps_in_frame;

  // Local time cleared by every reset, as the port's time logic does, and
  // set again some cycles after the reset ends
  bit            clear_time;
  int            set_time_at;
  longint        saved_sec;
  longint        saved_ns;
  longint        saved_frac;
  logic [EpochWidth-1:0] saved_epoch;
  int            time_clears;
  int            unlocked_until;

  // Model of the frontier kept while local time is not valid
  int            unset_frontier_checks;

  // Frontier of the cycle before, for the never-back check
  elt_capture_t  last_frontier;
  bit            last_checked;
  int            never_back_checks;

  typedef enum int {
    ResetPort,
    ResetCore,
    ResetBoth
  } reset_kind_e;

  localparam int Positions = 10;
  localparam int Restarts = 6;

  // Coverage of beat positions around each reset edge
  int            start_hits      [3][Positions];
  int            end_hits        [3][Positions];
  int            dropped_frames;
  int            headless_drops;

  // Frames sent by the MAC
  frame_spec_t   spec;
  byte_q_t       sent;
  int            sent_index;
  int            sent_beats;
  bit            sending;
  int            gap_left;
  int            valid_percent;
  bit            reset_release;
  bit            core_release;
  int            core_release_pos;

  function automatic void new_frame();
    spec = random_frame_spec(30, 1'b1);
    sent       = make_frame(spec);
    sent_beats = (sent.size() + 7) / 8;
    sent_index = 0;
    sending    = 1'b1;
  endfunction

  function automatic elt_axis_rx_t beat_of(int index);
    elt_axis_rx_t beat;
    beat        = '0;
    beat.tvalid = 1'b1;
    {beat.tkeep, beat.tdata} = frame_beat(sent, index);
    beat.tlast = index == sent_beats - 1;
    beat.tuser = 1'($urandom);
    return beat;
  endfunction

  // Event expected once the frame has reached its sequenceId
  function automatic void look_for_event();
    ptp_view_t ptp;
    if (!frame_stamped || !frame_pending || !rx_event_expected(frame_bytes)) return;
    ptp                            = view(frame_bytes);
    event_due                      = 1'b1;
    event_expected                 = '0;
    event_expected.valid           = 1'b1;
    event_expected.stamp           = capture_of(frame_stamp);
    event_expected.locked          = frame_stamp.locked;
    event_expected.ptp.msg_type    = 4'(ptp.msg_type);
    event_expected.ptp.domain      = 8'(ptp.domain);
    event_expected.ptp.sequence_id = 16'(ptp.sequence_id);
    frame_pending                  = 1'b0;
    if (ptp.udp) events_udp++;
    else events_ethernet++;
    if (!frame_time_set) unset_time_events++;
    event_types[ptp.msg_type]++;
    if (sent.size() > frame_bytes.size() + 64 && sending) long_event_frames++;
  endfunction

  // Local time cleared with a reset, on the edge the writer's reset takes
  // effect, as the port's time logic does. It comes back, in its old epoch,
  // 150 cycles later.
  bit clear_local;
  bit clear_due;

  function automatic void clear_local_time();
    clear_local   = 1'b1;
    local_epoch  <= '0;
    time_valid   <= 1'b0;
    local_locked <= 1'b0;
    set_time_at   = segment_cycle + 150;
    unlocked_until = SegmentCycles;
    time_clears++;
  endfunction

  // Position of the MAC in its frame, for coverage: the beat it sends next
  function automatic int mac_position();
    if (!sending) return 0;
    return (sent_index < Positions) ? sent_index : -1;
  endfunction

  always @(posedge clk) begin
    bit           take;
    bit           open;
    bit           event_held;
    bit           event_clears;
    elt_axis_rx_t beat;
    ref_stamp_t   now_stamp;
    elt_capture_t now_capture;
    longint       next_sec;
    longint       next_ns;
    longint       next_frac;

    // Outputs in the cycle just ending. Events, the cycle after the
    // sequenceId beat, also when a reset has fallen since.
    if (segment > 0 || segment_cycle > 1) begin
      check(rx_event.valid === event_due, $sformatf(
            "rx_event.valid %b expected %b, frame %0d bytes %p stamped %b",
            rx_event.valid,
            event_due,
            frame_bytes.size(),
            frame_bytes,
            frame_stamped
            ));
      if (rx_event.valid && event_due) begin
        check(rx_event == event_expected, $sformatf(
              "RX event %p expected %p", rx_event, event_expected));
        events_seen++;
        if (port_rst_n !== 1'b1 || core_rst_n !== 1'b1) events_at_reset[reset_kind]++;
      end
    end
    if (port_rst_n === 1'b1 && core_rst_n === 1'b1) begin

      // Frontier: never above a stamp still to come, local time minus ingress when idle
      now_stamp   = reference_stamp();
      now_capture = capture_of(now_stamp);
      if (frame_will_event && frame_pending && in_frame) begin
        check(capture_not_above(rx_frontier, capture_of(frame_stamp)), $sformatf(
              "frontier %p above the pending stamp %p", rx_frontier, capture_of(frame_stamp)));
        pending_frontier_checks++;
      end else if (event_due) begin
        check(capture_not_above(rx_frontier, event_expected.stamp),
              "frontier above the event being sent");
      end
      // Local time is cleared only on the writer's reset edge, so the idle
      // frontier follows it also while it is not valid
      if (idle_cycles >= 2 && !event_due) begin
        check(rx_frontier == now_capture, $sformatf(
              "idle frontier %p expected %p", rx_frontier, now_capture));
        idle_frontier_checks++;
        if (!time_valid) unset_frontier_checks++;
      end
    end

    // The frontier never goes back while the writer runs and the port is
    // locked. Only a step, which moves the epoch on by one, may take it back.
    // An unlocked port can meet a port-only step, or still send an event
    // stamped before its time was set. The time this bench sets
    // at a segment start is skipped, since the port is disabled then.
    if (last_checked && event_rst_n === 1'b1 && !(segment_cycle >= 8 && segment_cycle <= 10)) begin
      if (rx_frontier.epoch == last_frontier.epoch) begin
        check(capture_not_above(last_frontier, rx_frontier), $sformatf(
              "frontier went back from %p to %p", last_frontier, rx_frontier));
      end else begin
        check(rx_frontier.epoch == last_frontier.epoch + 1'b1, $sformatf(
              "frontier epoch went from %0d to %0d", last_frontier.epoch, rx_frontier.epoch));
      end
      never_back_checks++;
    end
    last_frontier = rx_frontier;
    last_checked  = event_rst_n === 1'b1 && time_valid === 1'b1 && local_locked === 1'b1;

    event_due = 1'b0;

    // Reset inputs seen at this edge. The stream opens at the third edge after
    // the port reset rises, and frame tracking at the third after either rises.
    if (port_rst_n !== 1'b1) stream_edges = 0;
    else stream_edges++;
    if (port_rst_n !== 1'b1 && core_rst_n !== 1'b1) begin
      track_edges  = 0;
      mac_in_frame = 1'b1;
    end else begin
      track_edges++;
    end
    open = stream_edges >= 3;
    if (!open) frame_passes = 1'b0;

    // The event reset follows both inputs through two edges: a flop it clears
    // does not load if the inputs were low two edges back, and is cleared
    // after this edge if they were low one edge back.
    event_held   = !both_seen[1];
    event_clears = !both_seen[0];
    both_seen[1] = both_seen[0];
    both_seen[0] = port_rst_n === 1'b1 && core_rst_n === 1'b1;

    // Beat taken at this edge: only frames whose first beat came while the
    // stream was open
    take = 1'b0;
    if (rx_mac.tvalid) begin
      if (open && !mac_in_frame) frame_passes = 1'b1;
      take = open && (frame_passes || !mac_in_frame);
      if (!take && !mac_in_frame) dropped_frames++;
      if (!take && open && mac_in_frame) headless_drops++;
      if (track_edges >= 3) mac_in_frame = !rx_mac.tlast;
    end

    // Client stream: the beat taken at this edge, in the same cycle, with the
    // sideband on a stamped last beat. A reset that is low from the start
    // reaches the flops only at the first edge.
    if (segment > 0 || segment_cycle > 1) begin
      check(rx_client.tvalid === take, $sformatf(
            "rx_client.tvalid %b expected %b", rx_client.tvalid, take));
    end
    if (take && rx_client.tvalid) begin
      bit         stamped;
      ref_stamp_t stamp;
      // A frame of a single beat has no sideband, nor has a frame that started
      // before local time was set
      stamped = in_frame && frame_stamped && frame_time_set;
      stamp   = frame_stamp;
      check(rx_client.tdata == rx_mac.tdata && rx_client.tkeep == rx_mac.tkeep &&
                rx_client.tlast == rx_mac.tlast && rx_client.tuser == rx_mac.tuser,
            "rx_client beat differs from rx_mac");
      if (rx_mac.tlast && !in_frame) single_beat_frames++;
      // With histograms the stamp is also shown from the second beat on
      check(rx_client.stamp.sof_valid == (BuildCfg.HasHist && stamped),
            $sformatf("early stamp valid %b on a beat that is %0s", rx_client.stamp.sof_valid,
                      stamped ? "a stamped later beat" : "a first beat or unstamped"));
      if (BuildCfg.HasHist && stamped && !rx_mac.tlast) begin
        early_beats++;
        check(rx_client.stamp.locked == stamp.locked && rx_client.stamp.epoch == stamp.epoch &&
                  rx_client.stamp.sec == stamp.sec[SecWidth-1:0] &&
                  rx_client.stamp.ns == stamp.ns[NsWidth-1:0] &&
                  rx_client.stamp.subns == stamp.subns[SubNsWidth-1:0],
              $sformatf("early stamp %p expected sec %0d ns %0d subns %0d", rx_client.stamp,
                        stamp.sec, stamp.ns, stamp.subns));
      end
      if (!rx_mac.tlast || !stamped) begin
        check(!rx_client.stamp.valid, "sideband valid on a beat that is not a stamped last beat");
      end else begin
        check(rx_client.stamp.valid, "sideband missing on the last beat");
        check(rx_client.stamp.locked == stamp.locked && rx_client.stamp.epoch == stamp.epoch &&
                  rx_client.stamp.sec == stamp.sec[SecWidth-1:0] &&
                  rx_client.stamp.ns == stamp.ns[NsWidth-1:0] &&
                  rx_client.stamp.subns == stamp.subns[SubNsWidth-1:0],
              $sformatf("sideband %p expected sec %0d ns %0d subns %0d", rx_client.stamp,
                        stamp.sec, stamp.ns, stamp.subns));
      end
    end else if (segment > 0 || segment_cycle > 1) begin
      check(!rx_client.stamp.valid && !rx_client.stamp.sof_valid, "sideband valid without a beat");
    end
    if (!open) begin
      if (in_frame) cut_frames++;
      in_frame = 1'b0;
      frame_pending = 1'b0;
      idle_cycles = 0;
    end
    if (event_held) begin
      frame_stamped = 1'b0;
      frame_pending = 1'b0;
    end
    if (take) begin
      if (!in_frame) begin
        frame_stamp = reference_stamp();
        frame_stamped = port_cfg.enable && !event_held;
        frame_time_set = time_valid;
        frame_pending = 1'b1;
        frame_will_event = frame_stamped && rx_event_expected(sent);
        frame_bytes.delete();
        frame_beats = 0;
        if (frame_stamped) begin
          frames_stamped++;
          if (!frame_time_set) unset_time_frames++;
          if (frame_stamp.sec != full_sec) begin
            borrow_second++;
            if (full_sec % 1024 == 0) borrow_wrap++;
          end
          if (stream_edges == 3) first_cycle_frames++;
        end else begin
          frames_unstamped++;
        end
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (rx_mac.tkeep[lane]) frame_bytes.push_back(rx_mac.tdata[8*lane+:8]);
      end
      frame_beats++;
      if (!event_held && !event_clears) look_for_event();
      in_frame = !rx_mac.tlast;
      idle_cycles = 0;
    end else if (!in_frame) begin
      idle_cycles++;
    end else begin
      idle_cycles = 0;
    end
    if (event_clears) begin
      frame_stamped = 1'b0;
      frame_pending = 1'b0;
      frame_will_event = 1'b0;
      event_due = 1'b0;
      idle_cycles = 0;
    end

    // Resets under traffic. A reset is armed for the next frame start, and
    // asserted at a beat position that steps through the frame. The MAC either
    // follows the port reset, cutting its frame and starting again a chosen
    // number of edges after it, or runs on through it.
    if (reset_left == 0 && reset_armed == 0 && segment_cycle == reset_at) begin
      reset_armed = 1;
    end
    if (reset_armed == 1 && sending && sent_index == 0) begin
      reset_armed = 2;
      reset_at = segment_cycle + $urandom_range(0, Positions);
      if (clear_time && set_time_at < 0) local_locked <= 1'b1;
    end
    if (reset_armed == 2 && (reset_after_sequence ? event_due : segment_cycle == reset_at)) begin
      int position;
      reset_armed = 0;
      reset_kind = (reset_count % 5 == 4) ? ResetBoth : (reset_count % 2 ? ResetCore : ResetPort);
      mac_cuts = (reset_count / 2) % 2 == 0;
      restart_delay = (reset_count / 4) % Restarts;
      position = mac_position();
      if (position >= 0) start_hits[reset_kind][position]++;
      reset_left = $urandom_range(1, 5);
      reset_count++;
      reset_pulses++;
      if (reset_kind != ResetCore) port_rst_n <= 1'b0;
      if (clear_time && set_time_at < 0) clear_due = 1'b1;
      if (reset_kind != ResetPort) begin
        core_rst_n <= 1'b0;
        port_cfg.enable <= 1'b0;
        enable_at = -1;
      end
      reset_at = segment_cycle + $urandom_range(40, 120);
      if (reset_kind != ResetCore && mac_cuts) sending = 1'b0;
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        if (reset_kind != ResetCore) begin
          port_rst_n <= 1'b1;
          reset_release = 1'b1;
          if (mac_cuts) begin
            sending  = 1'b0;
            gap_left = restart_delay;
            end_hits[reset_kind][restart_delay]++;
          end
        end
        if (reset_kind != ResetPort) begin
          core_rst_n <= 1'b1;
          enable_at = segment_cycle + 6;
          core_release = 1'b1;
        end
      end
    end
    if (segment_cycle == enable_at) port_cfg.enable <= 1'b1;

    // MAC: frames with gaps, and bubbles inside some frames
    if (sending && rx_mac.tvalid) begin
      sent_index++;
      if (rx_mac.tlast) begin
        sending  = 1'b0;
        gap_left = ($urandom_range(3) == 0) ? $urandom_range(0, 12) : 0;
      end
    end
    if (core_release) begin
      int position;
      position = mac_position();
      if (position >= 0 && reset_kind == ResetCore) end_hits[ResetCore][position]++;
      core_release = 1'b0;
    end
    beat = '0;
    beat.tdata = {$urandom, $urandom};
    if (!(port_rst_n === 1'b0 && mac_cuts && reset_kind != ResetCore && reset_left > 0)) begin
      if (!sending) begin
        if (gap_left > 0) begin
          gap_left--;
        end else if (reset_release || $urandom_range(99) < 60) begin
          new_frame();
        end
      end
      if (sending && (reset_release || $urandom_range(99) < valid_percent))
        beat = beat_of(sent_index);
    end
    rx_mac <= beat;
    reset_release = 1'b0;

    if (clear_due && event_clears) begin
      clear_local_time();
      clear_due = 1'b0;
    end

    // Next local time
    advance(full_sec, time_ns, time_frac, next_sec, next_ns, next_frac);
    if (clear_local) begin
      saved_sec   = next_sec;
      saved_ns    = next_ns;
      saved_frac  = next_frac;
      saved_epoch = local_epoch;
      next_sec    = 0;
      next_ns     = 0;
      next_frac   = 0;
      clear_local = 1'b0;
    end else if (segment_cycle == set_time_at) begin
      next_sec     = saved_sec;
      next_ns      = saved_ns;
      next_frac    = saved_frac;
      local_epoch <= saved_epoch;
      time_valid  <= 1'b1;
      set_time_at  = -1;
      unlocked_until = segment_cycle + 400;

      // Reset again a few cycles later, so that the held frontier often
      // meets a frame stamped before time was set
      if (reset_left == 0 && segment_cycle < SegmentCycles - 320) begin
        reset_armed = 2;
        reset_at    = segment_cycle + $urandom_range(1, 6);
      end
    end

    // Segment boundary: new time, ingress and epoch while disabled
    segment_cycle++;
    if (segment_cycle == SegmentCycles) begin
      segment++;
      segment_cycle = 0;
      unlocked_until = -1;
    end
    if (segment_cycle == 0) begin
      port_cfg.enable <= 1'b0;
    end else if (segment_cycle == 8) begin
      int ingress;
      ingress = segment_latency(segment);
      port_cfg.ingress <= LatencyWidth'(ingress);
      port_cfg.egress  <= LatencyWidth'($urandom);
      local_epoch      <= EpochWidth'(segment);

      // Start just before a second, often at the end of a 1,024 s span, so
      // that early frames borrow from the new second
      next_sec = segment_seconds(segment);
      next_ns = NsPerSecond - 64'($urandom_range(1, 400));
      next_frac = 64'($urandom) % FracPerNs;
      valid_percent = (segment % 3 == 2) ? 100 : 10 * $urandom_range(6, 10);
      reset_at = (segment % 3 == 2 || reset_after_sequence) ? 100 : -1;
      step_at = (segment % 2 == 1) ? $urandom_range(200, SegmentCycles - 200) : -1;
    end else if (segment_cycle == 16) begin
      port_cfg.enable <= 1'b1;
    end else if (segment_cycle > 16 && $urandom_range(1999) == 0) begin
      port_cfg.enable <= !port_cfg.enable;
    end
    if (segment_cycle > SegmentCycles - 300) begin
      reset_at = -1;
      if (reset_armed == 1 || reset_after_sequence) reset_armed = 0;
    end

    // Local time not yet set after a reset, in windows that start and end
    // inside frames
    if (segment % 4 == 1 && segment_cycle == 300) time_valid <= 1'b0;
    if (segment_cycle == 1100 && set_time_at < 0) time_valid <= 1'b1;

    // Step under traffic: time jumps up to 1,000 s either way in a new epoch
    if (segment_cycle == step_at && set_time_at < 0) begin
      step(next_sec, next_ns);
      local_epoch <= local_epoch + 1'b1;
      steps++;
      if (in_frame) steps_in_frame++;
    end
    if ($urandom_range(499) == 0 && segment_cycle > unlocked_until) begin
      local_locked <= !local_locked;
    end

    // Unlocked from the edge before a segment's new time, which a real port
    // reaches only through a step
    if (segment_cycle == 7) local_locked <= 1'b0;
    full_sec  <= next_sec;
    time_ns   <= next_ns;
    time_frac <= next_frac;

  end

  // Start and finish
  initial begin
    port_rst_n    = 1'b1;
    core_rst_n    = 1'b1;
    port_cfg      = '0;
    local_epoch   = '0;
    local_locked  = 1'b0;
    time_valid    = 1'b1;
    reset_after_sequence = $test$plusargs("reset_after_sequence");
    clear_time    = $test$plusargs("clear_time");
    set_time_at   = -1;
    unlocked_until = -1;
    rx_mac        = '0;
    full_sec      = 64'h3ff;
    time_ns       = NsPerSecond - 64'd100;
    time_frac     = 0;
    valid_percent = 100;
    reset_at      = -1;
    enable_at     = -1;
    step_at       = -1;
    segment       = 0;
    segment_cycle = 0;
    mac_in_frame  = 1'b1;
    #1;
    port_rst_n = 1'b0;
    core_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    port_rst_n <= 1'b1;
    core_rst_n <= 1'b1;

    wait (segment == NumSegments);
    check(events_seen > 200, "too few RX events");
    check(events_udp > 50 && events_ethernet > 50, "events of one encapsulation missing");
    for (int t = 0; t < 4; t++) begin
      check(event_types[t] > 5, $sformatf("too few events of messageType %0d", t));
    end
    check(long_event_frames > 0, "no event ahead of a long frame's end");
    check(frames_unstamped > 0, "no frame while disabled");
    check(borrow_second > 0, "ingress never borrowed from the seconds");
    check(borrow_wrap > 0, "ingress never borrowed across the 1,024 s wrap");
    check(idle_frontier_checks > 1000 && pending_frontier_checks > 1000, "frontier rarely checked");
    check(reset_pulses > 0 && first_cycle_frames > 0, "no frame stamped in the first open cycle");
    check(cut_frames > 0, "no frame cut by a reset");
    check(dropped_frames > 0 && headless_drops > 0, "no frame dropped for a missed first beat");
    check(single_beat_frames > 0, "no frame of a single beat");
    check(!BuildCfg.HasHist || early_beats > 1000, $sformatf("only %0d early stamps checked", early_beats));
    check(unset_time_frames > 20 && unset_time_events > 5, $sformatf(
          "%0d frames and %0d events before local time was set", unset_time_frames,
          unset_time_events));
    if (reset_after_sequence) begin
      for (int k = ResetPort; k <= ResetBoth; k++) begin
        check(events_at_reset[k] > 10, $sformatf(
              "%0d events out after a reset of kind %0d fell", events_at_reset[k], k));
      end
    end
    for (int k = ResetPort; k <= ResetCore && !reset_after_sequence; k++) begin
      for (int i = 0; i < Positions; i++) begin
        check(start_hits[k][i] > 0, $sformatf(
              "%s reset never asserted at beat %0d of a frame", k == ResetPort ? "port" : "core", i));
      end
    end
    for (int i = 0; i < Restarts && !reset_after_sequence; i++) begin
      check(end_hits[ResetPort][i] > 0, $sformatf(
            "no frame starting %0d edges after a port reset ends", i + 1));
    end
    for (int i = 0; i < Positions && !reset_after_sequence; i++) begin
      check(end_hits[ResetCore][i] > 0, $sformatf("core reset never ended at beat %0d", i));
    end
    $display("%0d stamped frames, %0d events (%0d UDP, %0d Ethernet), %0d long", frames_stamped,
             events_seen, events_udp, events_ethernet, long_event_frames);
    $display("%0d borrows, %0d across the wrap, %0d resets, %0d cut frames, %0d dropped",
             borrow_second, borrow_wrap, reset_pulses, cut_frames, dropped_frames);
    check(steps_in_frame > 0, "no step while a frame was in flight");
    check(never_back_checks > 10000, $sformatf(
          "frontier checked %0d times for going back", never_back_checks));
    if (clear_time) check(unset_frontier_checks > 100, $sformatf(
          "frontier checked %0d times while local time was not valid", unset_frontier_checks));
    if (clear_time) check(time_clears > 10, $sformatf("local time cleared %0d times", time_clears));
    $display("%0d steps, %0d in a frame", steps, steps_in_frame);
    $display("%0d frames and %0d events before local time was set, %0d/%0d/%0d events after a reset fell",
             unset_time_frames, unset_time_events, events_at_reset[ResetPort],
             events_at_reset[ResetCore], events_at_reset[ResetBoth]);
    finish_run("RX stamp test failed");
  end

  // Cycle watchdog
  localparam longint unsigned CycleBudget = 200_000;
`include "elt_tb_watchdog.svh"

endmodule
