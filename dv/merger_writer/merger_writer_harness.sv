// One event writer against a model FIFO, every written entry decoded and checked
module merger_writer_harness
  import elt_pkg::*;
  import elt_merger_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned PayloadWidth = TxPayloadWidth,
    parameter int unsigned Depth = 16,
    parameter longint FrontierLag = 0
) (
    output bit done,
    output int passes,
    output int fails
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned EntryWidth = EntryTagWidth + entry_body_width(PayloadWidth);
  localparam longint FinePerSecond = 64'd16_000_000_000;
  localparam longint FinePerCycle = 41;
  localparam longint LossMax = 65535;
  localparam int unsigned History = 8;

  typedef logic [PayloadWidth-1:0] payload_t;

  typedef struct {
    elt_capture_t stamp;
    payload_t     payload;
  } event_t;

  // Clock and resets
  bit   clk;
  logic rst_n = 1'b0;
  logic port_reset = 1'b0;

  always #1280 clk = ~clk;

  // DUT
  logic         [      Lanes-1:0]                   event_valid = '0;
  elt_capture_t [      Lanes-1:0]                   event_stamp;
  logic         [      Lanes-1:0][PayloadWidth-1:0] event_payload;
  elt_capture_t                                     frontier;
  logic                                             wr_en;
  logic         [ EntryWidth-1:0]                   wr_data;
  logic                                             wr_full = 1'b0;
  logic         [$clog2(Depth):0]                   wr_level = '0;

  elt_merger_writer #(
      .Lanes            (Lanes),
      .EventPayloadWidth(PayloadWidth),
      .FifoDepth        (Depth)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_reset   (port_reset),
      .event_valid  (event_valid),
      .event_stamp  (event_stamp),
      .event_payload(event_payload),
      .frontier     (frontier),
      .wr_en        (wr_en),
      .wr_data      (wr_data),
      .wr_full      (wr_full),
      .wr_level     (wr_level)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $error("%0d lanes: %s", Lanes, what);
    end
  endtask

  // Time: 1/16 ns since an arbitrary origin, kept whole so that seconds wrap only
  // in the 10-bit capture
  int unsigned epoch = 7;
  longint      now_fine = 64'd5000 * FinePerSecond + 1023 * FinePerSecond - 64'd80_000;
  longint      last_stamp = 0;

  function automatic elt_capture_t capture_of(int unsigned at_epoch, longint fine);
    elt_capture_t capture;
    longint       in_second = fine % FinePerSecond;
    capture.epoch = 4'(at_epoch);
    capture.sec   = 10'(fine / FinePerSecond);
    capture.ns    = 30'(in_second / 16);
    capture.subns = 4'(in_second % 16);
    return capture;
  endfunction

  function automatic longint fine_of(elt_capture_t capture);
    return longint'(capture.ns) * 16 + longint'(capture.subns);
  endfunction

  // Signed distance b - a in_second the 10-bit second window
  function automatic longint distance(elt_capture_t a, elt_capture_t b);
    logic signed [9:0] sec_diff = b.sec - a.sec;
    return longint'(sec_diff) * FinePerSecond + fine_of(b) - fine_of(a);
  endfunction

  function automatic elt_capture_t rebuild(elt_capture_t base, longint delta);
    elt_capture_t capture = base;
    longint       fine = fine_of(base) + delta;
    if (fine >= FinePerSecond) begin
      fine -= FinePerSecond;
      capture.sec = base.sec + 1'b1;
    end
    capture.ns    = 30'(fine / 16);
    capture.subns = 4'(fine % 16);
    return capture;
  endfunction

  // Stimulus settings, changed by the phases
  bit          events_on = 1'b0;
  int unsigned event_percent = 0;
  int unsigned pair_percent = 0;
  int unsigned min_spacing = 1;
  int unsigned read_percent = 100;
  int unsigned jump_permille = 0;
  int unsigned step_permille = 0;
  int unsigned inject_count = 0;
  bit          force_step = 1'b0;
  longint      before_second = -1;
  longint      advance_fine = 0;

  // Scoreboard
  event_t      sent                 [$];
  bit          recording = 1'b0;
  event_t      offered              [$];
  longint      offered_fine         [$];
  logic [EntryWidth-1:0] recorded   [$];
  longint      missing = 0;
  longint      reported = 0;
  int unsigned serial = 0;
  longint      cycle = 0;
  longint      last_event_cycle = 0;

  // Stimulus
  always @(posedge clk) begin
    logic         [Lanes-1:0]                   valid;
    elt_capture_t [Lanes-1:0]                   stamps;
    logic         [Lanes-1:0][PayloadWidth-1:0] payloads;
    elt_capture_t                               stamp;
    longint                                     stamp_fine;
    longint                                     low;
    int unsigned                                count;

    cycle++;
    now_fine += FinePerCycle + advance_fine;
    advance_fine = 0;
    if (events_on && $urandom_range(999) < jump_permille) begin
      now_fine += longint'($urandom_range(800_000, 40_000));
    end
    if (force_step || (events_on && $urandom_range(999) < step_permille)) begin
      force_step = 1'b0;
      epoch = (epoch + 1) % 16;
      now_fine += longint'($urandom_range(
          2_000_000
      )) - 64'd1_000_000 + ($urandom_range(
          3
      ) == 0 ? FinePerSecond - 64'd2_000_000 : 0);
      last_stamp = 0;
    end

    if (before_second >= 0) begin
      automatic longint target = (now_fine / FinePerSecond + 1) * FinePerSecond - before_second;
      now_fine      = target > now_fine ? target : target + FinePerSecond;
      before_second = -1;
    end

    count = inject_count;
    inject_count = 0;
    if (events_on && cycle - last_event_cycle >= min_spacing && $urandom_range(
            99
        ) < event_percent) begin
      count = (Lanes == 2 && $urandom_range(99) < pair_percent) ? 2 : 1;
    end

    low = now_fine - FrontierLag;
    if (last_stamp > low) low = last_stamp;
    stamp_fine = low + longint'($urandom_range(32'(now_fine - low)));
    stamp = capture_of(epoch, stamp_fine);

    // Lanes without an event carry junk
    for (int lane = 0; lane < Lanes; lane++) begin
      valid[lane]    = 1'b0;
      stamps[lane]   = elt_capture_t'({$urandom, $urandom});
      payloads[lane] = PayloadWidth'({$urandom, $urandom});
    end

    if (count == 2) begin
      valid = '1;
    end else if (count == 1) begin
      valid[$urandom_range(Lanes-1)] = 1'b1;
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      if (valid[lane]) begin
        event_t item;
        item.stamp     = stamp;
        item.payload   = PayloadWidth'({$urandom, 20'(serial)});
        stamps[lane]   = stamp;
        payloads[lane] = item.payload;
        sent.push_back(item);
        if (recording) begin
          offered.push_back(item);
          offered_fine.push_back(stamp_fine);
        end
        serial++;
        last_stamp       = stamp_fine;
        last_event_cycle = cycle;
      end
    end

    event_valid   <= valid;
    event_stamp   <= stamps;
    event_payload <= payloads;
    frontier      <= capture_of(epoch, now_fine - FrontierLag);
  end

  // Model FIFO. Reads reach the writer's view two cycles late, as through the
  // pointer synchronizer.
  int unsigned        fill = 0;
  int unsigned        seen_fill = 0;
  bit                 unread_marks              [      $];
  bit                 marks_only_q = 1'b1;
  bit           [1:0] read_delay = '0;
  longint             edge_count = 0;

  // What the writer sampled in recent cycles
  bit                 hist_event                [History];
  bit                 hist_write                [History];
  bit                 hist_marks_only           [History];
  elt_capture_t       hist_frontier             [History];

  // Entry decode
  elt_capture_t       base;
  bit                 base_valid = 1'b0;
  bit                 expect_restart = 1'b1;
  bit                 loss_saturated = 1'b0;

  // The last mark stays open until the next entry shows whether it was the base
  // of an event or a watermark
  bit                 mark_open = 1'b0;
  longint             mark_edge;
  bit                 mark_quiet;
  bit                 mark_marks_only;
  bit                 mark_at_frontier;
  bit                 mark_ahead;
  bit                 mark_needed;

  bit                 measure_watermarks = 1'b0;
  int unsigned        watermarks = 0;
  longint             last_watermark_edge = -1;
  longint             watermark_gap_max = 0;

  function automatic int unsigned slot(longint at_edge);
    return int'(at_edge % History);
  endfunction

  task automatic close_mark(input bit is_base);
    if (!mark_open) return;
    mark_open = 1'b0;
    if (is_base) begin
      check(mark_needed, "mark written where a delta would fit");
      return;
    end
    check(mark_quiet, "watermark within 2 cycles of an event or a write");
    check(mark_marks_only,
          "watermark while an event, a loss entry or three marks were seen unread");
    check(mark_at_frontier, "watermark not at the frontier");
    check(mark_ahead, "watermark not past the previous entry");
    if (measure_watermarks) begin
      watermarks++;
      if (last_watermark_edge >= 0 && mark_edge - last_watermark_edge > watermark_gap_max) begin
        watermark_gap_max = mark_edge - last_watermark_edge;
      end
      last_watermark_edge = mark_edge;
    end
  endtask

  task automatic decode(input logic [EntryWidth-1:0] data);
    elt_entry_tag_e                       tag = elt_entry_tag_e'(data[EntryWidth-1-:EntryTagWidth]);
    elt_capture_t                         capture;
    logic           [EntryDeltaWidth-1:0] delta;
    payload_t                             payload;
    int                                   found;

    case (tag)
      TagMark, TagRestart: begin
        close_mark(1'b0);
        capture = data[CaptureWidth-1:0];
        check((tag == TagRestart) == expect_restart, $sformatf(
              "%s where a %s was due", tag.name(), expect_restart ? "restart" : "mark"));
        if (!expect_restart && base_valid && capture.epoch == base.epoch) begin
          check(distance(base, capture) >= 0, "mark before the previous entry");
        end
        mark_open  = 1'b1;
        mark_edge  = edge_count;
        mark_quiet = 1'b1;
        for (longint back = 1; back <= 2; back++) begin
          if (hist_event[slot(edge_count-back)] || hist_write[slot(edge_count-back)]) begin
            mark_quiet = 1'b0;
          end
        end
        mark_marks_only = hist_marks_only[slot(edge_count-1)];
        mark_at_frontier = capture == hist_frontier[slot(edge_count-1)] ||
            capture == hist_frontier[slot(edge_count-2)];
        mark_ahead = expect_restart || !base_valid || capture.epoch != base.epoch ||
            distance(base, capture) > 0;
        mark_needed = expect_restart || !base_valid || capture.epoch != base.epoch ||
            distance(base, capture) < 0 || distance(base, capture) >= (64'd1 << EntryDeltaWidth);
        expect_restart = 1'b0;
        base = capture;
        base_valid = 1'b1;
      end
      TagEvent: begin
        delta   = data[EntryDeltaWidth-1:0];
        payload = data[EntryDeltaWidth+:PayloadWidth];
        close_mark(delta == '0);
        check(base_valid, "event entry before a mark");
        capture = rebuild(base, longint'(delta));
        found   = -1;
        foreach (sent[i]) begin
          if (found < 0 && sent[i].stamp == capture && sent[i].payload == payload) begin
            found = i;
          end
        end
        check(found >= 0, $sformatf("event entry %h matches no waiting event", data));
        if (found >= 0) begin
          missing += found;
          repeat (found + 1) void'(sent.pop_front());
        end
        base = capture;
      end
      default: begin
        close_mark(1'b0);
        check(data[EntryLossWidth-1:0] != '0, "loss entry of zero");
        reported += longint'(data[EntryLossWidth-1:0]);
        if (data[EntryLossWidth-1:0] == EntryLossWidth'(LossMax)) begin
          loss_saturated = 1'b1;
        end
      end
    endcase
  endtask

  always @(posedge clk or negedge rst_n) begin
    bit read_now;
    if (!rst_n) begin
      fill       = 0;
      seen_fill  = 0;
      read_delay = '0;
      wr_full <= 1'b0;
      wr_level <= '0;
      marks_only_q <= 1'b1;
      unread_marks.delete();
    end else begin
      edge_count++;
      if (wr_en) begin
        check(!wr_full, "write while full");
        check(!port_reset, "write in port reset");
        decode(wr_data);
        if (recording) recorded.push_back(wr_data);
        unread_marks.push_back(wr_data[EntryWidth-1-:EntryTagWidth] inside {TagMark, TagRestart});
        fill++;
        seen_fill++;
      end
      check(fill <= Depth, "model FIFO overfilled");
      // A mark written just before a port reset may have lost its event to the reset
      if (port_reset) begin
        expect_restart = 1'b1;
        base_valid     = 1'b0;
        mark_open      = 1'b0;
      end
      hist_event[slot(edge_count)]    = event_valid != '0;
      hist_write[slot(edge_count)]    = wr_en;
      hist_marks_only[slot(edge_count)] = marks_only_q;
      hist_frontier[slot(edge_count)] = frontier;

      read_now = fill > 0 && $urandom_range(99) < read_percent;
      if (read_now) fill--;
      if (read_delay[1]) begin
        seen_fill--;
        void'(unread_marks.pop_front());
      end
      read_delay = {read_delay[0], read_now};
      wr_full <= seen_fill >= Depth;
      wr_level <= seen_fill;
      marks_only_q <= seen_fill < 3 && !(0 inside {unread_marks});
    end
  end

  // Phases
  task automatic traffic(input int unsigned cycles, input int unsigned events,
                         input int unsigned pairs, input int unsigned spacing,
                         input int unsigned reads, input int unsigned jumps,
                         input int unsigned steps);
    event_percent = events;
    pair_percent  = pairs;
    min_spacing   = spacing;
    read_percent  = reads;
    jump_permille = jumps;
    step_permille = steps;
    events_on     = 1'b1;
    repeat (cycles) @(posedge clk);
    events_on = 1'b0;
  endtask

  task automatic settle();
    events_on    = 1'b0;
    read_percent = 100;
    repeat (80) @(posedge clk);
    missing += sent.size();
    sent.delete();
  endtask

  task automatic account(input string phase);
    check(missing == reported, $sformatf(
          "%s: %0d events missing, %0d reported lost", phase, missing, reported));
  endtask

  task automatic lossless(input string phase, input int unsigned cycles, input int unsigned events,
                          input int unsigned pairs, input int unsigned spacing,
                          input int unsigned jumps, input int unsigned steps);
    longint missing_before = missing;
    longint reported_before = reported;
    traffic(cycles, events, pairs, spacing, 100, jumps, steps);
    settle();
    check(missing == missing_before && reported == reported_before, $sformatf(
          "%s: %0d events lost with the FIFO never full", phase, missing - missing_before));
  endtask

  task automatic port_reset_pulse(input int unsigned cycles);
    @(posedge clk);
    port_reset <= 1'b1;
    repeat (cycles) @(posedge clk);
    port_reset <= 1'b0;
  endtask

  task automatic mixed_phases();
    // Event cycles at least 3 apart, with pairs, gaps and epoch changes
    lossless("sparse", 3000, 50, 50, 3, 20, 5);

    // Idle stream: watermarks at a steady pace
    settle();
    measure_watermarks = 1'b1;
    repeat (200) @(posedge clk);
    measure_watermarks = 1'b0;
    check(watermarks >= 30, $sformatf("%0d watermarks in 200 idle cycles", watermarks));
    check(watermark_gap_max <= 6, $sformatf(
          "watermarks up to %0d cycles apart while idle", watermark_gap_max));

    // One event every cycle
    lossless("steady", 400, 100, 0, 1, 0, 0);

    // Slow reader, dense events
    traffic(4000, 60, 30, 1, 30, 20, 5);
    settle();
    account("pressure");

    // Reader stopped
    traffic(300, 50, 30, 1, 0, 10, 0);
    settle();
    account("full");

    // Port resets in mid-traffic, some with a loss count pending
    for (int i = 0; i < 12; i++) begin
      fork
        traffic($urandom_range(300, 40), 60, 30, 1, (i % 3 == 0) ? 0 : 50, 10, 3);
        begin
          repeat ($urandom_range(30, 10)) @(posedge clk);
          port_reset_pulse($urandom_range(20, 2));
        end
      join
    end
    settle();
    account("port resets");

    // A core reset clears the loss count
    traffic(200, 60, 30, 1, 0, 0, 0);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    sent.delete();
    missing        = 0;
    reported       = 0;
    base_valid     = 1'b0;
    expect_restart = 1'b1;
    mark_open      = 1'b0;
    rst_n <= 1'b1;
    settle();
    check(reported == 0, $sformatf("%0d losses reported after a core reset", reported));
    account("core reset");

    // Saturating loss count
    begin
      automatic longint reported_before = reported;
      traffic((LossMax + 600) / Lanes, 100, 100, 1, 0, 0, 0);
      settle();
      check(loss_saturated && reported - reported_before == LossMax, $sformatf(
            "%0d losses reported past saturation", reported - reported_before));
      missing = reported;
    end

    // Deltas across a second, from a reference up to 2.6 us before it
    for (int i = 0; i < 40; i++) begin
      automatic longint missing_before = missing;
      automatic longint reported_before = reported;
      read_percent  = 0;
      before_second = longint'($urandom_range(40_000, 100));
      @(posedge clk);
      inject_count = 1;
      repeat ($urandom_range(1000, 1)) @(posedge clk);
      inject_count = Lanes;
      repeat (2) @(posedge clk);
      settle();
      check(missing == missing_before && reported == reported_before, $sformatf(
            "%0d events lost across a second, %0d reported",
            missing - missing_before,
            reported - reported_before
            ));
    end

    // A step in a burst: a pair in the first cycle of the new epoch, then an event
    // every cycle, starting from an idle writer
    begin
      automatic longint missing_before = missing;
      automatic longint reported_before = reported;
      for (int i = 0; i < 40; i++) begin
        read_percent = 100;
        repeat ($urandom_range(16, 6)) @(posedge clk);
        force_step   = 1'b1;
        inject_count = Lanes;
        @(posedge clk);
        traffic($urandom_range(12, 1), 100, 0, 1, 100, 0, 0);
      end
      settle();
      check(missing == missing_before && reported == reported_before, $sformatf(
            "%0d events lost in bursts at a step", missing - missing_before));
    end

    lossless("sparse again", 1000, 50, 50, 3, 20, 5);
  endtask

  // Deltas across a second rollover
  localparam longint DeltaLimit = 2048;  // 128 ns

  int unsigned fitting_crossings = 0;
  int unsigned marked_crossings = 0;
  bit          wrap_crossed = 1'b0;

  function automatic logic [EntryWidth-1:0] mark_entry(elt_capture_t stamp);
    logic [EntryWidth-1:0] entry = '0;
    entry[EntryWidth-1-:EntryTagWidth] = TagMark;
    entry[CaptureWidth-1:0] = stamp;
    return entry;
  endfunction

  function automatic logic [EntryWidth-1:0] event_entry(longint delta, payload_t payload);
    logic [EntryWidth-1:0] entry = '0;
    entry[EntryWidth-1-:EntryTagWidth] = TagEvent;
    entry[EntryDeltaWidth+:PayloadWidth] = payload;
    entry[EntryDeltaWidth-1:0] = EntryDeltaWidth'(delta);
    return entry;
  endfunction

  function automatic string describe(logic [EntryWidth-1:0] entry);
    elt_entry_tag_e tag = elt_entry_tag_e'(entry[EntryWidth-1-:EntryTagWidth]);
    elt_capture_t   capture = entry[CaptureWidth-1:0];
    if (tag == TagEvent) begin
      return $sformatf("event %h with delta %0d/16 ns", entry[EntryDeltaWidth+:PayloadWidth],
                       entry[EntryDeltaWidth-1:0]);
    end
    return $sformatf("%s at %0d s %0d ns %0d/16", tag.name(), capture.sec, capture.ns,
                     capture.subns);
  endfunction

  // Set at the falling edge, so that the next port cycle takes the event
  task automatic offer(input int unsigned gap, input longint extra);
    repeat (gap) @(negedge clk);
    advance_fine = extra;
    inject_count = 1;
  endtask

  // The first event lands lead 1/16 ns before a second boundary, then one event
  // follows per gap, each gap a number of port cycles plus extra 1/16 ns
  task automatic rollover(input string name, input longint lead, input bit wrap,
                          input int unsigned gaps[$], input longint extras[$]);
    logic [EntryWidth-1:0] expected[$];
    longint                second;
    longint                target;

    // We stop the reader, so the FIFO holds an event or three marks from here
    // on and no watermark may come between the events
    @(negedge clk);
    read_percent = 0;
    repeat (30) @(negedge clk);

    // The first event is at least a second past every earlier entry, well
    // inside the 10-bit seconds window
    second = now_fine / FinePerSecond + 2;
    if (wrap) second = (second + 1023) / 1024 * 1024;
    target = second * FinePerSecond - lead;
    check(target - now_fine < 256 * FinePerSecond, $sformatf("%s: jump too far", name));

    offered.delete();
    offered_fine.delete();
    recorded.delete();
    recording    = 1'b1;
    advance_fine = target - now_fine - 5 * FinePerCycle;
    offer(4, 0);
    foreach (gaps[i]) offer(gaps[i], extras[i]);
    repeat (8) @(negedge clk);
    recording = 1'b0;

    // Expected entries
    check(offered.size() == gaps.size() + 1, $sformatf(
          "%s: %0d events offered", name, offered.size()));
    foreach (offered[i]) begin
      longint delta = i == 0 ? DeltaLimit : offered_fine[i] - offered_fine[i-1];
      bit     across = i > 0 && offered[i].stamp.sec != offered[i-1].stamp.sec;
      if (delta >= DeltaLimit) begin
        expected.push_back(mark_entry(offered[i].stamp));
        delta = 0;
        if (across) marked_crossings++;
      end else if (across) begin
        fitting_crossings++;
        if (offered[i].stamp.sec == 0) wrap_crossed = 1'b1;
      end
      expected.push_back(event_entry(delta, offered[i].payload));
    end

    // Compare
    check(recorded.size() == expected.size(), $sformatf(
          "%s: %0d entries written where %0d were due", name, recorded.size(), expected.size()));
    foreach (expected[i]) begin
      if (i < recorded.size()) begin
        check(recorded[i] == expected[i], $sformatf(
              "%s: entry %0d is %s where %s was due", name, i, describe(recorded[i]),
              describe(expected[i])));
      end
    end

    settle();
  endtask

  task automatic second_delta();
    rollover("every cycle", 200, 1'b0, {3, 1, 1, 1, 1, 1}, {0, 0, 0, 0, 0, 0});
    rollover("sub-ns borrow", 143, 1'b0, {3, 1, 3}, {0, 0, 0});
    rollover("widest delta", 1000, 1'b0, {3, 49, 3, 49, 3}, {0, 38, 0, 39, 0});
    rollover("shortest gap for a mark", 1000, 1'b0, {3, 49, 3, 49}, {0, 39, 0, 38});
    rollover("seconds wrap", 500, 1'b1, {3, 1, 10, 20, 49, 60}, {0, 0, 0, 0, 0, 0});

    check(fitting_crossings >= 4 && marked_crossings >= 1 && wrap_crossed, $sformatf(
          "rollover: %0d fitting and %0d marked deltas across a second, wrap %0d",
          fitting_crossings, marked_crossings, wrap_crossed));
    account("rollover");
    check(missing == 0, $sformatf("rollover: %0d events lost", missing));
  endtask

  initial begin
    string test_name;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    void'($value$plusargs("test=%s", test_name));
    if (test_name == "second_delta") begin
      second_delta();
    end else begin
      mixed_phases();
    end
    done = 1'b1;
  end

endmodule
