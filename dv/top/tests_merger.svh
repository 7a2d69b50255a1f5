// Audit log tests: clock-stop bound, envelope, ports leaving and joining

  // PORT_STATUS bits
  localparam int PortAcquiredBit = 0;
  localparam int PortLockedBit = 1;
  localparam int PortTimeoutBit = 2;
  localparam int PortIncludedBit = 3;

  // A marker every 256 MAC cycles is 235.9 core cycles apart
  localparam int MarkerCoreCycles = 236;

  // Clock-alive detector: the lock falls 8 cycles after the alive bit last
  // changed, and a stopped port is timed out no earlier than min(B, 12) - 2
  // and no later than min(B + 3, 56) cycles after its last clock edge, with
  // the bound B held between 16 and 255
  localparam int LockLossCycles = 11;
  localparam int BoundFloor = 16;
  localparam int BoundCeiling = 255;
  localparam int WindowEarliestCycles = 12;
  localparam int WindowLatestCycles = 56;

  // Slack on a cycle seen by polling PORT_STATUS: the synchronizer delay of
  // the marker on one side, and one APB read plus a host pointer write on the
  // other
  localparam int SyncSlackCycles = 8;
  localparam int PollSlackCycles = 24;

  // A closed port is drained for at most 256 core cycles before its exclusion
  // record, so its included bit falls within that many cycles of the timeout
  localparam int ExclusionDrainCycles = 256;

  // A stopped or reset writer still holds the events in its skid, which are
  // counted as lost, so the last events before the stop may be missing
  localparam real SkidWindowNs = 30.0;

  // Stamps taken once a port is acquired are within its acquisition limit
  localparam real AcquiredErrorNs = 100.0;

  typedef struct {
    longint lock_lost;
    longint acquisition_lost;
    longint timed_out;
    longint excluded;
    int     mixed_reads;
  } port_watch_t;

  // Lost events are allowed for a port while it is out, and for every port
  // while a stopped clock holds release back
  typedef struct {
    int      port;
    realtime from_t;
    realtime to_t;
  } loss_window_t;

  loss_window_t loss_windows[$];
  int           event_position[int];

  // Longest wait between records reaching the host while traffic runs
  bit           log_watch_on;
  real          log_pause_worst_ns;

  initial begin : log_watch
    int      last_records;
    realtime since;
    last_records = 0;
    since = 0;
    log_pause_worst_ns = 0;
    wait_ns(1.0);
    forever begin
      wait_ns(100.0);
      if (!log_watch_on || !host_on) begin
        since = $realtime;
        last_records = sb.records;
      end else if (sb.records != last_records) begin
        last_records = sb.records;
        since = $realtime;
      end else if ($realtime - since > log_pause_worst_ns) begin
        log_pause_worst_ns = $realtime - since;
      end
    end
  end

  function automatic void allow_loss(int port, realtime from_t, realtime to_t);
    loss_window_t window;
    window.port   = port;
    window.from_t = from_t;
    window.to_t   = to_t;
    loss_windows.push_back(window);
  endfunction

  function automatic bit loss_allowed(int port, realtime t);
    foreach (loss_windows[i]) begin
      if ((loss_windows[i].port < 0 || loss_windows[i].port == port) &&
          t >= loss_windows[i].from_t && t <= loss_windows[i].to_t)
        return 1;
    end
    return 0;
  endfunction

  function automatic bit in_hold(realtime t);
    foreach (loss_windows[i]) begin
      if (loss_windows[i].port < 0 && t >= loss_windows[i].from_t && t <= loss_windows[i].to_t)
        return 1;
    end
    return 0;
  endfunction

  function automatic int unexplained_losses(output int first);
    int count = 0;
    first = -1;
    foreach (sb.events[i]) begin
      if (sb.events[i].matched || sb.events[i].uncertain) continue;
      if (loss_allowed(sb.events[i].port, sb.events[i].t)) continue;
      if (first < 0) first = i;
      count++;
    end
    return count;
  endfunction

  // Events of running ports lost while a stopped clock held release back
  function automatic int held_losses(int stopped_port);
    int count = 0;
    foreach (sb.events[i]) begin
      if (sb.events[i].matched || sb.events[i].uncertain || sb.events[i].port == stopped_port)
        continue;
      if (in_hold(sb.events[i].t)) count++;
    end
    return count;
  endfunction

  task automatic check_running_ports(string tag);
    int count;
    int first;
    count = unexplained_losses(first);
    figure($sformatf("%s.running_port_losses", tag), $sformatf("%0d", count));
    check(count == 0, $sformatf(
          "%s: %0d events lost outside any exclusion, the first on port %0d at %.1f ns",
          tag,
          count,
          first >= 0 ? sb.events[first].port : -1,
          first >= 0 ? sb.events[first].t : 0.0
          ));
  endtask

  function automatic void index_log();
    event_position.delete();
    foreach (sb.logged[j]) begin
      tb_record_t rec;
      longint     k;
      rec = sb.logged[j].rec;
      if (!(rec.kind inside {KindTxSof, KindCommit, KindAbort})) continue;
      k = sb.key(rec.port, rec.kind, rec.payload);
      if (sb.index_of.exists(k)) event_position[sb.index_of[k]] = j;
    end
  endfunction

  function automatic int find_record(elt_kind_e kind, int port, int stream, int from);
    for (int j = from; j < sb.logged.size(); j++) begin
      if (sb.logged[j].rec.kind == kind && sb.logged[j].rec.port == port &&
          sb.logged[j].rec.payload[0] == stream)
        return j;
    end
    return -1;
  endfunction

  function automatic int count_records(elt_kind_e kind, int port, int stream, int from, int to);
    int count = 0;
    for (int j = from; j < to && j < sb.logged.size(); j++) begin
      if (sb.logged[j].rec.kind == kind && sb.logged[j].rec.port == port &&
          sb.logged[j].rec.payload[0] == stream)
        count++;
    end
    return count;
  endfunction

  function automatic int stream_count();
    return has_rx ? 2 : 1;
  endfunction

  // Poll PORT_STATUS and note the first cycle, counted from start_cycle, at
  // which each bit changed. Acquisition and the timeout change in one cycle,
  // so a read that shows neither is counted.
  task automatic watch_port(int port, longint start_cycle, int limit_cycles,
                            output port_watch_t seen);
    bit [31:0] value;
    longint    sampled;
    seen.lock_lost = -1;
    seen.acquisition_lost = -1;
    seen.timed_out = -1;
    seen.excluded = -1;
    seen.mixed_reads = 0;
    while (core_cycle - start_cycle < limit_cycles) begin
      sampled = core_cycle - start_cycle;
      read_reg(port_reg(port, PortStatus), value);
      if (!value[PortLockedBit] && seen.lock_lost < 0) seen.lock_lost = sampled;
      if (!value[PortAcquiredBit] && seen.acquisition_lost < 0) seen.acquisition_lost = sampled;
      if (value[PortTimeoutBit] && seen.timed_out < 0) seen.timed_out = sampled;
      if (!value[PortIncludedBit] && seen.excluded < 0) seen.excluded = sampled;
      if (value[PortAcquiredBit] == value[PortTimeoutBit]) seen.mixed_reads++;
    end
  endtask

  // Every event a port took before it stopped or was reset, from the given
  // time on, is logged before the port's exclusion record
  task automatic check_drained_first(string tag, int port, realtime from_t, realtime stop_t,
                                     int log_mark, int reason);
    int excl;
    int late;
    int lost;
    index_log();
    for (int stream = 0; stream < stream_count(); stream++) begin
      excl = find_record(KindExcl, port, stream, log_mark);
      check(excl >= 0 || stream > 0, $sformatf("%s: no exclusion record for port %0d", tag, port));
      check(excl < 0 || stream == 0, $sformatf(
            "%s: exclusion record of port %0d names its RX stream", tag, port));
      if (excl >= 0) begin
        check(sb.logged[excl].rec.payload[3:1] == reason, $sformatf(
              "%s: port %0d stream %0d excluded with reason %0d, expected %0d",
              tag,
              port,
              stream,
              sb.logged[excl].rec.payload[3:1],
              reason
              ));
      end
    end
    excl = find_record(KindExcl, port, 0, log_mark);
    if (excl < 0) return;
    late = 0;
    lost = 0;
    foreach (sb.events[i]) begin
      if (sb.events[i].port != port || sb.events[i].t < from_t || sb.events[i].t >= stop_t)
        continue;
      if (!event_position.exists(i)) begin
        if (sb.events[i].t < stop_t - SkidWindowNs && !sb.events[i].uncertain &&
            !in_hold(sb.events[i].t))
          lost++;
      end else if (event_position[i] > excl) begin
        late++;
      end
    end
    check(late == 0, $sformatf(
          "%s: %0d records of port %0d taken before it went out follow its exclusion record",
          tag,
          late,
          port
          ));
    check(lost == 0, $sformatf(
          "%s: %0d events of port %0d queued before it went out were not delivered",
          tag,
          lost,
          port
          ));
  endtask

  // One exclusion and one inclusion record for the port after log_mark, none
  // naming its RX stream, the inclusion at the last released record, and every
  // event taken once the port was acquired again and stamped above that point
  // logged, up to the port's next outage
  task automatic check_rejoined(string tag, int port, int log_mark, realtime acquired_t,
                                input int log_end = -1, input realtime until_t = 1.0e12);
    int incl;
    if (log_end < 0) log_end = sb.logged.size();
    for (int stream = 0; stream < stream_count(); stream++) begin
      int excl_count;
      int incl_count;
      excl_count = count_records(KindExcl, port, stream, log_mark, log_end);
      incl_count = count_records(KindIncl, port, stream, log_mark, log_end);
      figure($sformatf("%s.port%0d_stream%0d_exclusions", tag, port, stream), $sformatf(
             "%0d", excl_count));
      figure($sformatf("%s.port%0d_stream%0d_inclusions", tag, port, stream), $sformatf(
             "%0d", incl_count));
      check(stream == 0 ? (excl_count == 1 && incl_count == 1) : (excl_count == 0 && incl_count == 0),
            $sformatf(
            "%s: port %0d stream %0d has %0d exclusion and %0d inclusion records",
            tag,
            port,
            stream,
            excl_count,
            incl_count
            ));
      incl = find_record(KindIncl, port, stream, log_mark);
      if (incl >= 0) begin
        tb_logged_t entry;
        entry = sb.logged[incl];
        check(entry.have_prev && entry.abs_epoch == entry.prev_epoch &&
              tb_diff_ns(entry.rec.time_value, entry.prev_time) == 0.0, $sformatf(
              "%s: inclusion of port %0d stream %0d at %s, last released record at %s",
              tag,
              port,
              stream,
              tb_str(
                  entry.rec.time_value
              ),
              tb_str(
                  entry.prev_time
              )
              ));
      end
    end
    incl = find_record(KindIncl, port, 0, log_mark);
    if (incl < 0) return;
    begin
      int above_lost;
      int first;
      above_lost = 0;
      first = -1;
      foreach (sb.events[i]) begin
        if (sb.events[i].port != port || sb.events[i].t < acquired_t || sb.events[i].matched)
          continue;
        if (sb.events[i].t >= until_t - SkidWindowNs || in_hold(sb.events[i].t)) continue;
        if (sb.events[i].epoch != sb.logged[incl].abs_epoch) continue;
        if (tb_diff_ns(sb.events[i].true_time, sb.logged[incl].rec.time_value) > AcquiredErrorNs)
        begin
          if (first < 0) first = i;
          above_lost++;
        end
      end
      if (first >= 0)
        $display("%s: port %0d included at %s, first missing event above it taken at %.1f ns, line time %s",
                 tag, port, tb_str(sb.logged[incl].rec.time_value), sb.events[first].t,
                 tb_str(sb.events[first].true_time));
      check(above_lost == 0, $sformatf(
            "%s: %0d events of port %0d above its inclusion point are missing",
            tag,
            above_lost,
            port
            ));
    end
  endtask

  // Polls PORT_STATUS until the port is acquired and returns the time
  task automatic wait_acquired(int port, output realtime acquired_t, input real timeout_us = 300.0);
    bit [31:0] value;
    realtime   limit;
    limit = $realtime + timeout_us * 1000.0;
    do begin
      wait_ns(100.0);
      read_reg(port_reg(port, PortStatus), value);
    end while (!value[PortAcquiredBit] && $realtime < limit);
    check(value[PortAcquiredBit], $sformatf("port %0d not acquired after %.0f us", port, timeout_us));
    acquired_t = $realtime;
    $display("port %0d acquired by %.1f ns", port, acquired_t);
  endtask

  // Equal keys on different ports leave in an order the specification
  // leaves free, so they are only counted
  task automatic count_equal_keys(string tag);
    int equal;
    int lower_first;
    equal = 0;
    lower_first = 0;
    foreach (sb.logged[j]) begin
      tb_logged_t entry;
      entry = sb.logged[j];
      if (j == 0 || !entry.have_prev) continue;
      if (!(entry.rec.kind inside {KindTxSof, KindCommit, KindAbort})) continue;
      if (!(sb.logged[j-1].rec.kind inside {KindTxSof, KindCommit, KindAbort})) continue;
      if (entry.abs_epoch != entry.prev_epoch ||
          tb_diff_ns(entry.rec.time_value, entry.prev_time) != 0.0)
        continue;
      if (entry.rec.port == sb.logged[j-1].rec.port) continue;
      equal++;
      if (entry.rec.port > sb.logged[j-1].rec.port) lower_first++;
    end
    figure($sformatf("%s.equal_keys_across_ports", tag), $sformatf("%0d", equal));
    figure($sformatf("%s.equal_keys_lower_port_first", tag), $sformatf("%0d", lower_first));
    check(equal > 0, $sformatf("%s: no equal keys on different ports were logged", tag));
  endtask

  task automatic check_log_pause(string tag, real limit_ns);
    figure($sformatf("%s.longest_log_pause_ns", tag), $sformatf("%.0f", log_pause_worst_ns));
    check(log_pause_worst_ns <= limit_ns, $sformatf(
          "%s: no record reached the host for %.0f ns under traffic", tag, log_pause_worst_ns));
  endtask

  task automatic check_none_excluded(string tag, int except_port);
    for (int p = 0; p < NumPorts; p++) begin
      if (p != except_port)
        check(sb.excl_records[p] == 0, $sformatf("%s: port %0d excluded", tag, p));
    end
  endtask

  // Stop every port clock, then start them together, so that their edges
  // and the frames they carry line up
  task automatic align_port_clocks();
    for (int p = 0; p < NumPorts; p++) run_port_clock(p, 0);
    wait_ns(6.0);
    for (int p = 0; p < NumPorts; p++) run_port_clock(p, 1);
  endtask

  // Four ports of minimum-size frames at line rate, every frame speculative
  // and decided, 2 us host latency and 30% stalls
  task automatic full_load();
    beats_min = 8;
    beats_max = 8;
    speculative_pct = 100;
    two_step_pct = 0;
    sof_decision_pct = 25;
    decision_delay_max = 60;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 0;
      ifg_mode[p] = 1;
      gap_min[p] = 0;
      gap_max[p] = 0;
    end
    u_mem.set_stall(30);
    u_mem.set_latency(720);
  endtask

  task automatic stop_clock_at_edge(int port, output longint stop_cycle, output realtime stop_t);
    @(posedge port_clk[port]);
    run_port_clock(port, 0);
    stop_cycle = core_cycle;
    stop_t = $realtime;
  endtask

  // ---------------------------------------------------------------------------

  // Seen cycle of a clock stop's effect against its earliest and latest cycle
  task automatic check_stop_window(string tag, string what, longint seen_cycle, int earliest,
                                   int latest);
    check(seen_cycle >= 0, $sformatf("%s: %s never seen", tag, what));
    if (seen_cycle < 0) return;
    check(seen_cycle >= earliest - SyncSlackCycles, $sformatf(
          "%s: %s %0d cycles after the clock stopped, earlier than %0d", tag, what, seen_cycle,
          earliest));
    check(seen_cycle <= latest + PollSlackCycles, $sformatf(
          "%s: %s %0d cycles after the clock stopped, later than %0d", tag, what, seen_cycle,
          latest));
  endtask

  // Port 1 stops under light traffic against a programmed bound. The written
  // bounds of these tests lie over the ceiling, so the window count decides,
  // and the other ports' events wait only until it does.
  task automatic test_timeout_bound();
    int          bound;
    int          in_force;
    int          earliest;
    int          latest;
    string       tag;
    port_watch_t seen;
    longint      stop_cycle;
    realtime     stop_t;
    realtime     back_t;
    realtime     acquired_t;
    realtime     start_t;
    int          log_mark;
    if (!$value$plusargs("bound=%d", bound)) bound = 300;
    tag = $sformatf("timeout_%0d", bound);
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = 320;
      gap_max[p] = 340;
    end
    bring_up();
    write_reg(RegTimeoutBound, bound);
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(4000.0);

    log_mark = sb.logged.size();
    stop_clock_at_edge(1, stop_cycle, stop_t);
    watch_port(1, stop_cycle, bound + 600, seen);
    figure($sformatf("%s.lock_lost_cycles", tag), $sformatf("%0d", seen.lock_lost));
    figure($sformatf("%s.acquisition_lost_cycles", tag), $sformatf("%0d", seen.acquisition_lost));
    figure($sformatf("%s.timed_out_cycles", tag), $sformatf("%0d", seen.timed_out));
    figure($sformatf("%s.excluded_cycles", tag), $sformatf("%0d", seen.excluded));
    in_force = (bound < BoundFloor) ? BoundFloor : (bound > BoundCeiling) ? BoundCeiling : bound;
    earliest = ((in_force < WindowEarliestCycles) ? in_force : WindowEarliestCycles) - 2;
    latest = (in_force + 3 < WindowLatestCycles) ? in_force + 3 : WindowLatestCycles;
    check_stop_window(tag, "lock lost", seen.lock_lost, 0, LockLossCycles);
    check_stop_window(tag, "acquisition lost", seen.acquisition_lost, earliest, latest);
    check_stop_window(tag, "timeout", seen.timed_out, earliest, latest);
    check(seen.mixed_reads == 0, $sformatf(
          "%s: %0d reads showed acquisition and timeout out of step", tag, seen.mixed_reads));
    check(seen.excluded >= seen.timed_out - SyncSlackCycles &&
          seen.excluded <= seen.timed_out + ExclusionDrainCycles, $sformatf(
          "%s: port excluded %0d cycles after the stop, timeout at %0d",
          tag,
          seen.excluded,
          seen.timed_out
          ));
    allow_loss(1, stop_t - SkidWindowNs, 1.0e12);

    wait_ns(1000.0);
    run_port_clock(1, 1);
    back_t = $realtime;
    wait_acquired(1, acquired_t);
    figure($sformatf("%s.reacquired_us", tag), $sformatf("%.1f", (acquired_t - back_t) / 1000.0));
    wait_locked(4'b0010, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    wait_ns(3000.0);
    drain();

    check_drained_first(tag, 1, start_t, stop_t, log_mark, ReasonTimeout);
    check_rejoined(tag, 1, log_mark, acquired_t);
    check_none_excluded(tag, 1);
    check_running_ports(tag);
    closing_checks(0, tag);
    report_figures(tag);
  endtask

  // Just inside the lossless envelope: egress plus ingress is 160 ns
  task automatic test_envelope_edge();
    full_load();
    bring_up(120.0, 40.0, 16);
    traffic('1, 1);
    wait_ns(20_000.0);
    drain();
    check_none_excluded("envelope_edge", -1);
    closing_checks(1, "envelope_edge");
    report_figures("envelope_edge");
  endtask

  // Past the envelope: the largest latencies and frames shorter than the
  // minimum, so a TX event waits for more entries than its FIFO and skid hold
  // (2 x 296 ns / 21.8 ns is 27 against 19)
  task automatic test_past_edge();
    int missing;
    full_load();
    beats_min = 6;
    beats_max = 6;
    bring_up(127.996, 127.996, 16);
    traffic('1, 1);
    wait_ns(15_000.0);
    drain();
    missing = sb.unmatched();
    figure("past_edge.model_lost", $sformatf("%0d", missing));
    figure("past_edge.gap_records", $sformatf("%0d", sb.gap_records));
    check(sb.gap_records > 0, "past_edge: no gap record past the lossless envelope");
    check(missing == sb.gap_total, $sformatf(
          "past_edge: gap records count %0d, the model lost %0d", sb.gap_total, missing));
    check(sb.order_violations == 0, "past_edge: log order broken");
    check_none_excluded("past_edge", -1);
    closing_checks(0, "past_edge");
    report_figures("past_edge");
  endtask

  // Full load with phase-aligned ports and equal latencies, while port 2 is
  // reset, port 1 stops its clock and port 3 is disabled and enabled
  task automatic test_join_leave();
    longint      stop_cycle;
    realtime     stop_t;
    realtime     disable_t;
    realtime     reset_t;
    realtime     start_t;
    int          mark_disable;
    int          mark_reset;
    int          mark_stop;
    int          bound;
    port_watch_t seen;
    realtime     acquired_t[NumPorts];
    bound = 300;
    align_port_clocks();
    full_load();
    bring_up(100.0, 60.0, 16);
    write_reg(RegTimeoutBound, bound);
    log_watch_on = 1;
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(4000.0);

    // Port 2 reset alone
    mark_reset = sb.logged.size();
    port_rst_n[2] = 1'b0;
    reset_t = $realtime;
    $display("join_leave: port 2 reset at %.1f ns", reset_t);
    wait_ns(60.0);
    port_rst_n[2] = 1'b1;
    port_locked[2] = 0;
    wait_acquired(2, acquired_t[2]);
    wait_locked(4'b0100, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    allow_loss(2, reset_t - SkidWindowNs, $realtime + 500.0);
    wait_ns(3000.0);

    // Port 1 clock stopped; every port waits for the bound
    mark_stop = sb.logged.size();
    stop_clock_at_edge(1, stop_cycle, stop_t);
    $display("join_leave: port 1 clock stopped at %.1f ns", stop_t);
    watch_port(1, stop_cycle, bound + 400, seen);
    allow_loss(-1, stop_t, $realtime + 500.0);
    wait_ns(2000.0);
    run_port_clock(1, 1);
    wait_acquired(1, acquired_t[1]);
    wait_locked(4'b0010, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    allow_loss(1, stop_t - SkidWindowNs, $realtime + 500.0);
    wait_ns(3000.0);

    // Port 3 disabled, then enabled
    mark_disable = sb.logged.size();
    write_reg(port_reg(3, PortCtrl), 0);
    disable_t = $realtime;
    $display("join_leave: traffic from %.1f ns, port 3 disabled at %.1f ns", start_t, disable_t);
    wait_ns(4000.0);
    write_reg(port_reg(3, PortCtrl), 1);
    wait_acquired(3, acquired_t[3]);
    wait_included(has_rx ? 8'hFF : 8'h55);
    begin
      bit [31:0] value;
      read_reg(port_reg(3, PortStatus), value);
      figure("join_leave.port3_status_after_enable", $sformatf("%02h", value[7:0]));
    end
    allow_loss(3, disable_t, $realtime + 500.0);
    wait_ns(3000.0);
    log_watch_on = 0;
    drain();

    check_drained_first("join_leave", 3, start_t, disable_t, mark_disable, ReasonAcquired);
    check_rejoined("join_leave", 3, mark_disable, acquired_t[3]);
    check_drained_first("join_leave", 2, start_t, reset_t, mark_reset, ReasonPortReset);
    check_rejoined("join_leave", 2, mark_reset, acquired_t[2]);
    check_drained_first("join_leave", 1, start_t, stop_t, mark_stop, ReasonTimeout);
    check_rejoined("join_leave", 1, mark_stop, acquired_t[1]);
    count_equal_keys("join_leave");
    figure("join_leave.held_losses", $sformatf("%0d", held_losses(1)));
    check_running_ports("join_leave");
    check_log_pause("join_leave", 4000.0);
    closing_checks(0, "join_leave");
    report_figures("join_leave");
  endtask

  // Steps at several points of port 2's reacquisition after a port reset,
  // under full load
  task automatic test_step_reacq();
    real     offsets_ns[4] = '{300.0, 1200.0, 2500.0, 4000.0};
    realtime out_t;
    bit      negative;
    full_load();
    bring_up(100.0, 60.0, 16);
    log_watch_on = 1;
    traffic('1, 1);
    wait_ns(4000.0);
    foreach (offsets_ns[k]) begin
      port_rst_n[2] = 1'b0;
      out_t = $realtime;
      wait_ns(60.0);
      port_rst_n[2] = 1'b1;
      port_locked[2] = 0;
      wait_ns(offsets_ns[k]);
      negative = k[0];
      if (negative) step_request(-64'sd1, 32'd999_999_600);
      else step_request(0, 32'd500);
      wait_step_done();
      wait_locked(4'b0100, 300.0);
      wait_included(has_rx ? 8'hFF : 8'h55, 30.0);
      allow_loss(2, out_t - SkidWindowNs, $realtime + 500.0);
      wait_ns(2000.0);
    end
    log_watch_on = 0;
    drain();
    figure("step_reacq.steps_applied", $sformatf("%0d", phc.steps_applied));
    begin
      int excl_count;
      int incl_count;
      excl_count = count_records(KindExcl, 2, 0, 0, sb.logged.size());
      incl_count = count_records(KindIncl, 2, 0, 0, sb.logged.size());
      check(excl_count == $size(offsets_ns) && incl_count == $size(offsets_ns) + 1, $sformatf(
            "step_reacq: port 2 has %0d exclusion and %0d inclusion records after bring-up and %0d resets",
            excl_count,
            incl_count,
            $size(
                offsets_ns
            )
            ));
    end
    check_none_excluded("step_reacq", 2);
    check_running_ports("step_reacq");
    check_log_pause("step_reacq", 3000.0);
    closing_checks(0, "step_reacq");
    report_figures("step_reacq");
  endtask

  // Watch STREAM_INCL until both streams of a port are out, and note
  // whether they left in the same read
  task automatic watch_streams(string tag, int port, longint start_cycle, int limit_cycles);
    bit [31:0] value;
    bit [ 1:0] bits;
    int        split;
    split = 0;
    do begin
      read_reg(RegStreamIncl, value);
      bits = value[2*port+:2];
      if (has_rx && bits[0] != bits[1]) split++;
    end while (bits != 0 && core_cycle - start_cycle < limit_cycles);
    figure($sformatf("%s.streams_out_cycles", tag), $sformatf("%0d", core_cycle - start_cycle));
    check(bits == 0, $sformatf("%s: port %0d streams still included", tag, port));
    check(split == 0, $sformatf(
          "%s: the TX and RX streams of port %0d left apart (%0d reads)", tag, port, split));
  endtask

  // Port 0 stops its clock, and later is reset, with its TX FIFO full of
  // waiting entries and nothing on its RX stream
  task automatic test_stop_queued();
    longint  stop_cycle;
    realtime stop_t;
    realtime out_t;
    realtime start_t;
    int      mark_stop;
    int      mark_reset;
    int      bound;
    realtime acquired_t[2];
    realtime back_in_t;
    bound = 300;
    full_load();
    bring_up(100.0, 60.0, 16);
    write_reg(RegTimeoutBound, bound);
    log_watch_on = 1;
    traffic('1, 0);
    start_t = $realtime;
    wait_ns(4000.0);

    mark_stop = sb.logged.size();
    stop_clock_at_edge(0, stop_cycle, stop_t);
    watch_streams("stop_queued.clock_stop", 0, stop_cycle, bound + 600);
    allow_loss(-1, stop_t, $realtime + 500.0);
    wait_ns(2000.0);
    run_port_clock(0, 1);
    wait_acquired(0, acquired_t[0]);
    wait_locked(4'b0001, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    back_in_t = $realtime + 500.0;
    allow_loss(0, stop_t - SkidWindowNs, back_in_t);
    wait_ns(3000.0);

    mark_reset = sb.logged.size();
    port_rst_n[0] = 1'b0;
    out_t = $realtime;
    watch_streams("stop_queued.port_reset", 0, core_cycle, 600);
    port_rst_n[0] = 1'b1;
    port_locked[0] = 0;
    wait_acquired(0, acquired_t[1]);
    wait_locked(4'b0001, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    allow_loss(0, out_t - SkidWindowNs, $realtime + 500.0);
    wait_ns(3000.0);
    log_watch_on = 0;
    drain();

    check_drained_first("stop_queued", 0, start_t, stop_t, mark_stop, ReasonTimeout);
    check_rejoined("stop_queued", 0, mark_stop, acquired_t[0], find_record(KindExcl, 0, 0,
                                                                           mark_reset), out_t);
    check_drained_first("stop_queued", 0, back_in_t, out_t, mark_reset, ReasonPortReset);
    check_rejoined("stop_queued", 0, mark_reset, acquired_t[1]);
    figure("stop_queued.held_losses", $sformatf("%0d", held_losses(0)));
    check_running_ports("stop_queued");
    check_log_pause("stop_queued", 4000.0);
    closing_checks(0, "stop_queued");
    report_figures("stop_queued");
  endtask

  // After a core reset the last released record counts as epoch 0, time 0,
  // so the inclusion records that open the new log carry exactly that
  task automatic test_core_reset_incl();
    int openers;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    bring_up();
    traffic('1, 1);
    wait_ns(3000.0);
    host_on = 0;
    @(posedge clk);
    rst_n = 1'b0;
    cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    regs.reset_mirror();
    phc.reset();
    sb.clear();
    for (int p = 0; p < NumPorts; p++) begin
      port_locked[p] = 0;
      two_step_queue[p].delete();
    end
    host_setup(RingBase + 64'h10_0000, 16);
    time_write(64'd2000, 32'd100);
    wait_step_done();
    calibrate_time();
    configure_ports(60.0, 40.0);
    wait_locked('1);
    wait_included(has_rx ? 8'hFF : 8'h55);
    wait_ns(5000.0);
    drain();

    // A gap record for the events taken before the ports were included may
    // come first, and it carries the last released record too
    openers = 0;
    foreach (sb.logged[j]) begin
      tb_record_t rec;
      rec = sb.logged[j].rec;
      if (!(rec.kind inside {KindIncl, KindGap})) break;
      if (rec.kind == KindIncl) openers++;
      if (openers == 1 && rec.kind == KindIncl)
        figure("core_reset_incl.first_inclusion", $sformatf(
               "epoch %0d %s", rec.epoch4, tb_str(rec.time_value)));
      check(rec.long_rec && rec.epoch4 == 0 && rec.time_value.sec == 0 && rec.time_value.nf == 0,
            $sformatf(
            "core_reset_incl: kind %0d record of port %0d before any event record carries epoch %0d time %s, expected epoch 0 time 0",
            rec.kind,
            rec.port,
            rec.epoch4,
            tb_str(
                rec.time_value
            )
            ));
    end
    check(openers > 0, "core_reset_incl: no inclusion record before the first event record");
    figure("core_reset_incl.opening_inclusions", $sformatf("%0d", openers));
    closing_checks(0, "core_reset_incl");
    report_figures("core_reset_incl");
  endtask

  // Negative and positive steps with records in flight on four ports at full
  // load, inside the lossless envelope
  task automatic test_neg_step_full();
    full_load();
    bring_up(100.0, 60.0, 16);
    traffic('1, 1);
    wait_ns(5000.0);
    step_request(-64'sd1, 32'd999_999_300);
    wait_step_done();
    check_time_read();
    wait_ns(4000.0);
    step_request(0, 32'd1200);
    wait_step_done();
    wait_ns(4000.0);
    step_request(-64'sd1, 32'd999_997_000);
    wait_step_done();
    check_time_read();
    wait_ns(5000.0);
    drain();
    check_none_excluded("neg_step_full", -1);
    closing_checks(1, "neg_step_full");
    report_figures("neg_step_full");
    figure("neg_step_full.steps_applied", $sformatf("%0d", phc.steps_applied));
  endtask

  function automatic bit merger_test(string name);
    return name inside {"timeout_bound", "envelope_edge", "past_edge", "join_leave", "step_reacq",
                        "stop_queued", "core_reset_incl", "neg_step_full"};
  endfunction

  initial begin
    wait (test_started);
    if (test_name == "timeout_bound") begin
      test_timeout_bound();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "envelope_edge") begin
      test_envelope_edge();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "past_edge") begin
      test_past_edge();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "join_leave") begin
      test_join_leave();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "step_reacq") begin
      test_step_reacq();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "stop_queued") begin
      test_stop_queued();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "core_reset_incl") begin
      test_core_reset_incl();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "neg_step_full") begin
      test_neg_step_full();
      test_finished = 1;
    end
  end
