// One-step engine test: TX stamp unit and one-step engine against a byte model
module tb_one_step;
  timeunit 1ps; timeprecision 1ps;
  import elt_pkg::*;
  import elt_port_stim_pkg::*;
  import elt_ptp_frames::*;

  localparam int NumSegments = 48;
  localparam int SegmentCycles = 2500;
  localparam int MaxBeats = 64;

  // DUT
  bit                                clk;
  logic                              port_rst_n;
  logic                              core_rst_n;
  logic                              stream_rst_n;
  logic                              event_rst_n;
  elt_port_cfg_t                     port_cfg;
  elt_port_time_t                    local_time;
  logic           [  EpochWidth-1:0] local_epoch;
  logic                              local_locked;
  logic                              time_valid;
  elt_axis_tx_t                      tx_client;
  elt_axis_tx_t                      tx_open;
  elt_axis_tx_t                      tx_mac;
  logic                              tx_mac_ready;
  elt_tx_event_t  [             1:0] tx_event;
  elt_capture_t                      tx_frontier;
  logic                              sof_stamping;
  logic           [HighSecWidth-1:0] egress_high_sec;

  always #1280 clk = ~clk;

  // Resets as the port wires them
  elt_tb_port_resets #(
    .StreamStages(3)
  ) u_resets (
    .clk         (clk),
    .port_rst_n  (port_rst_n),
    .core_rst_n  (core_rst_n),
    .stream_rst_n(stream_rst_n),
    .event_rst_n (event_rst_n),
    .track_rst_n ()
  );

  // The port closes the stream in reset
  always_comb begin
    tx_open        = tx_client;
    tx_open.tvalid = tx_client.tvalid && stream_rst_n;
  end

  elt_tx_stamp u_tx_stamp (
    .port_clk       (clk),
    .port_rst_n     (event_rst_n),
    .stream_rst_n   (stream_rst_n),
    .port_cfg       (port_cfg),
    .local_time     (local_time),
    .local_epoch    (local_epoch),
    .local_locked   (local_locked),
    .tx_mac         (tx_mac),
    .tx_mac_ready   (tx_mac_ready),
    .decision       ('0),
    .tx_event       (tx_event),
    .tx_frontier    (tx_frontier),
    .sof_stamping   (sof_stamping),
    .egress_high_sec(egress_high_sec)
  );

  elt_one_step u_dut (
    .port_clk       (clk),
    .stream_rst_n   (stream_rst_n),
    .sof_stamp_valid(sof_stamping),
    .sof_stamp      (tx_frontier),
    .sof_high_sec   (egress_high_sec),
    .time_valid     (time_valid),
    .tx_in          (tx_open),
    .tx_ready       (tx_mac_ready),
    .tx_out         (tx_mac)
  );

  // Local time
  longint full_sec;
  longint time_ns;
  longint time_frac;

  assign local_time = port_time(full_sec, time_ns, time_frac);

  // Results
  int frames_checked;
  int kind_seen[NumFrameKinds];
  int one_step_ethernet;
  int one_step_udp;
  int two_step_udp;
  int unstamped_syncs;
  int stall_first[2];
  int stall_second[2];
  int bubble_between[2];
  int bubble_checksum_flag;
  int rollover_in_frame;
  int egress_rollover;
  int wrap_crossed;
  int truncated;
  int other_versions;
  int other_messages;
  int reset_pulses;
  int first_cycle_frames;
  int unset_time_syncs;
  int time_changes_in_frame;

  // Frames that end within the match bytes, by encapsulation (0 Ethernet II, 1 UDP)
  bit short_ends;
  bit short_frame;
  bit exact_frame;
  int short_no_sync[2];
  int short_no_sync_stalled[2];
  int short_syncs[2];
  int short_syncs_stalled[2];
  int exact_frames;
  int exact_stalled;
  int held_beats;

  function automatic string hex(byte_q_t bytes);
    string text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02x", bytes[i])};
    return text;
  endfunction

  function automatic string changed_bytes(byte_q_t sent, byte_q_t seen);
    string text = "";
    foreach (sent[i]) begin
      if (i < seen.size() && seen[i] != sent[i])
        text = {text, $sformatf(" byte %0d %02x became %02x", i, sent[i], seen[i])};
    end
    return text;
  endfunction

  // Frame on the client side
  frame_spec_t spec;
  byte_q_t     frame;
  bit          frame_active;
  int          beat_index;
  int          beat_total;
  bit          stalled_on      [MaxBeats];
  bit          bubble_before   [MaxBeats];
  byte_q_t     null_fill;

  // Frame seen at the MAC
  bit          mac_in_frame;
  byte_q_t     mac_bytes;
  bit          mac_stamped;
  bit          mac_time_unset;
  longint      mac_sec;
  longint      mac_ns;
  int          mac_subns;
  longint      sof_local_sec;
  longint      field_local_sec;
  int          mac_beat;
  bit          after_reset;
  bit          mac_after_reset;
  elt_axis_tx_t last_sent;
  elt_axis_tx_t last_seen;
  elt_axis_tx_t held;
  bit          holding;

  // Stimulus settings
  int          segment;
  int          segment_cycle;
  int          ready_percent;
  int          valid_percent;
  int          reset_at;
  int          step_at;
  int          steps;
  int          steps_in_frame;
  int          reset_left;
  bit          reset_release;
  bit          reset_is_core;
  bit          reset_udp;
  int          reset_beat;
  bit          reset_armed;
  int          enable_at;

  // Resets asserted at each beat of a one-step Sync, by kind and encapsulation
  localparam int SyncBeats = 11;
  localparam int EthernetSyncBeats = 8;
  localparam int UdpSyncBeats = 11;
  int          reset_hits[2][2][SyncBeats];
  int          cut_prefixes;

  int reset_draws;

  function automatic elt_axis_tx_t beat_of(int index);
    elt_axis_tx_t beat;
    beat        = '0;
    beat.tvalid = 1'b1;
    {beat.tkeep, beat.tdata} = frame_beat(frame, index);
    for (int lane = 0; lane < 8; lane++) begin
      int past;
      past = 8 * index + lane - frame.size();
      if (past >= 0 && past < null_fill.size()) beat.tdata[8*lane+:8] = null_fill[past];
    end
    beat.tlast = index == beat_total - 1;
    beat.tuser = {1'($urandom), 1'($urandom), 32'($urandom)};
    return beat;
  endfunction

  // A one-step Sync cut within or just past its match bytes. The null lanes
  // of the last beat carry the rest of the Sync, so an engine that reads
  // them would take the frame for a Sync.
  function automatic void new_short_frame();
    byte_q_t whole;
    bit      udp;
    int      length;
    udp = 1'($urandom_range(1));
    spec = '{kind: udp ? FrameUdp : FrameEthernet, msg_type: 0, version: 2, two_step: 0,
             length: 128};
    whole = make_frame(spec);
    exact_frame = udp && $urandom_range(7) == 0;
    if (exact_frame) begin
      length    = 41;
      whole[40] = 8'h3C;
      null_fill = '{8'hBE, 8'hB0, 8'h22, 8'h32, 8'h9E, 8'hF9, 8'h5A};
    end else begin
      // Mostly ends before the Sync is known, else anywhere in its fields
      if ($urandom_range(9) < 7) length = udp ? $urandom_range(36, 43) : $urandom_range(10, 21);
      else length = udp ? $urandom_range(44, 86) : $urandom_range(22, 58);
      if ($urandom_range(4) == 0) length = $urandom_range(9, udp ? 43 : 15);
      for (int i = length; i < whole.size(); i++) null_fill.push_back(whole[i]);
    end
    spec.length = length;
    frame = whole[0:length-1];
    short_frame = 1'b1;
  endfunction

  function automatic void new_frame();
    null_fill.delete();
    short_frame = 1'b0;
    exact_frame = 1'b0;
    if (short_ends && $urandom_range(99) < 40) begin
      new_short_frame();
    end else begin
      spec  = random_frame_spec(32, 1'b0);
      frame = make_frame(spec);
    end
    beat_total = (frame.size() + 7) / 8;
    beat_index = 0;
    frame_active = 1'b1;
    after_reset = reset_release;
    foreach (stalled_on[i]) stalled_on[i] = 1'b0;
    foreach (bubble_before[i]) bubble_before[i] = 1'b0;
  endfunction

  // Reference stamp: local time plus egress in 2^-24 ns, sub-ns truncated to 1/16
  task automatic reference_stamp(output longint sec, output longint ns, output int subns);
    longint total;
    total = time_ns * FracPerNs + time_frac + longint'(port_cfg.egress) * (64'd1 << 16);
    sec   = full_sec;
    if (total >= NsPerSecond * FracPerNs) begin
      total = total - NsPerSecond * FracPerNs;
      sec   = sec + 1;
    end
    ns    = total / FracPerNs;
    subns = int'((total % FracPerNs) >> 20);
  endtask

  // Frame end at the MAC: compare with the model
  task automatic frame_done();
    byte_q_t   expected;
    ptp_view_t ptp;
    int        lane_set;
    expected = one_step(frame, mac_stamped, mac_sec, mac_ns, mac_subns);
    check(mac_bytes.size() == frame.size(), $sformatf(
          "frame length %0d at the MAC, %0d sent", mac_bytes.size(), frame.size()));
    check(mac_bytes == expected, $sformatf(
          "kind %s stamped %0d frame\n  sent     %s\n  expected %s\n  got      %s",
          spec.kind.name(),
          mac_stamped,
          hex(
            frame
          ),
          hex(
            expected
          ),
          hex(
            mac_bytes
          )
          ));
    frames_checked++;
    kind_seen[spec.kind]++;
    if (mac_after_reset) first_cycle_frames++;

    // Short frames: a frame without its versionPTP byte is no Sync
    if (short_frame) begin
      int udp_index;
      bit stalled_last;
      udp_index = spec.kind == FrameUdp;
      stalled_last = stalled_on[beat_total-1];
      if (frame.size() <= (udp_index ? UdpPtpOffset : EthernetPtpOffset) + 1) begin
        check(mac_bytes == frame, $sformatf(
              "%s frame of %0d bytes ends before versionPTP but changed:%s\n  last beat %016h keep %02h, seen %016h",
              udp_index ? "UDP" : "Ethernet II", frame.size(), changed_bytes(frame, mac_bytes),
              last_sent.tdata, last_sent.tkeep, last_seen.tdata));
        if (mac_stamped) begin
          short_no_sync[udp_index]++;
          if (stalled_last) short_no_sync_stalled[udp_index]++;
        end
      end else if (mac_stamped) begin
        short_syncs[udp_index]++;
        if (stalled_last) short_syncs_stalled[udp_index]++;
      end
      if (exact_frame && mac_stamped) begin
        exact_frames++;
        if (stalled_last) exact_stalled++;
      end
    end

    ptp = view(frame);
    if (spec.kind inside {FrameEthernet, FrameUdp} && mac_stamped) begin
      if (spec.version != 2) other_versions++;
      else if (spec.msg_type != 0) other_messages++;
    end
    if (!ptp.ptp || ptp.msg_type != 0) return;
    if (!mac_stamped) begin
      unstamped_syncs++;
      if (mac_time_unset && !ptp.two_step) unset_time_syncs++;
      return;
    end
    if (frame.size() < ptp.start + OriginOffset + 10) truncated++;
    if (ptp.udp && ptp.two_step) two_step_udp++;
    if (ptp.two_step) return;
    if (ptp.udp) one_step_udp++;
    else one_step_ethernet++;

    // Backpressure and bubbles around the correctionField beats
    lane_set = ptp.udp ? 1 : 0;
    begin
      int first_beat;
      first_beat = (ptp.start + CorrectionOffset) / 8;
      if (stalled_on[first_beat]) stall_first[lane_set]++;
      if (stalled_on[first_beat+1]) stall_second[lane_set]++;
      if (bubble_before[first_beat+1]) bubble_between[lane_set]++;
    end
    if (ptp.udp && bubble_before[6]) bubble_checksum_flag++;

    // Time across the frame
    if (field_local_sec != sof_local_sec) rollover_in_frame++;
    if (mac_sec != sof_local_sec) egress_rollover++;
    if ((mac_sec % 1024 == 0 && mac_sec != sof_local_sec) ||
        (sof_local_sec % 1024 == 1023 && field_local_sec != sof_local_sec)) begin
      wrap_crossed++;
    end
  endtask

  always @(posedge clk) begin
    bit     handshake;
    bit     stalled;
    bit     client_ready;
    longint next_sec;
    longint next_ns;
    longint next_frac;

    // MAC side of the cycle just ending. A frame cut by a port reset must be
    // the start of what it would have been whole, rewritten or unchanged.
    if (stream_rst_n !== 1'b1) begin
      if (mac_in_frame) begin
        byte_q_t expected;
        expected = one_step(frame, mac_stamped, mac_sec, mac_ns, mac_subns);
        check(mac_bytes.size() <= expected.size() && mac_bytes == expected[0:mac_bytes.size()-1],
              $sformatf("cut frame\n  sent     %s\n  expected %s\n  got      %s", hex(frame),
                        hex(expected), hex(mac_bytes)));
        cut_prefixes++;
      end
      mac_in_frame = 1'b0;
      mac_bytes.delete();
      holding = 1'b0;
    end else begin
      // A beat held by the MAC keeps its bytes. Null lanes are not judged.
      if (holding) begin
        bit same;
        same = tx_mac.tvalid && tx_mac.tkeep == held.tkeep && tx_mac.tlast == held.tlast;
        for (int lane = 0; lane < 8; lane++) begin
          if (held.tkeep[lane] && tx_mac.tdata[8*lane+:8] != held.tdata[8*lane+:8]) same = 1'b0;
        end
        check(same, $sformatf("held beat changed from %016h keep %02h to %016h keep %02h",
                              held.tdata, held.tkeep, tx_mac.tdata, tx_mac.tkeep));
        held_beats++;
      end
      holding = tx_mac.tvalid && !tx_mac_ready;
      held = tx_mac;

      handshake = tx_mac.tvalid && tx_mac_ready;
      if (handshake) begin
        if (!mac_in_frame) begin
          reference_stamp(mac_sec, mac_ns, mac_subns);
          mac_stamped     = port_cfg.enable && time_valid;
          mac_time_unset  = port_cfg.enable && !time_valid;
          sof_local_sec   = full_sec;
          mac_after_reset = after_reset;
          mac_bytes.delete();
          mac_beat = 0;
        end
        if (mac_beat == 6 || mac_beat == 9) field_local_sec = full_sec;

        // A reset armed for this beat of a one-step Sync falls after it
        if (reset_armed && reset_left == 0 && mac_beat == reset_beat) begin
          ptp_view_t ptp;
          ptp = view(frame);
          if (ptp.ptp && ptp.msg_type == 0 && !ptp.two_step && mac_stamped &&
              ptp.udp == reset_udp) begin
            reset_hits[reset_is_core][ptp.udp][mac_beat]++;
            reset_armed = 1'b0;
            reset_left  = reset_is_core ? $urandom_range(1, 24) : $urandom_range(1, 4);
            reset_pulses++;
            if (reset_is_core) begin
              core_rst_n <= 1'b0;
              port_cfg.enable <= 1'b0;
              enable_at = -1;
            end else begin
              port_rst_n <= 1'b0;
            end
          end
        end

        mac_beat++;
        for (int lane = 0; lane < 8; lane++) begin
          if (tx_mac.tkeep[lane]) mac_bytes.push_back(tx_mac.tdata[8*lane+:8]);
        end
        if (tx_mac.tlast) begin
          last_sent = tx_open;
          last_seen = tx_mac;
          frame_done();
        end
        mac_in_frame = !tx_mac.tlast;
      end
    end

    // Resets in mid-traffic, and a frame in the first cycle after each
    if (segment_cycle == reset_at && !reset_armed && reset_left == 0) begin
      // Kind, encapsulation and beat step through every combination
      reset_armed   = 1'b1;
      reset_is_core = reset_draws[0];
      reset_udp     = reset_draws[1];
      reset_beat    = (reset_draws / 4) % (reset_udp ? UdpSyncBeats : EthernetSyncBeats);
      reset_draws++;
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        if (reset_is_core) begin
          core_rst_n <= 1'b1;
          enable_at = segment_cycle + 8;
        end else begin
          port_rst_n <= 1'b1;
          reset_release = 1'b1;
        end
        reset_at = segment_cycle + $urandom_range(10, 60);
      end
    end
    if (segment_cycle == enable_at) port_cfg.enable <= 1'b1;

    // Client side: a stalled beat is held. Ready is the MAC's ready while the
    // port's stream is open.
    client_ready = tx_mac_ready && stream_rst_n === 1'b1;
    stalled = port_rst_n === 1'b1 && tx_client.tvalid && !client_ready;
    if (port_rst_n !== 1'b1) frame_active = 1'b0;
    if (port_rst_n !== 1'b1 && !reset_release) begin
      tx_client <= '0;
    end else begin
      if (frame_active && tx_client.tvalid && !client_ready) stalled_on[beat_index] = 1'b1;
      if (frame_active && !tx_client.tvalid && beat_index > 0) bubble_before[beat_index] = 1'b1;
      if (frame_active && tx_client.tvalid && client_ready) begin
        beat_index++;
        if (tx_client.tlast) frame_active = 1'b0;
      end
      if (!stalled) begin
        if (!frame_active && (reset_release || $urandom_range(99) < 50)) new_frame();
        if (frame_active && (reset_release || $urandom_range(99) < valid_percent)) begin
          tx_client <= beat_of(beat_index);
        end else begin
          tx_client <= '0;
        end
      end
    end
    tx_mac_ready <= reset_release || $urandom_range(99) < ready_percent;
    reset_release = 1'b0;

    // Next local time
    advance(full_sec, time_ns, time_frac, next_sec, next_ns, next_frac);

    // Segment boundary: new time, egress and backpressure while disabled
    next_cycle(segment, segment_cycle, SegmentCycles);
    if (segment_cycle == 0) begin
      port_cfg.enable <= 1'b0;
    end else if (segment_cycle == 8) begin
      longint lead;
      int     egress;
      egress = segment_latency(segment);
      port_cfg.egress <= LatencyWidth'(egress);
      port_cfg.ingress <= LatencyWidth'($urandom);
      local_epoch <= EpochWidth'(segment);

      // Start shortly before a second, often at the end of a 1,024 s span
      lead     = 64'($urandom_range(20, 1200)) * PortStep / FracPerNs;
      next_sec = segment_seconds(segment);
      next_ns = NsPerSecond - lead;
      next_frac = 64'($urandom) % FracPerNs;
      ready_percent = (segment % 4 == 3) ? 100 : 10 * $urandom_range(3, 9);
      valid_percent = (segment % 4 == 2) ? 100 : 10 * $urandom_range(5, 10);
      reset_at = (segment % 3 != 0) ? 100 : -1;
      step_at = (segment % 2 == 1) ? $urandom_range(200, SegmentCycles - 200) : -1;
    end else if (segment_cycle == 16) begin
      port_cfg.enable <= 1'b1;
    end else if (segment_cycle > 16 && $urandom_range(1999) == 0) begin
      port_cfg.enable <= !port_cfg.enable;
    end
    if (segment_cycle > SegmentCycles - 200) begin
      reset_at    = -1;
      reset_armed = 1'b0;
    end

    // Step under traffic: time jumps up to 1,000 s either way in a new epoch
    if (segment_cycle == step_at) begin
      step(next_sec, next_ns);
      local_epoch <= local_epoch + 1'b1;
      steps++;
      if (mac_in_frame) steps_in_frame++;
    end
    if ($urandom_range(499) == 0) local_locked <= !local_locked;

    // Local time not yet set after a reset, in windows that start and end
    // inside frames
    if (segment % 4 == 1 && segment_cycle == 300) time_valid <= 1'b0;
    if (segment_cycle == 1100) time_valid <= 1'b1;
    if (mac_in_frame && (segment_cycle == 300 || segment_cycle == 1100) && segment % 4 == 1) begin
      time_changes_in_frame++;
    end
    full_sec  <= next_sec;
    time_ns   <= next_ns;
    time_frac <= next_frac;

  end

  // Start and finish
  initial begin
    port_rst_n    = 1'b1;
    core_rst_n    = 1'b1;
    enable_at     = -1;
    port_cfg      = '0;
    local_epoch   = '0;
    local_locked  = 1'b0;
    time_valid    = 1'b1;
    tx_client     = '0;
    tx_mac_ready  = 1'b0;
    full_sec      = 64'h3ff;
    time_ns       = NsPerSecond - 64'd100;
    time_frac     = 0;
    ready_percent = 100;
    valid_percent = 100;
    reset_at      = -1;
    step_at       = -1;
    segment       = 0;
    segment_cycle = 0;
    short_ends    = $test$plusargs("short_ends");
    #1;
    port_rst_n = 1'b0;
    core_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    port_rst_n <= 1'b1;
    core_rst_n <= 1'b1;

    wait (segment == NumSegments);
    for (int k = 0; k < NumFrameKinds; k++) begin
      check(kind_seen[k] > 5, $sformatf("too few frames of kind %s", frame_kind_e'(k)));
    end
    check(one_step_ethernet > 100 && one_step_udp > 100, "too few one-step Syncs");
    check(two_step_udp > 20, "too few two-step Syncs over UDP");
    check(unstamped_syncs > 0, "no Sync sent while disabled");
    check(unset_time_syncs > 10 && time_changes_in_frame > 2, $sformatf(
          "%0d one-step Syncs before local time was set, %0d changes inside a frame",
          unset_time_syncs, time_changes_in_frame));
    check(truncated > 0, "no Sync cut short");
    check(other_versions > 10 && other_messages > 10, "too few other versions or message types");
    for (int u = 0; u < 2; u++) begin
      check(stall_first[u] > 0 && stall_second[u] > 0 && bubble_between[u] > 0, $sformatf(
            "backpressure around correctionField not seen (%s)", u ? "UDP" : "Ethernet"));
    end
    check(bubble_checksum_flag > 0, "no bubble between the checksum and flag beats");
    check(rollover_in_frame > 0, "no second rollover between SOF and field");
    check(egress_rollover > 0, "egress never carried into the seconds");
    check(wrap_crossed > 0, "1,024 s wrap never crossed");
    check(reset_pulses > 0 && first_cycle_frames > 0, "no frame in the first cycle after reset");
    check(cut_prefixes > 0, "no frame cut by a port reset");
    for (int k = 0; k < 2; k++) begin
      for (int u = 0; u < 2; u++) begin
        for (int b = 0; b < (u ? UdpSyncBeats : EthernetSyncBeats); b++) begin
          check(reset_hits[k][u][b] > 0, $sformatf("no %s reset after beat %0d of a one-step %s Sync",
                                                   k ? "core" : "port", b, u ? "UDP" : "Ethernet"));
        end
      end
    end
    $display("%0d frames, %0d one-step Ethernet, %0d one-step UDP, %0d two-step UDP",
             frames_checked, one_step_ethernet, one_step_udp, two_step_udp);
    $display("stalls on the first and second correctionField beat: %0d/%0d Ethernet, %0d/%0d UDP",
             stall_first[0], stall_second[0], stall_first[1], stall_second[1]);
    $display("%0d rollovers in frame, %0d by egress, %0d 1,024 s wraps, %0d resets",
             rollover_in_frame, egress_rollover, wrap_crossed, reset_pulses);
    check(steps_in_frame > 0, "no step while a frame was in flight");
    check(held_beats > 100, $sformatf("only %0d beats held by the MAC", held_beats));
    if (short_ends) begin
      for (int u = 0; u < 2; u++) begin
        check(short_no_sync[u] > 10 && short_no_sync_stalled[u] > 0, $sformatf(
              "%0d stamped %s frames ended before versionPTP, %0d stalled on the last beat",
              short_no_sync[u], u ? "UDP" : "Ethernet II", short_no_sync_stalled[u]));
        check(short_syncs[u] > 10 && short_syncs_stalled[u] > 0, $sformatf(
              "%0d stamped %s Syncs ended early, %0d stalled on the last beat", short_syncs[u],
              u ? "UDP" : "Ethernet II", short_syncs_stalled[u]));
      end
      check(exact_frames > 0 && exact_stalled > 0, $sformatf(
            "%0d stamped 41-byte frames with a Sync in the null lanes, %0d stalled on the last beat",
            exact_frames, exact_stalled));
      $display("ended before versionPTP (all/last beat stalled): %0d/%0d Ethernet II, %0d/%0d UDP",
               short_no_sync[0], short_no_sync_stalled[0], short_no_sync[1],
               short_no_sync_stalled[1]);
      $display("Syncs ended early: %0d/%0d Ethernet II, %0d/%0d UDP, 41-byte case %0d/%0d",
               short_syncs[0], short_syncs_stalled[0], short_syncs[1], short_syncs_stalled[1],
               exact_frames, exact_stalled);
    end
    $display("%0d one-step Syncs before local time was set, %0d changes inside a frame",
             unset_time_syncs, time_changes_in_frame);
    $display("%0d steps, %0d in a frame", steps, steps_in_frame);
    finish_run("one-step test failed");
  end

  // Cycle watchdog
  localparam longint unsigned CycleBudget = 200_000;
`include "elt_tb_watchdog.svh"

endmodule
