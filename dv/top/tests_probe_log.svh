  // Audit log path: deep FIFOs, writer restarts, enable drops, ties and moderation

  function automatic bit probe_log_test(string name);
    return name inside {"probe_stop_deep", "probe_flood_reset", "probe_restart",
                        "probe_enable_burst", "probe_ties_epoch", "probe_moderation"};
  endfunction

  // The largest latency field, 0x7FFF in 2^-8 ns
  localparam real MaxLatencyNs = 32767.0 / 256.0;

  // ---------------------------------------------------------------------------
  // Shared checks
  // ---------------------------------------------------------------------------

  // Missing events against the gap records and LOST_COUNT. With exact set,
  // the model may be unsure of no missing event.
  task automatic probe_count_check(string tag, bit exact);
    int        missing;
    int        uncertain;
    bit [31:0] lost_count;
    missing   = sb.unmatched();
    uncertain = sb.unmatched_uncertain();
    read_reg(RegLostCount, lost_count);
    figure($sformatf("%s.missing", tag), $sformatf("%0d", missing));
    figure($sformatf("%s.counted", tag), $sformatf("%0d", sb.gap_total));
    figure($sformatf("%s.lost_count_register", tag), $sformatf("%0d", lost_count));
    if (exact && missing != sb.gap_total) sb.report_unmatched(20);
    if (exact) begin
      check(uncertain == 0, $sformatf(
            "%s: %0d missing events the model is unsure of", tag, uncertain));
      check(missing == sb.gap_total, $sformatf(
            "%s: %0d events missing from the log, gap records count %0d",
            tag,
            missing,
            sb.gap_total
            ));
    end
    check(lost_count == sb.gap_total, $sformatf(
          "%s: LOST_COUNT %0d, gap records count %0d", tag, lost_count, sb.gap_total));
    check(sb.duplicates == 0 && sb.unknown_records == 0, $sformatf(
          "%s: %0d duplicate and %0d unknown records", tag, sb.duplicates, sb.unknown_records));
    check(sb.order_violations == 0, $sformatf(
          "%s: %0d records out of order", tag, sb.order_violations));
  endtask

  // Events of a port missing from the log in a window, certain and not
  function automatic void probe_missing_in(int p, realtime from_t, realtime to_t,
                                           output int certain, output int either_way);
    certain = 0;
    either_way = 0;
    foreach (sb.events[i]) begin
      if (sb.events[i].port != p || sb.events[i].matched || sb.events[i].t < from_t ||
          sb.events[i].t >= to_t)
        continue;
      if (sb.events[i].uncertain) either_way++;
      else certain++;
    end
    foreach (ptp.rx_frames[i]) begin
      if (ptp.rx_frames[i].port != p || !ptp.rx_frames[i].event_expected ||
          ptp.rx_frames[i].matched || ptp.rx_frames[i].t < from_t || ptp.rx_frames[i].t >= to_t)
        continue;
      if (ptp.rx_frames[i].event_uncertain) either_way++;
      else certain++;
    end
  endfunction

  // A port reset ends the RX frame in flight, which keeps its event only if
  // its sequenceId beat was taken before the reset fell
  function automatic void probe_settle_cut_rx(int p, int in_flight[$], int beats_taken);
    foreach (in_flight[k]) begin
      int index;
      int sequence_beat;
      index = in_flight[k];
      sequence_beat = ptp.rx_frames[index].info.udp ? 9 : 5;
      ptp.rx_frames[index].event_expected = ptp.rx_frames[index].event_expected &&
          beats_taken > sequence_beat;
      ptp.rx_frames[index].uncertain = 0;
      ptp.rx_frames[index].event_uncertain = 0;
    end
  endfunction

  task automatic probe_port_reset(int p, real hold_ns);
    int in_flight[$];
    int beats_taken;
    in_flight   = ptp.rx_in_flight[p];
    beats_taken = rx_beat_count(p) - 1;
    port_rst_n[p] = 1'b0;
    port_locked[p] = 0;
    #0.01;
    probe_settle_cut_rx(p, in_flight, beats_taken);
    wait_ns(hold_ns);
    port_rst_n[p] = 1'b1;
  endtask

  // Waits until the inclusion records of a port reach the host
  task automatic probe_wait_incl_record(int p, int count, real timeout_us = 20.0);
    realtime limit;
    limit = $realtime + timeout_us * 1000.0;
    while (sb.incl_records[p] < count && $realtime < limit) wait_ns(200.0);
    check(sb.incl_records[p] >= count, $sformatf(
          "port %0d: %0d inclusion records reached the host, expected %0d",
          p,
          sb.incl_records[p],
          count
          ));
  endtask

  // Returns just after the port edge that took a SOF
  task automatic probe_after_sof(int p);
    int      sofs;
    realtime limit;
    limit = $realtime + 3000.0;
    sofs = sof_count(p);
    while (sof_count(p) == sofs && $realtime < limit) begin
      @(posedge port_clk[p]);
      #0.01;
    end
    wait_ns(real'($urandom_range(240, 10)) / 100.0);
  endtask

  // ---------------------------------------------------------------------------
  // Clock stops at the largest latencies
  // ---------------------------------------------------------------------------

  // Egress and ingress at 127.996 ns each, the audit load with RX events in
  // one frame in four, and the reset bound of 24. A stop then costs the
  // running ports nothing, since 256 ns + (24 + 3 + 4) x 2.78 ns is under
  // 360 ns, and so does a clock that pauses (256 ns + (24 + 10) x 2.78 ns),
  // while their TX FIFOs fill close to their 32 entries. Ports 1, 3 and 0
  // stop in turn and come back, then port 2 runs in bursts of 8 cycles
  // with 25 ns pauses for 5 us.
  task automatic test_probe_stop_deep();
    string     tag;
    int        ports      [3] = '{1, 3, 0};
    bit [31:0] bound;
    longint    stop_cycle;
    longint    out_cycles;
    realtime   start_t;
    realtime   stop_t     [3];
    realtime   acquired_t [3];
    int        mark       [3];
    int        burst_mark;
    int        burst_included;
    realtime   burst_t;
    realtime   burst_acquired_t;
    tag = "probe_stop_deep";
    audit_load(0);
    set_rx_ptp(4, 0, 1);
    bring_up(MaxLatencyNs, MaxLatencyNs, 16);
    read_reg(RegTimeoutBound, bound);
    check(bound == 24, $sformatf("%s: TIMEOUT_BOUND %0d after reset", tag, bound));
    log_watch_on = 1;
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(6000.0);

    foreach (ports[k]) begin
      int p;
      int included;
      p = ports[k];
      mark[k] = sb.logged.size();
      included = sb.incl_records[p];
      stop_clock_at_edge(p, stop_cycle, stop_t[k]);
      port_locked[p] = 0;
      $display("%s: port %0d clock stopped at %.1f ns", tag, p, stop_t[k]);
      wait_streams_out(p, stop_cycle, 4000, out_cycles);
      check_out_in_time($sformatf("%s.stop%0d", tag, k), p, out_cycles, read_bound_limit(bound));
      wait_ns(1500.0);
      run_port_clock(p, 1);
      wait_acquired(p, acquired_t[k]);
      wait_included(has_rx ? 8'hFF : 8'h55);
      probe_wait_incl_record(p, included + 1);
      allow_loss(p, stop_t[k] - SkidWindowNs, $realtime + 500.0);
      wait_ns(4000.0);
    end

    // Port 2 in bursts
    burst_mark = sb.logged.size();
    burst_included = sb.incl_records[2];
    @(posedge port_clk[2]);
    set_port_burst(2, 8, 25.0);
    burst_t = $realtime;
    port_locked[2] = 0;
    sb.blind_from[2] = burst_t;
    sb.blind_to[2] = burst_t + DetectNs;
    wait_ns(5000.0);
    set_port_burst(2, 0, 0.0);
    wait_acquired(2, burst_acquired_t);
    wait_included(has_rx ? 8'hFF : 8'h55);
    probe_wait_incl_record(2, burst_included + 1);
    allow_loss(2, burst_t - SkidWindowNs, $realtime + 500.0);
    wait_ns(3000.0);
    log_watch_on = 0;
    drain();

    foreach (ports[k]) begin
      check_drained_first(tag, ports[k], start_t, stop_t[k], mark[k], ReasonTimeout);
      check_rejoined(tag, ports[k], mark[k], acquired_t[k]);
    end
    check_rejoined(tag, 2, burst_mark, burst_acquired_t);
    check_running_ports(tag);
    check_log_pause(tag, 4000.0);
    probe_count_check(tag, 1);
    closing_checks(0, tag);
    report_figures(tag);
    report_rx(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Every stream at its depth, the log backed up, and a port reset
  // ---------------------------------------------------------------------------

  // First every port sends frames of two beats back to back, each decided,
  // so that each writer gets more events than one a cycle and drops the
  // held and second events of a cycle. Then every RX frame is an event
  // message on four ports of minimum-size frames, so every TX and RX FIFO
  // runs full, and the host stops reading its 64 KB ring twice for 30 us,
  // so the ring and then the log buffer fill as well. Port 2 is reset in
  // the flood, where its exclusion and inclusion records may find the log
  // buffer full and be dropped. Port 1 is reset after the RX share has gone
  // back to one frame in four and the log has caught up, where nothing may
  // be dropped. Losses at the writers, the FIFOs and the log buffer share
  // the gap records, which must count every missing event exactly.
  task automatic test_probe_flood_reset();
    string   tag;
    realtime start_t;
    realtime out_t;
    realtime acquired_t;
    realtime flood_t;
    int      mark;
    int      mark_flood;
    int      excl_count;
    int      incl_count;
    int      excl;
    int      included;
    tag = "probe_flood_reset";
    audit_load(0);
    set_rx_ptp(1, 0, 1);
    decision_delay_max = 12;
    beats_min = 2;
    beats_max = 2;
    for (int p = 0; p < NumPorts; p++) ifg_mode[p] = 0;
    bring_up(100.0, 60.0, 16);
    traffic('1, 1);
    wait_ns(8000.0);

    // Minimum-size frames
    traffic('0, 1);
    wait_ns(1000.0);
    decision_delay_max = 60;
    beats_min = 8;
    beats_max = 8;
    for (int p = 0; p < NumPorts; p++) ifg_mode[p] = 1;
    traffic('1, 1);
    wait_ns(5000.0);

    // Host stalled
    host_on = 0;
    wait_ns(30_000.0);
    host_on = 1;
    wait_ns(10_000.0);

    // Port 2 reset just after a SOF, FIFOs full
    probe_after_sof(2);
    mark_flood = sb.logged.size();
    out_t = $realtime;
    probe_port_reset(2, 60.0);
    $display("%s: port 2 reset at %.1f ns", tag, out_t);
    wait_acquired(2, acquired_t);
    wait_included(has_rx ? 8'hFF : 8'h55);
    wait_ns(3000.0);

    // Port 1 reset inside the envelope, once the log has caught up
    set_rx_ptp(4, 0, 1);
    wait_ns(40_000.0);
    start_t = $realtime;
    probe_after_sof(1);
    mark = sb.logged.size();
    included = sb.incl_records[1];
    out_t = $realtime;
    probe_port_reset(1, 60.0);
    $display("%s: port 1 reset at %.1f ns", tag, out_t);
    wait_acquired(1, acquired_t);
    wait_included(has_rx ? 8'hFF : 8'h55);
    probe_wait_incl_record(1, included + 1);
    wait_ns(3000.0);
    flood_t = $realtime;

    // Flood and host stalled again, then drained
    set_rx_ptp(1, 0, 1);
    host_on = 0;
    wait_ns(30_000.0);
    host_on = 1;
    wait_ns(3000.0);
    drain();

    excl_count = count_records(KindExcl, 2, 0, mark_flood, mark);
    incl_count = count_records(KindIncl, 2, 0, mark_flood, mark);
    figure($sformatf("%s.port2_exclusion_records", tag), $sformatf("%0d", excl_count));
    figure($sformatf("%s.port2_inclusion_records", tag), $sformatf("%0d", incl_count));
    check(excl_count <= 1 && incl_count <= 1, $sformatf(
          "%s: port 2 has %0d exclusion and %0d inclusion records after its reset",
          tag,
          excl_count,
          incl_count
          ));
    excl = find_record(KindExcl, 2, 0, mark_flood);
    if (excl >= 0 && excl < mark)
      check(sb.logged[excl].rec.payload[3:1] == ReasonPortReset, $sformatf(
            "%s: port 2 excluded with reason %0d after a port reset",
            tag,
            sb.logged[excl].rec.payload[3:1]
            ));
    check_drained_first(tag, 1, start_t, out_t, mark, ReasonPortReset);
    check_rejoined(tag, 1, mark, acquired_t, -1, flood_t);
    for (int p = 0; p < NumPorts; p++) begin
      int certain;
      int either_way;
      if (p == 1) continue;
      probe_missing_in(p, start_t, flood_t, certain, either_way);
      check(certain + either_way == 0, $sformatf(
            "%s: port %0d lost %0d events while port 1 was reset inside the envelope",
            tag,
            p,
            certain + either_way
            ));
    end
    check(sb.excl_records[0] == 0 && sb.excl_records[3] == 0, $sformatf(
          "%s: ports 0 and 3 excluded", tag));
    check(sb.gap_records > 1, $sformatf("%s: only %0d gap records", tag, sb.gap_records));
    probe_count_check(tag, 1);
    closing_checks(0, tag);
    report_figures(tag);
    report_rx(tag);
    figure($sformatf("%s.gap_records", tag), $sformatf("%0d", sb.gap_records));
  endtask

  // ---------------------------------------------------------------------------
  // Time logic restarted under traffic
  // ---------------------------------------------------------------------------

  // A port reset that falls and rises while the port's clock is stopped is
  // seen only by the port time core, which restarts the port's time logic
  // and its event writer once the clock runs again, with the streams open
  // and the order engine sending. Port 1 is reset after its timeout, port 2
  // before it and port 0 after a stop long enough for the marker timeout.
  task automatic test_probe_restart();
    string     tag;
    int        ports       [3] = '{1, 2, 0};
    real       before_ns   [3] = '{400.0, 5.0, 4000.0};
    real       hold_ns     [3] = '{100.0, 20.0, 300.0};
    real       after_ns    [3] = '{1000.0, 1500.0, 800.0};
    longint    stop_cycle;
    realtime   start_t;
    realtime   stop_t      [3];
    realtime   acquired_t  [3];
    int        mark        [3];
    int        reason      [3];
    tag = "probe_restart";
    full_load();
    abort_pct = 30;
    set_rx_ptp(4, 10, 1);
    bring_up(60.0, 40.0, 16);
    log_watch_on = 1;
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(5000.0);

    foreach (ports[k]) begin
      int p;
      int excl;
      int included;
      p = ports[k];
      mark[k] = sb.logged.size();
      included = sb.incl_records[p];
      stop_clock_at_edge(p, stop_cycle, stop_t[k]);
      port_locked[p] = 0;
      $display("%s: port %0d clock stopped at %.1f ns", tag, p, stop_t[k]);
      wait_ns(before_ns[k]);
      probe_port_reset(p, hold_ns[k]);
      wait_ns(after_ns[k]);
      run_port_clock(p, 1);
      sb.blind_from[p] = stop_t[k];
      sb.blind_to[p]   = $realtime + DetectNs;
      wait_acquired(p, acquired_t[k]);
      wait_included(has_rx ? 8'hFF : 8'h55);
      probe_wait_incl_record(p, included + 1);
      allow_loss(p, stop_t[k] - SkidWindowNs, $realtime + 500.0);

      // A reset seen before the timeout may give either reason
      excl = find_record(KindExcl, p, 0, mark[k]);
      reason[k] = excl >= 0 ? int'(sb.logged[excl].rec.payload[3:1]) : int'(ReasonTimeout);
      figure($sformatf("%s.port%0d_exclusion_reason", tag, p), $sformatf("%0d", reason[k]));
      check(reason[k] == ReasonTimeout || (k == 1 && reason[k] == ReasonPortReset), $sformatf(
            "%s: port %0d excluded with reason %0d", tag, p, reason[k]));
      wait_ns(3000.0);
    end
    log_watch_on = 0;
    drain();

    foreach (ports[k]) begin
      check_drained_first(tag, ports[k], start_t, stop_t[k], mark[k], reason[k]);
      check_rejoined(tag, ports[k], mark[k], acquired_t[k]);
    end
    check_running_ports(tag);
    check_log_pause(tag, 4000.0);
    probe_count_check(tag, 1);
    closing_checks(0, tag);
    report_figures(tag);
    report_rx(tag);
  endtask

  // ---------------------------------------------------------------------------
  // PORT_CTRL.enable dropped in the middle of a burst
  // ---------------------------------------------------------------------------

  localparam real PortPeriodNs = 1000.0 / 390.625;

  // Core time from the edge that starts a write to the edge that ends its
  // access phase, measured on a write that changes nothing
  real probe_apb_lag_ns;

  task automatic probe_measure_apb_lag();
    realtime started;
    @(posedge clk);
    started = $realtime;
    write_reg(port_reg(2, PortCtrl), 1);
    probe_apb_lag_ns = sb.enabled_at[2] - started;
    figure("probe_enable_burst.apb_write_lag_ns", $sformatf("%.2f", probe_apb_lag_ns));
  endtask

  // Disables port 2 so that the write takes effect up to offset_ns before
  // the edge that samples its next decision. Returns that edge's time.
  task automatic probe_disable_before_decision(real offset_ns, output realtime decision_t);
    realtime limit;
    longint  due_in;
    decision_t = 0;
    limit = $realtime + 5000.0;
    while (decision_t == 0 && $realtime < limit) begin
      @(posedge port_clk[2]);
      #0.01;
      if (g_port[2].u_engine.pending.size() == 1 && !g_port[2].u_engine.pending[0].at_sof) begin
        due_in = g_port[2].u_engine.pending[0].due - g_port[2].u_engine.cycle;
        if (due_in >= 8) decision_t = $realtime - 0.01 + real'(due_in + 1) * PortPeriodNs;
      end
    end
    if (decision_t > 0) begin
      wait_ns(decision_t - offset_ns - probe_apb_lag_ns - $realtime);
      @(posedge clk);
    end
    write_reg(port_reg(2, PortCtrl), 0);
  endtask

  // Port 2 runs light traffic, so its FIFOs are often empty, and is
  // disabled for 60 ns to 3 us, 24 times, each time so that the disable
  // takes effect 0 to 10 ns before the port takes a decision. A decision
  // taken up to 1 core and 3 port cycles after the write is stamped under
  // the old enable, and must reach the log ahead of the port's exclusion
  // record, the merger having closed the port before it. After each enable
  // the port comes back with one inclusion record, and no other port loses
  // anything.
  task automatic test_probe_enable_burst();
    string   tag;
    real     off_ns     [24] = '{60.0, 150.0, 400.0, 1200.0, 3000.0, 80.0,
                                 60.0, 250.0, 700.0, 2000.0, 100.0, 500.0,
                                 90.0, 300.0, 60.0, 1500.0, 120.0, 800.0,
                                 70.0, 200.0, 2500.0, 60.0, 350.0, 1000.0};
    realtime start_t;
    realtime disable_t  [24];
    realtime enable_t   [24];
    realtime acquired_t [24];
    realtime back_in_t  [24];
    realtime decision_t [24];
    realtime counted_t  [24];
    bit [31:0] lost_before[24];
    bit [31:0] lost_after [24];
    int      mark       [24];
    int      early_events;
    int      targeted;
    int      rx_near;
    int      rx_lost;
    tag = "probe_enable_burst";
    beats_min = 8;
    beats_max = 12;
    speculative_pct = 100;
    two_step_pct = 0;
    abort_pct = 30;
    sof_decision_pct = 25;
    decision_delay_max = 60;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = (p == 2) ? 60 : 0;
      gap_max[p] = (p == 2) ? 90 : 6;
    end
    set_rx_ptp(4, 10, 1);
    u_mem.set_stall(30);
    u_mem.set_latency(720);
    bring_up(60.0, 40.0, 16);
    log_watch_on = 1;
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(4000.0);
    probe_measure_apb_lag();
    targeted = 0;
    rx_near = 0;
    rx_lost = 0;

    foreach (off_ns[k]) begin
      int included;
      wait_ns(real'($urandom_range(2000, 500)));
      mark[k] = sb.logged.size();
      included = sb.incl_records[2];
      read_reg(RegLostCount, lost_before[k]);
      probe_disable_before_decision(PortPeriodNs + 0.35 * real'(k), decision_t[k]);
      disable_t[k] = sb.enabled_at[2];
      wait_ns(off_ns[k]);
      write_reg(port_reg(2, PortCtrl), 1);
      enable_t[k] = sb.enabled_at[2];
      port_locked[2] = 0;
      wait_acquired(2, acquired_t[k]);
      wait_included(has_rx ? 8'hFF : 8'h55);
      probe_wait_incl_record(2, included + 1);
      back_in_t[k] = $realtime + 500.0;
      allow_loss(2, enable_t[k], back_in_t[k]);
      wait_ns(1000.0);
      read_reg(RegLostCount, lost_after[k]);
      counted_t[k] = $realtime;
    end
    wait_ns(3000.0);
    log_watch_on = 0;
    drain();

    // Certain events up to 1 core and 3 port cycles after the disable were
    // stamped under the old enable
    early_events = 0;
    foreach (sb.events[i]) begin
      foreach (disable_t[k]) begin
        if (sb.events[i].port == 2 && !sb.events[i].uncertain && sb.events[i].t >= disable_t[k] &&
            sb.events[i].t < disable_t[k] + EnableEarliestNs)
          early_events++;
      end
    end
    index_log();
    foreach (decision_t[k]) begin
      if (decision_t[k] > 0) begin
        foreach (sb.events[i]) begin
          if (sb.events[i].port == 2 && sb.events[i].kind != KindTxSof &&
              sb.events[i].t > decision_t[k] - 0.1 && sb.events[i].t < decision_t[k] + 0.1) begin
            targeted++;
            $display("%s: round %0d, frame %08h decided %.2f ns after the disable at %.2f ns, %s",
                     tag, k, sb.events[i].frame_id, sb.events[i].t - disable_t[k], disable_t[k],
                     event_position.exists(i) ? "logged" : "not logged");
          end
        end
      end
    end

    // Each outage's losses against the growth of LOST_COUNT over it, since
    // no other port loses anything
    foreach (off_ns[k]) begin
      int certain;
      int either_way;
      int counted;
      probe_missing_in(2, disable_t[k] - 100.0, counted_t[k], certain, either_way);
      counted = int'(lost_after[k] - lost_before[k]);
      if (counted < certain || counted > certain + either_way)
        $display("%s: round %0d, %0d events missing (%0d either way), LOST_COUNT grew by %0d", tag,
                 k, certain + either_way, either_way, counted);
      check(counted >= certain && counted <= certain + either_way, $sformatf(
            "%s: round %0d, LOST_COUNT grew by %0d for %0d missing events, %0d of them either way",
            tag,
            k,
            counted,
            certain + either_way,
            either_way
            ));
    end
    // RX events whose sequenceId beat was also taken before the port can
    // have seen the disable
    foreach (ptp.rx_frames[i]) begin
      foreach (disable_t[k]) begin
        realtime sent_t;
        sent_t = ptp.rx_frames[i].t + (ptp.rx_frames[i].info.udp ? 9.0 : 5.0) * PortPeriodNs;
        if (ptp.rx_frames[i].port == 2 && ptp.rx_frames[i].event_expected &&
            !ptp.rx_frames[i].event_uncertain && sent_t < disable_t[k] + EnableEarliestNs &&
            sent_t >= disable_t[k] - 60.0) begin
          rx_near++;
          if (!ptp.rx_frames[i].matched) begin
            rx_lost++;
            $display("%s: round %0d, RX event sent %.2f ns after the disable, frame from %.2f ns, not logged",
                     tag, k, sent_t - disable_t[k], ptp.rx_frames[i].t - disable_t[k]);
          end
        end
      end
    end
    figure($sformatf("%s.rx_events_near_disable", tag), $sformatf("%0d", rx_near));
    check(rx_lost == 0, $sformatf(
          "%s: %0d RX events of frames started under the old enable were not logged", tag, rx_lost));
    figure($sformatf("%s.events_after_disable_write", tag), $sformatf("%0d", early_events));
    figure($sformatf("%s.targeted_decisions", tag), $sformatf("%0d", targeted));
    check(targeted >= 12, $sformatf(
          "%s: only %0d decisions fell just after a disable took effect", tag, targeted));
    foreach (off_ns[k]) begin
      check_drained_first(tag, 2, k == 0 ? start_t : back_in_t[k-1],
                          disable_t[k] + EnableEarliestNs + SkidWindowNs, mark[k], ReasonAcquired);
      if (k + 1 < $size(off_ns))
        check_rejoined(tag, 2, mark[k], acquired_t[k], find_record(KindExcl, 2, 0, mark[k+1]),
                       disable_t[k+1]);
      else check_rejoined(tag, 2, mark[k], acquired_t[k]);
    end
    check_none_excluded(tag, 2);
    check_running_ports(tag);
    check_log_pause(tag, 4000.0);
    probe_count_check(tag, 0);
    closing_checks(0, tag);
    report_figures(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Ties, a step and a second boundary while the log is backed up
  // ---------------------------------------------------------------------------

  // Equal keys of one port must leave TX first. Returns the violations, and
  // the runs of one key that hold both a TX and an RX record of one port.
  function automatic int probe_tx_first(output int ties);
    int violations;
    bit rx_seen [NumPorts];
    bit tx_seen [NumPorts];
    violations = 0;
    ties = 0;
    foreach (rx_seen[p]) begin
      rx_seen[p] = 0;
      tx_seen[p] = 0;
    end
    foreach (sb.logged[j]) begin
      tb_logged_t entry;
      int         p;
      entry = sb.logged[j];
      p = entry.rec.port;
      if (!(entry.have_prev && entry.abs_epoch == entry.prev_epoch &&
            tb_diff_ns(entry.rec.time_value, entry.prev_time) == 0.0)) begin
        foreach (rx_seen[q]) begin
          if (rx_seen[q] && tx_seen[q]) ties++;
          rx_seen[q] = 0;
          tx_seen[q] = 0;
        end
      end
      if (entry.rec.kind == KindRxPtp) begin
        rx_seen[p] = 1;
      end else if (entry.rec.kind inside {KindTxSof, KindCommit, KindAbort}) begin
        if (rx_seen[p]) begin
          violations++;
          if (violations <= 5)
            $display("RX record of port %0d ahead of its TX record (kind %0d, frame %08h) at %s",
                     p, entry.rec.kind, entry.rec.payload, tb_str(entry.rec.time_value));
        end
        tx_seen[p] = 1;
      end
    end
    return violations;
  endfunction

  // Ports on one clock phase with zero latencies, so TX and RX events of one
  // port and events of different ports often share a key. The host stops
  // reading a 4 KB ring. While the ring and then the log buffer fill, a
  // -1 us step and a time write 1 us short of a second boundary apply, so
  // records cross a step, a second and another step while they wait, and
  // then the log buffer overflows.
  task automatic test_probe_ties_epoch();
    string   tag;
    int      ties;
    int      violations;
    int      seconds_crossed;
    int      epochs_seen;
    int      last_epoch;
    tag = "probe_ties_epoch";
    align_port_clocks();
    audit_load(0);
    set_rx_ptp(4, 0, 1);
    bring_up(0.0, 0.0, 12);
    log_watch_on = 0;
    traffic('1, 1);
    wait_ns(4000.0);

    host_on = 0;
    wait_ns(300.0);
    step_request(-64'sd1, 32'd999_999_000);
    wait_step_done();
    time_write(64'd1001, 32'd999_997_000);
    wait_step_done();
    calibrate_time();
    wait_ns(15_000.0);
    host_on = 1;
    wait_ns(4000.0);
    check_time_read();
    drain();

    violations = probe_tx_first(ties);
    seconds_crossed = 0;
    epochs_seen = 0;
    last_epoch = -100;
    foreach (sb.logged[j]) begin
      tb_logged_t entry;
      entry = sb.logged[j];
      if (entry.abs_epoch != last_epoch) begin
        epochs_seen++;
        last_epoch = entry.abs_epoch;
      end
      if (entry.have_prev && entry.abs_epoch == entry.prev_epoch &&
          entry.rec.time_value.sec != entry.prev_time.sec)
        seconds_crossed++;
    end
    figure($sformatf("%s.tx_rx_ties", tag), $sformatf("%0d", ties));
    figure($sformatf("%s.rx_ahead_of_tx", tag), $sformatf("%0d", violations));
    figure($sformatf("%s.epochs_in_log", tag), $sformatf("%0d", epochs_seen));
    figure($sformatf("%s.seconds_crossed", tag), $sformatf("%0d", seconds_crossed));
    figure($sformatf("%s.gap_records", tag), $sformatf("%0d", sb.gap_records));
    check(violations == 0, $sformatf(
          "%s: %0d RX records ahead of a TX record of their port with the same key",
          tag,
          violations
          ));
    check(ties > 0, $sformatf("%s: no TX and RX records of one port shared a key", tag));
    check(epochs_seen >= 3, $sformatf("%s: the log holds %0d epochs", tag, epochs_seen));
    check(seconds_crossed > 0, $sformatf("%s: no logged record crossed a second", tag));
    check(sb.gap_records > 0, $sformatf("%s: the log buffer never overflowed", tag));
    count_equal_keys(tag);
    check_none_excluded(tag, -1);
    probe_count_check(tag, 1);
    closing_checks(0, tag);
    report_figures(tag);
    report_rx(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt moderation and the producer pointer write-back
  // ---------------------------------------------------------------------------

  localparam longint unsigned ProbeWbBeat = {WbAddr[63:4], 4'h0};

  // A write-back can count as written from its issue or from its answer, so
  // we allow each trigger from the earlier of the two and require it by the
  // later. The slacks cover the STATUS and irq registers and our sampling.
  localparam int ModEarlySlack = 4;
  localparam int ModLateSlack = 8;

  typedef struct {
    bit          write_back;
    longint unsigned addr;
    bit [31:0]   value;
    int          first_byte;
    longint      issued;
    longint      answered;
  } probe_burst_t;

  bit              probe_mod_on;
  int              probe_mod_bytes;
  int              probe_mod_timer;
  probe_burst_t    probe_bursts        [$];
  int              probe_answered;
  longint unsigned probe_aw_waiting    [$];
  longint          probe_aw_cycle      [$];
  bit [31:0]       probe_w_value       [$];
  bit [15:0]       probe_w_strobe      [$];
  bit              probe_w_inside;
  int              probe_wb_index      [$];
  bit [31:0]       probe_ref_low;
  bit [31:0]       probe_ref_high;
  longint          probe_last_rise;
  longint          probe_last_fall;
  bit              probe_irq_seen;
  bit              probe_clear_due;
  bit              probe_still_high;
  bit              probe_late_reported;
  int              probe_irqs;
  int              probe_irqs_by_count;
  int              probe_irqs_by_timer;
  int              probe_mod_errors;
  int              probe_wb_order_errors;
  int              probe_wb_strobe_errors;

  function automatic void probe_mod_start(int bytes, int timer_cycles);
    probe_mod_bytes = bytes;
    probe_mod_timer = timer_cycles;
    probe_bursts.delete();
    probe_answered = 0;
    probe_aw_waiting.delete();
    probe_aw_cycle.delete();
    probe_w_value.delete();
    probe_w_strobe.delete();
    probe_w_inside = 0;
    probe_wb_index.delete();
    probe_ref_low = 0;
    probe_ref_high = 0;
    probe_last_rise = -1_000_000;
    probe_last_fall = -1_000_000;
    probe_irq_seen = 0;
    probe_clear_due = 0;
    probe_still_high = 0;
    probe_late_reported = 0;
    probe_irqs = 0;
    probe_irqs_by_count = 0;
    probe_irqs_by_timer = 0;
    probe_mod_on = 1;
  endfunction

  // A data burst is below the write-back value when its first new byte lies
  // between the host's read pointer and that value
  function automatic void probe_check_wb_order(int index);
    bit [31:0] value;
    int        below;
    value = probe_bursts[index].value;
    below = 0;
    for (int i = probe_answered; i < index; i++) begin
      bit [31:0] distance;
      if (probe_bursts[i].write_back || probe_bursts[i].answered >= 0) continue;
      distance = (value - 32'(probe_bursts[i].first_byte)) & 32'(ring_size() - 1);
      if (distance != 0 && distance <= value - host_rdptr) below++;
    end
    if (below > 0) begin
      probe_wb_order_errors++;
      check(0, $sformatf(
            "write-back of %08h issued with %0d data bursts below it unanswered", value, below));
    end
  endfunction

  function automatic void probe_pair_bursts();
    while (probe_aw_waiting.size() > 0 && probe_w_value.size() > 0) begin
      probe_burst_t burst;
      bit [15:0]    strobe;
      burst.addr = probe_aw_waiting.pop_front();
      burst.issued = probe_aw_cycle.pop_front();
      burst.value = probe_w_value.pop_front();
      strobe = probe_w_strobe.pop_front();
      burst.answered = -1;
      burst.write_back = burst.addr == ProbeWbBeat;
      burst.first_byte = int'(burst.addr - ring_base) + ((strobe[7:0] == 0) ? 8 : 0);
      probe_bursts.push_back(burst);
      if (burst.write_back) begin
        if (trace_stamps) $display("MODWB %08h issued %0d", burst.value, burst.issued);
        if (strobe != 16'h000F) begin
          probe_wb_strobe_errors++;
          check(0, $sformatf("write-back with strobes %04h", strobe));
        end
        probe_wb_index.push_back(probe_bursts.size() - 1);
        probe_check_wb_order(probe_bursts.size() - 1);
      end
    end
  endfunction

  // Write-backs answered by the given cycle, newest first
  function automatic bit probe_wb_value_by(longint cycle, bit use_issue, output bit [31:0] value);
    for (int k = probe_wb_index.size() - 1; k >= 0; k--) begin
      probe_burst_t burst;
      burst = probe_bursts[probe_wb_index[k]];
      if (use_issue ? burst.issued <= cycle : (burst.answered >= 0 && burst.answered <= cycle)) begin
        value = burst.value;
        return 1;
      end
    end
    value = 0;
    return 0;
  endfunction

  // First write-back issued after the given cycle, or with answered set,
  // the first not answered by it
  function automatic int probe_first_wb_after(longint cycle, bit answered);
    foreach (probe_wb_index[k]) begin
      probe_burst_t burst;
      burst = probe_bursts[probe_wb_index[k]];
      if (answered ? (burst.answered < 0 || burst.answered > cycle) : burst.issued > cycle)
        return probe_wb_index[k];
    end
    return -1;
  endfunction

  // An interrupt rose at cycle c: some trigger must allow it
  function automatic void probe_irq_rise(longint c);
    bit [31:0] newest;
    bit        by_count;
    bit        by_timer;
    int        first;
    by_count = 0;
    by_timer = 0;
    if (probe_mod_bytes > 0 && probe_wb_value_by(c, 1, newest))
      by_count = newest - probe_ref_low >= 32'(probe_mod_bytes);
    first = probe_first_wb_after(probe_last_rise - ModLateSlack, 1);
    if (probe_mod_timer > 0 && first >= 0)
      by_timer = c >= probe_bursts[first].issued + probe_mod_timer - ModEarlySlack;
    if (trace_stamps)
      $display("MODIRQ rise %0d newest %08h ref %08h..%08h first %0d", c, newest, probe_ref_low,
               probe_ref_high, first >= 0 ? probe_bursts[first].issued : -1);
    probe_irqs++;
    if (by_count) probe_irqs_by_count++;
    else if (by_timer) probe_irqs_by_timer++;
    if (!by_count && !by_timer) begin
      probe_mod_errors++;
      check(0, $sformatf(
            "DMA_IRQ raised at cycle %0d with MOD_COUNT %0d bytes and MOD_TIMER %0d, pointer %08h since %08h",
            c,
            probe_mod_bytes,
            probe_mod_timer,
            newest,
            probe_ref_low
            ));
    end

    // The pointer at this interrupt, as early and as late as it can be taken
    if (!probe_wb_value_by(c - ModLateSlack, 0, probe_ref_low)) probe_ref_low = 0;
    if (!probe_wb_value_by(c, 1, probe_ref_high)) probe_ref_high = 0;
    probe_last_rise = c;
    probe_late_reported = 0;
  endfunction

  // While irq was high a trigger can pass unseen and move the pointer the
  // design counts from
  function automatic void probe_irq_fall(longint c);
    for (int k = 0; k < probe_wb_index.size(); k++) begin
      probe_burst_t burst;
      burst = probe_bursts[probe_wb_index[k]];
      if (burst.issued > probe_last_rise && burst.issued <= c &&
          burst.value - probe_ref_high >= 32'(probe_mod_bytes) && probe_mod_bytes > 0)
        probe_ref_high = burst.value;
    end
    probe_last_fall = c;
  endfunction

  // With irq low, a trigger whose latest point has passed is late
  function automatic void probe_late_check(longint c);
    string why;
    why = "";
    if (probe_mod_bytes > 0) begin
      foreach (probe_wb_index[k]) begin
        probe_burst_t burst;
        burst = probe_bursts[probe_wb_index[k]];
        if (burst.answered >= 0 && burst.answered + ModLateSlack < c &&
            burst.answered > probe_last_fall &&
            burst.value - probe_ref_high >= 32'(probe_mod_bytes))
          why = $sformatf("pointer %08h answered at cycle %0d, %0d bytes past %08h",
                          burst.value, burst.answered, burst.value - probe_ref_high,
                          probe_ref_high);
      end
    end
    if (probe_mod_timer > 0) begin
      int first;
      first = probe_first_wb_after(probe_last_fall + ModLateSlack, 0);
      if (first >= 0 && probe_bursts[first].answered >= 0 &&
          probe_bursts[first].answered + probe_mod_timer + ModLateSlack < c)
        why = $sformatf("write-back answered at cycle %0d, timer %0d",
                        probe_bursts[first].answered, probe_mod_timer);
    end
    if (why != "" && !probe_late_reported) begin
      probe_late_reported = 1;
      probe_mod_errors++;
      check(0, $sformatf("DMA_IRQ not raised by cycle %0d: %s", c, why));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_mod_on = 0;
    end else if (probe_mod_on) begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        probe_aw_waiting.push_back(axi_req.aw.addr);
        probe_aw_cycle.push_back(core_cycle);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (!probe_w_inside) begin
          probe_w_value.push_back(axi_req.w.data[31:0]);
          probe_w_strobe.push_back(axi_req.w.strb);
        end
        probe_w_inside = !axi_req.w.last;
      end
      probe_pair_bursts();
      if (axi_rsp.b_valid && axi_req.b_ready && probe_answered < probe_bursts.size()) begin
        probe_bursts[probe_answered].answered = core_cycle;
        probe_answered++;
      end
      if (irq === 1'b1 && (!probe_irq_seen || probe_still_high)) begin
        probe_still_high = 0;
        probe_irq_rise(core_cycle);
        probe_clear_due = 1;
      end else if (irq === 1'b0 && probe_irq_seen) begin
        probe_irq_fall(core_cycle);
      end else if (irq === 1'b0) begin
        probe_late_check(core_cycle);
      end
      probe_irq_seen = irq === 1'b1;
    end
  end

  // The host clears DMA_IRQ as soon as it sees it. A trigger in the cycle
  // of the clear keeps the bit set, which counts as a new interrupt.
  initial begin : probe_irq_service
    wait_ns(1.0);
    forever begin
      @(posedge clk);
      if (probe_mod_on && probe_clear_due && rst_n) begin
        probe_clear_due = 0;
        write_reg(RegStatus, 32'(1) << StatusDmaIrq);
        cycles(3);
        if (irq === 1'b1) probe_still_high = 1;
      end
    end
  end

  // One run per setting, each after a core reset so the moderation state is
  // known: a 4 KB ring that wraps many times, traffic that runs, pauses and
  // trickles, and every interrupt judged against the write-backs seen on
  // the bus
  task automatic probe_moderation_run(int count_units, int timer_cycles, bit first);
    string tag;
    tag = $sformatf("probe_moderation.count%0d_timer%0d", count_units, timer_cycles);
    for (int p = 0; p < NumPorts; p++) begin
      gap_min[p] = 0;
      gap_max[p] = 12;
    end
    if (first) reset_all();
    else core_reset_pulse();
    time_write(64'd1000, 32'd250_000_000);
    wait_step_done();
    calibrate_time();
    configure_ports(60.0, 40.0);
    wait_locked('1);
    write_reg(RegIntEn, 32'(1) << StatusDmaIrq);
    probe_mod_start(count_units * 8, timer_cycles);
    host_setup(RingBase, 12, count_units, timer_cycles);
    wait_included(has_rx ? 8'hFF : 8'h55);

    traffic('1, 1);
    wait_ns(12_000.0);
    traffic('0, 0);
    wait_ns(3000.0);
    for (int p = 0; p < NumPorts; p++) begin
      gap_min[p] = 300;
      gap_max[p] = 900;
    end
    traffic(4'b0101, 0);
    wait_ns(12_000.0);
    for (int p = 0; p < NumPorts; p++) begin
      gap_min[p] = 0;
      gap_max[p] = 12;
    end
    traffic('1, 1);
    wait_ns(8000.0);
    drain();
    wait_ns(real'(timer_cycles) * 2.8 + 2000.0);
    probe_mod_on = 0;
    while (u_apb.busy) @(posedge clk);
    write_reg(RegIntEn, 0);

    figure($sformatf("%s.write_backs", tag), $sformatf("%0d", probe_wb_index.size()));
    figure($sformatf("%s.interrupts", tag), $sformatf("%0d", probe_irqs));
    figure($sformatf("%s.interrupts_by_count", tag), $sformatf("%0d", probe_irqs_by_count));
    figure($sformatf("%s.interrupts_by_timer", tag), $sformatf("%0d", probe_irqs_by_timer));
    figure($sformatf("%s.ring_bytes", tag), $sformatf("%0d", host_bytes));
    check(host_bytes > 4 * 4096, $sformatf("%s: the ring wrapped only %0d bytes", tag, host_bytes));
    check(probe_wb_index.size() > 10, $sformatf(
          "%s: %0d write-backs", tag, probe_wb_index.size()));
    if (count_units == 0 && timer_cycles == 0)
      check(probe_irqs == 0, $sformatf("%s: %0d interrupts with both triggers off", tag, probe_irqs));
    if (count_units > 0)
      check(probe_irqs_by_count > 0, $sformatf("%s: no interrupt by count", tag));
    if (timer_cycles > 0)
      check(probe_irqs_by_timer > 0, $sformatf("%s: no interrupt by timer", tag));
    probe_count_check(tag, 1);
    closing_checks(1, tag);
    report_figures(tag);
  endtask

  task automatic test_probe_moderation();
    speculative_pct = 100;
    abort_pct = 30;
    for (int p = 0; p < NumPorts; p++) ready_low_pct[p] = 10;
    set_rx_ptp(4, 10, 0);
    u_mem.set_stall(20);
    u_mem.set_latency(40);
    probe_moderation_run(200, 0, 1);
    probe_moderation_run(0, 500, 0);
    probe_moderation_run(100, 300, 0);
    probe_moderation_run(0, 0, 0);
    figure("probe_moderation.write_back_order_errors", $sformatf("%0d", probe_wb_order_errors));
    figure("probe_moderation.moderation_errors", $sformatf("%0d", probe_mod_errors));
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    wait (test_started);
    if (test_name == "probe_stop_deep") begin
      test_probe_stop_deep();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_flood_reset") begin
      test_probe_flood_reset();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_restart") begin
      test_probe_restart();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_enable_burst") begin
      test_probe_enable_burst();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_ties_epoch") begin
      test_probe_ties_epoch();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_moderation") begin
      test_probe_moderation();
      test_finished = 1;
    end
  end
