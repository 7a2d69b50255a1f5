// TX stamp unit test against a reference model of the event sequence
module tb_tx_stamp;
  timeunit 1ps; timeprecision 1ps;
  import elt_pkg::*;
  import elt_port_stim_pkg::*;

  // Events leave this many port cycles after their handshake
  localparam int StampLatency = 1;

  localparam int NumSegments = 24;
  localparam int SegmentCycles = 1500;
  localparam longint ExactCycle = 40;

  // DUT
  bit                                clk;
  logic                              rst_n;
  logic                              boot_rst_n;
  logic                              pulse_rst_n = 1'b1;
  logic                              stream_rst_n;
  logic                              event_rst_n;
  elt_port_cfg_t                     port_cfg;
  elt_port_time_t                    local_time;
  logic           [  EpochWidth-1:0] local_epoch;
  logic                              local_locked;
  elt_axis_tx_t                      tx_mac;
  elt_axis_tx_t                      tx_open;
  logic                              tx_mac_ready;
  elt_decision_t                     decision;
  elt_decision_t                     decision_open;
  elt_tx_event_t  [             1:0] tx_event;
  elt_capture_t                      tx_frontier;
  logic                              sof_stamping;
  logic           [HighSecWidth-1:0] egress_high_sec;

  always #1280 clk = ~clk;

  assign rst_n = boot_rst_n && pulse_rst_n;

  // Resets as the port wires them: the stream closes at once and opens at the
  // third edge after the reset, the events stop two edges after it falls
  elt_tb_port_resets #(
    .StreamStages(3)
  ) u_resets (
    .clk         (clk),
    .port_rst_n  (rst_n),
    .core_rst_n  (1'b1),
    .stream_rst_n(stream_rst_n),
    .event_rst_n (event_rst_n),
    .track_rst_n ()
  );

  always_comb begin
    tx_open              = tx_mac;
    tx_open.tvalid       = tx_mac.tvalid && stream_rst_n;
    decision_open        = decision;
    decision_open.valid  = decision.valid && stream_rst_n;
  end

  elt_tx_stamp u_dut (
    .port_clk       (clk),
    .port_rst_n     (event_rst_n),
    .stream_rst_n   (stream_rst_n),
    .port_cfg       (port_cfg),
    .local_time     (local_time),
    .local_epoch    (local_epoch),
    .local_locked   (local_locked),
    .tx_mac         (tx_open),
    .tx_mac_ready   (tx_mac_ready),
    .decision       (decision_open),
    .tx_event       (tx_event),
    .tx_frontier    (tx_frontier),
    .sof_stamping   (sof_stamping),
    .egress_high_sec(egress_high_sec)
  );

  // Local time, driven from the model's own state
  longint full_sec;
  longint time_ns;
  longint time_frac;

  assign local_time = port_time(full_sec, time_ns, time_frac);

  // Reference stamp: local time plus egress, worked in 2^-24 ns
  typedef struct {
    longint sec;
    longint ns;
    int     subns;
    bit     exact;
  } ref_stamp_t;

  function automatic ref_stamp_t reference_stamp(longint sec, longint ns, longint frac, int egress);
    ref_stamp_t result;
    longint     total;
    total = ns * FracPerNs + frac + longint'(egress) * (64'd1 << 16);
    result.sec = sec;
    if (total >= NsPerSecond * FracPerNs) begin
      total = total - NsPerSecond * FracPerNs;
      result.sec = sec + 1;
      result.exact = total < (64'd1 << 16);
    end
    result.ns    = total / FracPerNs;
    result.subns = int'((total % FracPerNs) / (64'd1 << 20));
    return result;
  endfunction

  // Expected outputs for one handshake cycle
  typedef struct {
    bit                      in_reset;
    longint                  local_sec;
    ref_stamp_t              stamp;
    logic [EpochWidth-1:0]   epoch;
    bit                      locked;
    bit                      decision_valid;
    bit                      is_abort;
    logic [FrameIdWidth-1:0] decision_id;
    bit                      sof_valid;
    bit                      speculative;
    bit                      two_step;
    logic [FrameIdWidth-1:0] sof_id;
  } expect_t;

  expect_t history            [StampLatency];
  bit      model_in_frame;

  // Results
  int      sof_events;
  int      decision_events;
  int      double_cycles;
  int      rollover_events;
  int      wrap_events;
  int      dropped_disabled;
  int      reset_pulses;
  int      first_cycle_events;
  int      events_at_reset;
  int      subns_seen;
  int      exact_hits;

  // Frontier watermark per epoch: full seconds, ns, sub-ns as one key
  bit                    frontier_known;
  logic [EpochWidth-1:0] frontier_epoch;
  logic [          81:0] frontier_max;

  function automatic logic [81:0] key_of(logic [HighSecWidth-1:0] high, elt_capture_t stamp);
    return {high, stamp.sec, stamp.ns, stamp.subns};
  endfunction

  function automatic elt_capture_t capture_of(expect_t entry);
    elt_capture_t capture;
    capture.epoch = entry.epoch;
    capture.sec   = entry.stamp.sec[LowSecWidth-1:0];
    capture.ns    = entry.stamp.ns[NsWidth-1:0];
    capture.subns = entry.stamp.subns[SubNsWidth-1:0];
    return capture;
  endfunction

  task automatic check_outputs(input expect_t expected, input expect_t current);
    logic [81:0] frontier_key;
    elt_capture_t stamp_expected;

    // Frontier: the stamp a frame starting in this cycle would get
    stamp_expected = capture_of(expected);
    if (!current.in_reset) begin
      check(tx_frontier == capture_of(current), $sformatf(
            "frontier %p expected %p", tx_frontier, capture_of(current)));
    end

    // Slot 0: decision
    check(tx_event[0].valid == expected.decision_valid, "decision slot valid");
    if (tx_event[0].valid && expected.decision_valid) begin
      check(tx_event[0].kind == (expected.is_abort ? KindAbort : KindCommit), "decision kind");
      check(tx_event[0].frame_id == expected.decision_id, "decision frame ID");
      check(!tx_event[0].speculative && !tx_event[0].two_step, "decision flags");
      check(tx_event[0].locked == expected.locked, "decision locked flag");
      check(tx_event[0].stamp == stamp_expected, $sformatf(
            "decision stamp %p expected %p", tx_event[0].stamp, stamp_expected));
      decision_events++;
    end

    // Slot 1: SOF
    check(tx_event[1].valid == expected.sof_valid, "SOF slot valid");
    if (tx_event[1].valid && expected.sof_valid) begin
      check(tx_event[1].kind == KindTxSof, "SOF kind");
      check(tx_event[1].frame_id == expected.sof_id, "SOF frame ID");
      check(tx_event[1].speculative == expected.speculative, "SOF speculative flag");
      check(tx_event[1].two_step == expected.two_step, "SOF two-step flag");
      check(tx_event[1].locked == expected.locked, "SOF locked flag");
      check(tx_event[1].stamp == stamp_expected, $sformatf(
            "SOF stamp %p expected %p", tx_event[1].stamp, stamp_expected));
      sof_events++;
    end

    if (tx_event[0].valid && tx_event[1].valid) begin
      double_cycles++;
    end
    if (!expected.in_reset && (tx_event[0].valid || tx_event[1].valid)) begin
      if (expected.stamp.sec != expected.local_sec) begin
        rollover_events++;
      end
      if (expected.stamp.subns != 0) begin
        subns_seen++;
      end
    end
    if (!expected.in_reset && expected.stamp.exact) begin
      exact_hits++;
    end

    // No later event below an earlier frontier of its epoch
    if (!expected.in_reset && !current.in_reset) begin
      frontier_key = key_of(current.stamp.sec[SecWidth-1:LowSecWidth], tx_frontier);
      for (int s = 0; s < 2; s++) begin
        if (tx_event[s].valid && frontier_known && tx_event[s].stamp.epoch == frontier_epoch) begin
          check(key_of(expected.stamp.sec[SecWidth-1:LowSecWidth], tx_event[s].stamp
                ) >= frontier_max, "event below an earlier frontier");
        end
      end
      if (!frontier_known || tx_frontier.epoch != frontier_epoch) begin
        frontier_known = 1'b1;
        frontier_epoch = tx_frontier.epoch;
        frontier_max   = frontier_key;
      end else if (frontier_key > frontier_max) begin
        frontier_max = frontier_key;
      end
    end
  endtask


  // Stimulus state
  int                              segment;
  int                              segment_cycle;
  int                              reset_at;
  int                              reset_left;
  int                              ready_percent;
  int                              valid_percent;
  int                              beats_left;
  bit                              first_beat;
  logic         [FrameIdWidth-1:0] next_frame_id;
  elt_tx_user_t                    frame_user;
  logic         [FrameIdWidth-1:0] pending       [$];
  bit                              reset_release;
  int                              open_in;
  bit                              reset_after_event;

  function automatic elt_tx_user_t random_user();
    elt_tx_user_t user;
    user.frame_id    = $urandom;
    user.speculative = 1'($urandom);
    user.two_step    = 1'($urandom);
    return user;
  endfunction

  always @(posedge clk) begin
    expect_t       now;
    bit            handshake;
    bit            stalled;
    longint        next_sec;
    longint        next_ns;
    longint        next_frac;
    elt_axis_tx_t  next_beat;
    bit            next_ready;
    bit            next_sof;
    elt_decision_t next_decision;

    // Model of the handshake cycle just ending. The stream reset closes the
    // stream and clears the frame flag, the event reset clears the event
    // flags, and between the two an event already taken still comes out.
    now = '{default: 0};
    now.in_reset = stream_rst_n !== 1'b1 || event_rst_n !== 1'b1;
    if (stream_rst_n !== 1'b1) begin
      model_in_frame = 1'b0;
    end
    if (!now.in_reset) begin
      handshake     = tx_open.tvalid && tx_mac_ready;
      now.local_sec = full_sec;
      now.stamp     = reference_stamp(full_sec, time_ns, time_frac, int'(port_cfg.egress));
      check(egress_high_sec == now.stamp.sec[SecWidth-1:LowSecWidth], $sformatf(
            "high seconds %0h expected %0h", egress_high_sec, now.stamp.sec[SecWidth-1:LowSecWidth]
            ));
      now.epoch          = local_epoch;
      now.locked         = local_locked;
      now.decision_valid = port_cfg.enable && decision_open.valid;
      now.is_abort       = decision.is_abort;
      now.decision_id    = decision.frame_id;
      now.sof_valid      = port_cfg.enable && handshake && !model_in_frame;
      check(sof_stamping == now.sof_valid, $sformatf(
            "sof_stamping %b expected %b", sof_stamping, now.sof_valid));
      now.speculative    = tx_mac.tuser.speculative;
      now.two_step       = tx_mac.tuser.two_step;
      now.sof_id         = tx_mac.tuser.frame_id;
      if (!port_cfg.enable && (decision.valid || (handshake && !model_in_frame))) begin
        dropped_disabled++;
      end
      if (reset_release && (now.sof_valid || now.decision_valid)) begin
        first_cycle_events++;
      end
      if (handshake) begin
        model_in_frame = !tx_mac.tlast;
      end
    end
    reset_release = 1'b0;

    // Compare outputs with the cycle StampLatency back. Once the event reset
    // has fallen the flags read zero.
    if (event_rst_n !== 1'b1) begin
      history[StampLatency-1].decision_valid = 1'b0;
      history[StampLatency-1].sof_valid      = 1'b0;
    end
    if (segment == 0 && segment_cycle <= 4) begin
      // Event reset not yet known
    end else if (now.in_reset) begin
      if (history[StampLatency-1].decision_valid || history[StampLatency-1].sof_valid) begin
        events_at_reset++;
      end
      check_outputs(history[StampLatency-1], now);
    end else begin
      check_outputs(history[StampLatency-1], now);
      if (history[StampLatency-1].stamp.sec != history[StampLatency-1].local_sec &&
          history[StampLatency-1].stamp.sec[LowSecWidth-1:0] == 0) begin
        wrap_events++;
      end
    end
    for (int i = StampLatency - 1; i > 0; i--) begin
      history[i] = history[i-1];
    end
    history[0] = now;

    // Next local time
    advance(full_sec, time_ns, time_frac, next_sec, next_ns, next_frac);

    // Segment boundary: new epoch, time, egress and backpressure while disabled
    next_cycle(segment, segment_cycle, SegmentCycles);
    if (segment_cycle == 0) begin
      port_cfg.enable <= 1'b0;
    end else if (segment_cycle == 8) begin
      longint lead;
      longint exact_start;
      int     egress;
      egress = segment_latency(segment);
      port_cfg.egress <= LatencyWidth'(egress);
      local_epoch     <= EpochWidth'(segment);

      // Start time: shortly before a second, sometimes in the first microsecond
      lead     = 64'($urandom_range(50, 1200)) * PortStep / FracPerNs;
      next_sec = segment_seconds(segment);
      next_ns   = (segment % 5 == 4) ? 64'($urandom_range(0, 1000)) : NsPerSecond - lead;
      next_frac = 64'($urandom) % FracPerNs;

      // Some segments land exactly on the second, egress included, ExactCycle cycles in
      if (segment % 5 == 2) begin
        exact_start = NsPerSecond * FracPerNs - longint'(egress) * (64'd1 << 16) +
            64'($urandom_range(0, 16'hffff)) - ExactCycle * PortStep;
        next_ns = exact_start / FracPerNs;
        next_frac = exact_start % FracPerNs;
      end
      ready_percent = (segment % 3 == 0) ? 100 : 10 * $urandom_range(2, 9);
      valid_percent = 10 * $urandom_range(5, 10);
      if (reset_after_event) begin
        reset_at = $urandom_range(100, 200);
      end else begin
        reset_at = (segment % 6 == 5) ? $urandom_range(100, SegmentCycles - 100) : -1;
      end
    end else if (segment_cycle == 16) begin
      port_cfg.enable <= 1'b1;
    end else if (segment_cycle > 16 && $urandom_range(999) == 0) begin
      port_cfg.enable <= !port_cfg.enable;
    end
    if ($urandom_range(499) == 0) begin
      local_locked <= !local_locked;
    end
    full_sec  <= next_sec;
    time_ns   <= next_ns;
    time_frac <= next_frac;

    // Port reset in mid-traffic, in the reset test right after an event
    // was taken. The stream opens at the third edge after the release.
    if (open_in > 0) begin
      open_in--;
      if (open_in == 0) begin
        reset_release = 1'b1;
      end
    end
    if (reset_at >= 0 && segment_cycle >= reset_at && reset_left == 0 && open_in == 0 &&
        (!reset_after_event || now.sof_valid || now.decision_valid)) begin
      reset_left = $urandom_range(1, 5);
      reset_pulses++;
      pulse_rst_n <= 1'b0;
      reset_at = reset_after_event ? segment_cycle + $urandom_range(30, 150) : -1;
      if (reset_at > SegmentCycles - 60) begin
        reset_at = -1;
      end
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        pulse_rst_n <= 1'b1;
        open_in = 3;
      end
    end

    // Stream: a stalled beat is held, otherwise the next beat or a bubble
    stalled   = tx_mac.tvalid && !tx_mac_ready;
    next_beat = tx_mac;
    if (tx_open.tvalid && tx_mac_ready) begin
      if (first_beat) begin
        pending.push_back(frame_user.frame_id);
      end
      first_beat = 1'b0;
      beats_left--;
    end
    // After a reset the held beat, or a new frame, is accepted in the first cycle
    if (!stalled) begin
      if (beats_left == 0 && (reset_release || $urandom_range(99) < 40)) begin
        beats_left          = $urandom_range(1, 12);
        first_beat          = 1'b1;
        frame_user          = random_user();
        frame_user.frame_id = next_frame_id;
        next_frame_id++;
      end
      next_beat.tvalid = beats_left > 0 && (reset_release || $urandom_range(99) < valid_percent);
      next_beat.tdata  = {$urandom, $urandom};
      next_beat.tkeep  = beats_left == 1 ? 8'($urandom_range(1, 255)) : 8'hff;
      next_beat.tlast  = beats_left == 1;
      next_beat.tuser  = first_beat ? frame_user : random_user();
    end
    next_ready             = reset_release || $urandom_range(99) < ready_percent;
    next_sof               = next_beat.tvalid && next_ready && first_beat;

    // Decisions: often in the cycle of the next frame start
    next_decision          = '0;
    next_decision.frame_id = $urandom;
    next_decision.is_abort = 1'($urandom);
    if (pending.size() > 0 && (reset_release || (next_sof && 1'($urandom_range(
        1
      ))) || $urandom_range(
        99
      ) < 15)) begin
      next_decision.valid    = 1'b1;
      next_decision.frame_id = pending.pop_front();
    end else if ($urandom_range(199) == 0 || reset_release) begin
      next_decision.valid = 1'b1;
    end

    tx_mac       <= next_beat;
    tx_mac_ready <= next_ready;
    decision     <= next_decision;
  end

  // Start and finish
  initial begin
    // Reset edge after time zero, so that no flop misses it
    boot_rst_n    = 1'b1;
    reset_after_event = $test$plusargs("reset_after_event");
    open_in       = 0;
    port_cfg      = '0;
    local_epoch   = '0;
    local_locked  = 1'b0;
    tx_mac        = '0;
    tx_mac_ready  = 1'b0;
    decision      = '0;
    full_sec      = 64'h3ff;
    time_ns       = NsPerSecond - 64'd100;
    time_frac     = 0;
    next_frame_id = 32'h1000;
    ready_percent = 100;
    valid_percent = 100;
    reset_at      = -1;
    segment       = 0;
    segment_cycle = 0;
    #1;
    boot_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    boot_rst_n <= 1'b1;

    wait (segment == NumSegments);
    check(sof_events > 100, "too few SOF events");
    check(decision_events > 100, "too few decision events");
    check(double_cycles > 10, "decision in a SOF cycle not seen");
    check(rollover_events > 10, "egress never carried into seconds");
    check(wrap_events > 0, "ten-bit seconds wrap never crossed");
    check(dropped_disabled > 0, "no event offered while disabled");
    check(reset_pulses > 0 && first_cycle_events > 0, "no event in the first cycle after reset");
    check(subns_seen > 0, "sub-nanosecond never nonzero");
    if (reset_after_event) begin
      check(events_at_reset > 50, $sformatf("only %0d events out after the reset fell", events_at_reset));
    end
    check(exact_hits > 0, "stamp never landed exactly on a second");
    $display(
      "%0d SOF, %0d decisions, %0d shared cycles, %0d rollovers, %0d wraps, %0d exact, %0d resets",
      sof_events, decision_events, double_cycles, rollover_events, wrap_events, exact_hits,
      reset_pulses);
    $display("%0d events taken in the cycle before a reset", events_at_reset);
    $display("%0d cycles of a budget of %0d", clock_cycles, CycleBudget);
    finish_run("TX stamp test failed");
  end

  // Cycle watchdog
  localparam longint unsigned CycleBudget = 150_000;
`include "elt_tb_watchdog.svh"

endmodule
