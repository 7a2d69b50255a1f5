  // Port clock outages, resets at frame edges, completion FIFOs and settings

  function automatic bit ports_test(string name);
    return name inside {"stop_lossless", "stop_restart", "pause_short", "clock_bursty",
                        "stop_step", "sync_core_reset", "sync_port_reset", "rx_reset_edges",
                        "ts_rate_ok", "ts_rate_over", "ts_read_race", "comp_rewrite",
                        "enable_latency", "enable_stopped", "core_reset_state"};
  endfunction

  // The clock-alive detector judges toggles over windows of about 64 core
  // cycles, so a pause or a slow burst shows within two windows and the
  // synchronizer, and the lock flag then needs to cross to the port
  localparam int DetectCycles = 2 * 64 + 16;
  localparam real DetectNs = 500.0;

  // Beats of the Syncs the bench builds: Ethernet II padded to 60 bytes, and
  // IPv4 and UDP (86 bytes)
  localparam int EthernetSyncBeats = 8;
  localparam int UdpSyncBeats = 11;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic string build_tag(string name);
    return minimal_build ? {name, "_minimal"} : name;
  endfunction

  task automatic set_port_burst(int p, int run_edges, real pause_ns);
    case (p)
      0: g_port[0].u_osc.set_burst(run_edges, pause_ns);
      1: g_port[1].u_osc.set_burst(run_edges, pause_ns);
      2: g_port[2].u_osc.set_burst(run_edges, pause_ns);
      default: g_port[3].u_osc.set_burst(run_edges, pause_ns);
    endcase
  endtask

  function automatic int rx_beat_index(int p);
    case (p)
      0: return g_port[0].u_rx_source.beat_index;
      1: return g_port[1].u_rx_source.beat_index;
      2: return g_port[2].u_rx_source.beat_index;
      default: return g_port[3].u_rx_source.beat_index;
    endcase
  endfunction

  // Polls STREAM_INCL until both streams of the port are out, and returns
  // the core cycles since start_cycle, or -1
  task automatic wait_streams_out(int port, longint start_cycle, int limit_cycles,
                                  output longint out_cycles);
    bit [31:0] value;
    do begin
      read_reg(RegStreamIncl, value);
    end while (value[2*port+:2] != 0 && core_cycle - start_cycle < limit_cycles);
    out_cycles = (value[2*port+:2] == 0) ? core_cycle - start_cycle : -1;
  endtask

  task automatic check_out_in_time(string tag, int port, longint out_cycles, int limit);
    figure($sformatf("%s.port%0d_out_cycles", tag, port), $sformatf("%0d", out_cycles));
    check(out_cycles >= 0 && out_cycles <= limit, $sformatf(
          "%s: port %0d left STREAM_INCL %0d core cycles after its clock went wrong, limit %0d",
          tag,
          port,
          out_cycles,
          limit
          ));
  endtask

  function automatic int read_bound_limit(bit [31:0] bound);
    return int'(bound) + ExclusionDrainCycles + PollSlackCycles;
  endfunction

  // ---------------------------------------------------------------------------
  // Port clock outages
  // ---------------------------------------------------------------------------

  // Full load at 60 ns egress and 40 ns ingress. Port 1 stops with its TX
  // FIFO holding waiting entries: the others lose nothing, its entries come
  // out in order ahead of its exclusion record, and it returns.
  task automatic test_stop_lossless();
    string     tag;
    bit [31:0] bound;
    longint    stop_cycle;
    longint    out_cycles;
    realtime   stop_t;
    realtime   start_t;
    realtime   acquired_t;
    int        mark;
    tag = build_tag("stop_lossless");
    full_load();
    bring_up(60.0, 40.0, 16);
    read_reg(RegTimeoutBound, bound);
    figure($sformatf("%s.timeout_bound", tag), $sformatf("%0d", bound));
    log_watch_on = 1;
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(5000.0);

    mark = sb.logged.size();
    stop_clock_at_edge(1, stop_cycle, stop_t);
    port_locked[1] = 0;
    wait_streams_out(1, stop_cycle, 4000, out_cycles);
    check_out_in_time(tag, 1, out_cycles, read_bound_limit(bound));
    wait_ns(3000.0);
    run_port_clock(1, 1);
    wait_acquired(1, acquired_t);
    wait_locked(4'b0010, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    allow_loss(1, stop_t - SkidWindowNs, $realtime + 500.0);
    wait_ns(3000.0);
    log_watch_on = 0;
    drain();

    check_drained_first(tag, 1, start_t, stop_t, mark, ReasonTimeout);
    check_rejoined(tag, 1, mark, acquired_t);
    check_none_excluded(tag, 1);
    figure($sformatf("%s.held_losses", tag), $sformatf("%0d", held_losses(1)));
    check_running_ports(tag);
    check_log_pause(tag, 4000.0);
    closing_checks(0, tag);
    report_figures(tag);
  endtask

  // Two short stops of port 2 under full load, each well past the bound but
  // shorter than the marker backstop, each followed by a return
  task automatic test_stop_restart();
    string     tag;
    bit [31:0] bound;
    longint    stop_cycle;
    longint    out_cycles;
    realtime   stop_t     [2];
    realtime   acquired_t [2];
    realtime   back_in_t  [2];
    realtime   start_t;
    int        mark       [2];
    int        included_before;
    tag = "stop_restart";
    full_load();
    bring_up(60.0, 40.0, 16);
    read_reg(RegTimeoutBound, bound);
    log_watch_on = 1;
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(4000.0);
    included_before = sb.incl_records[2];
    for (int round = 0; round < 2; round++) begin
      mark[round] = sb.logged.size();
      stop_clock_at_edge(2, stop_cycle, stop_t[round]);
      port_locked[2] = 0;
      wait_streams_out(2, stop_cycle, 4000, out_cycles);
      check_out_in_time($sformatf("%s.round%0d", tag, round), 2, out_cycles, read_bound_limit(bound
                        ));
      wait_ns(1000.0);
      run_port_clock(2, 1);
      wait_acquired(2, acquired_t[round]);
      wait_included(has_rx ? 8'hFF : 8'h55);

      // The inclusion record reaches the host some microseconds later, and
      // the next round's records are counted from after it
      begin
        realtime limit;
        limit = $realtime + 20_000.0;
        while (sb.incl_records[2] < included_before + round + 1 && $realtime < limit)
          wait_ns(200.0);
      end
      back_in_t[round] = $realtime + 500.0;
      allow_loss(2, stop_t[round] - SkidWindowNs, back_in_t[round]);
      wait_ns(3000.0);
    end
    log_watch_on = 0;
    drain();

    check_drained_first(tag, 2, start_t, stop_t[0], mark[0], ReasonTimeout);
    check_rejoined(tag, 2, mark[0], acquired_t[0], find_record(KindExcl, 2, 0, mark[1]), stop_t[1]
                   );
    check_drained_first(tag, 2, back_in_t[0], stop_t[1], mark[1], ReasonTimeout);
    check_rejoined(tag, 2, mark[1], acquired_t[1]);
    check_none_excluded(tag, 2);
    check_running_ports(tag);
    check_log_pause(tag, 4000.0);
    closing_checks(0, tag);
    report_figures(tag);
  endtask

  // Port 2 pauses for less than the bound under full load. It stays included,
  // loses lock at once, and its records are flagged unlocked until it locks
  // again. Nothing is lost on any port.
  task automatic test_pause_short();
    string     tag;
    real       pause_ns;
    real       delay_ns;
    bit [31:0] value;
    realtime   pause_t;
    realtime   resume_t;
    realtime   relock_t;
    longint    pause_cycle;
    longint    unlock_cycles;
    int        checked;
    int        flagged_locked;
    if (!$value$plusargs("pause_ns=%f", pause_ns)) pause_ns = 25.0;
    if (!$value$plusargs("pause_delay_ns=%f", delay_ns)) delay_ns = 0.0;
    tag = (delay_ns > 0.0) ? "pause_short_shift" : "pause_short";
    full_load();
    bring_up(60.0, 40.0, 16);
    log_watch_on = 1;
    traffic('1, 1);
    wait_ns(5000.0);
    read_reg(port_reg(2, PortStatus), value);
    check(value[PortLockedBit], $sformatf("%s: port 2 status %02h before the pause", tag, value[7:0]
          ));

    // The delay moves the pause against the port's marker phase
    wait_ns(delay_ns);
    @(posedge port_clk[2]);
    run_port_clock(2, 0);
    pause_t = $realtime;
    pause_cycle = core_cycle;
    wait_ns(pause_ns);
    run_port_clock(2, 1);
    resume_t = $realtime;
    sb.blind_from[2] = pause_t;
    sb.blind_to[2] = resume_t + DetectNs;

    // Lock falls within two detector windows
    unlock_cycles = -1;
    while (core_cycle - pause_cycle < 600) begin
      read_reg(port_reg(2, PortStatus), value);
      if (!value[PortLockedBit]) begin
        unlock_cycles = core_cycle - pause_cycle;
        break;
      end
    end
    figure($sformatf("%s.pause_ns", tag), $sformatf("%.1f", pause_ns));
    figure($sformatf("%s.unlock_cycles", tag), $sformatf("%0d", unlock_cycles));
    check(unlock_cycles >= 0 && unlock_cycles <= DetectCycles + PollSlackCycles, $sformatf(
          "%s: port 2 lost lock %0d core cycles after a %.0f ns pause, limit %0d",
          tag,
          unlock_cycles,
          pause_ns,
          DetectCycles + PollSlackCycles
          ));
    check(value[PortAcquiredBit] && value[PortIncludedBit], $sformatf(
          "%s: port 2 status %02h after a pause shorter than the bound", tag, value[7:0]));
    port_locked[2] = 0;
    wait_locked(4'b0100, 300.0);
    relock_t = $realtime;
    figure($sformatf("%s.relock_us", tag), $sformatf("%.1f", (relock_t - resume_t) / 1000.0));
    wait_ns(2000.0);
    log_watch_on = 0;
    drain();

    // Records between the detection and the new lock say unlocked. Lock is
    // polled every 2 us, so the last 2 us before it was seen are left out.
    index_log();
    checked = 0;
    flagged_locked = 0;
    foreach (sb.events[i]) begin
      if (sb.events[i].port != 2 || !event_position.exists(i)) continue;
      if (sb.events[i].t < resume_t + DetectNs || sb.events[i].t > relock_t - 2100.0) continue;
      checked++;
      if (!sb.logged[event_position[i]].rec.unlocked) flagged_locked++;
    end
    figure($sformatf("%s.records_after_pause", tag), $sformatf("%0d", checked));
    figure($sformatf("%s.flagged_locked_after_pause", tag), $sformatf("%0d", flagged_locked));
    check(checked > 0, $sformatf("%s: no record of port 2 between the pause and the new lock", tag));
    check(flagged_locked == 0, $sformatf(
          "%s: %0d records of port 2 taken after the pause, before it locked again, are flagged locked",
          tag,
          flagged_locked
          ));
    check_none_excluded(tag, -1);
    check_running_ports(tag);
    check_log_pause(tag, 4000.0);
    figure($sformatf("%s.blind_stamps", tag), $sformatf("%0d", sb.blind_skipped));
    closing_checks(1, tag);
    report_figures(tag);
  endtask

  // Port 3's clock runs in bursts of 8 cycles with 25 ns pauses, 45% of its
  // rate, with no single gap near the bound. It is excluded, the other ports
  // lose nothing, and it returns once its clock is steady.
  task automatic test_clock_bursty();
    string   tag;
    longint  burst_cycle;
    longint  out_cycles;
    realtime burst_t;
    realtime start_t;
    realtime acquired_t;
    int      mark;
    int      excl;
    tag = build_tag("clock_bursty");
    full_load();
    bring_up(60.0, 40.0, 16);
    log_watch_on = 1;
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(5000.0);

    mark = sb.logged.size();
    @(posedge port_clk[3]);
    set_port_burst(3, 8, 25.0);
    burst_t = $realtime;
    burst_cycle = core_cycle;
    port_locked[3] = 0;
    sb.blind_from[3] = burst_t;
    sb.blind_to[3] = burst_t + DetectNs;
    wait_streams_out(3, burst_cycle, 4000, out_cycles);
    check_out_in_time(tag, 3, out_cycles, DetectCycles + ExclusionDrainCycles + PollSlackCycles);
    wait_ns(5000.0);
    set_port_burst(3, 0, 0.0);
    wait_acquired(3, acquired_t);
    wait_locked(4'b1000, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    allow_loss(3, burst_t - SkidWindowNs, $realtime + 500.0);
    wait_ns(3000.0);
    log_watch_on = 0;
    drain();

    excl = find_record(KindExcl, 3, 0, mark);
    check(excl >= 0, $sformatf("%s: no exclusion record for the bursty port", tag));
    if (excl >= 0) begin
      figure($sformatf("%s.exclusion_reason", tag), $sformatf(
             "%0d", sb.logged[excl].rec.payload[3:1]));
      check(sb.logged[excl].rec.payload[3:1] inside {ReasonTimeout, ReasonAcquired}, $sformatf(
            "%s: bursty port excluded with reason %0d", tag, sb.logged[excl].rec.payload[3:1]));
    end
    check_rejoined(tag, 3, mark, acquired_t);
    check_none_excluded(tag, 3);
    check_running_ports(tag);
    check_log_pause(tag, 4000.0);
    figure($sformatf("%s.blind_stamps", tag), $sformatf("%0d", sb.blind_skipped));
    closing_checks(0, tag);
    report_figures(tag);
  endtask

  // Port 1 stops while a step is pending: the step completes without it,
  // the others lose nothing, and a second step after its return completes
  task automatic test_stop_step();
    string   tag;
    longint  stop_cycle;
    realtime stop_t;
    realtime start_t;
    realtime acquired_t;
    int      mark;
    tag = "stop_step";
    full_load();
    bring_up(60.0, 40.0, 16);
    log_watch_on = 1;
    traffic('1, 1);
    start_t = $realtime;
    wait_ns(4000.0);

    mark = sb.logged.size();
    step_request(0, 32'd700);
    wait_ns(300.0);
    stop_clock_at_edge(1, stop_cycle, stop_t);
    port_locked[1] = 0;
    wait_step_done(20.0);
    check_time_read();
    wait_ns(2000.0);
    run_port_clock(1, 1);
    wait_acquired(1, acquired_t);
    wait_locked(4'b0010, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    allow_loss(1, stop_t - SkidWindowNs, $realtime + 500.0);
    step_request(-64'sd1, 32'd999_999_500);
    wait_step_done(20.0);
    check_time_read();
    wait_ns(3000.0);
    log_watch_on = 0;
    drain();

    check_drained_first(tag, 1, start_t, stop_t, mark, ReasonTimeout);
    check_rejoined(tag, 1, mark, acquired_t);
    check_none_excluded(tag, 1);
    check_running_ports(tag);
    check_log_pause(tag, 4000.0);
    closing_checks(0, tag);
    report_figures(tag);
    figure($sformatf("%s.steps_applied", tag), $sformatf("%0d", phc.steps_applied));
  endtask

  // ---------------------------------------------------------------------------
  // A Sync in flight at a reset
  // ---------------------------------------------------------------------------

  task automatic sync_traffic();
    speculative_pct = 0;
    ptp_tx_pct = 100;
    ptp_tx_mix = TxMixSyncs;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 0;
      gap_min[p] = 0;
      gap_max[p] = 2;
    end
  endtask

  // Returns after the port 0 edge at which the MAC took beat 'beat' of a
  // Sync, with the MAC taking a beat in every cycle
  task automatic wait_sync_beat(int beat, output bit found);
    realtime limit;
    found = 0;
    limit = $realtime + 3000.0;
    while (!found && $realtime < limit) begin
      @(posedge port_clk[0]);
      #0.2;
      found = g_port[0].u_engine.ptp_frame && g_port[0].u_engine.beat_index == 1;
    end
    for (int i = 0; i < beat && found; i++) @(posedge port_clk[0]);
    #0.3;
  endtask

  task automatic core_reset_pulse();
    host_on = 0;
    ptp.core_reset_begin($realtime);
    rst_n = 1'b0;
    cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    regs.reset_mirror();
    phc.reset();
    sb.clear();
    ptp.core_reset_end();
    for (int p = 0; p < NumPorts; p++) begin
      port_locked[p] = 0;
      two_step_queue[p].delete();
    end
  endtask

  // The core reset falls 0 to N port cycles after the SOF of a Sync on port
  // 0, for an Ethernet II and a UDP Sync. The reset reaches the ports a few
  // cycles later, and the next frame's SOF follows within three cycles, so
  // every beat of a Sync meets it.
  task automatic test_sync_core_reset();
    string tag;
    int    rounds;
    bit    found;
    tag = "sync_core_reset";
    sync_traffic();
    strict_core_reset = 1;
    CoreResetSettleNs = 0.0;
    rounds = 0;
    bring_up(60.0, 40.0, 14);
    traffic('1, 0);
    for (int encap = 0; encap < 2; encap++) begin
      int beats;
      sync_encap = encap;
      beats = encap ? UdpSyncBeats : EthernetSyncBeats;
      wait_ns(1000.0);
      for (int beat = 0; beat <= beats; beat++) begin
        wait_sync_beat(beat, found);
        check(found, $sformatf("%s: no Sync on port 0", tag));
        core_reset_pulse();
        rounds++;
        time_write(64'd2000 + 64'(rounds), 32'd100);
        wait_step_done();
        calibrate_time();
        configure_ports(60.0, 40.0);
        wait_locked('1);
        host_setup(RingBase, 14);
        wait_ns(1000.0);
      end
    end
    drain();
    closing_checks(0, tag);
    ptp.check_pcap(pcap_path());
    check(ptp.in_flight_unchanged + ptp.in_flight_rewritten > 0, $sformatf(
          "%s: no one-step Sync met a core reset", tag));
    report_figures(tag);
    report_one_step(tag);
    figure($sformatf("%s.core_resets", tag), $sformatf("%0d", rounds));
    figure($sformatf("%s.in_flight_unchanged", tag), $sformatf("%0d", ptp.in_flight_unchanged));
    figure($sformatf("%s.in_flight_rewritten", tag), $sformatf("%0d", ptp.in_flight_rewritten));
    figure($sformatf("%s.at_core_reset_unchanged", tag), $sformatf("%0d", ptp.core_reset_unchanged));
    figure($sformatf("%s.at_core_reset_rewritten", tag), $sformatf("%0d", ptp.core_reset_rewritten));
    check(ptp.core_reset_unchanged + ptp.core_reset_rewritten >= rounds, $sformatf(
          "%s: only %0d one-step Syncs met %0d core resets", tag,
          ptp.core_reset_unchanged + ptp.core_reset_rewritten, rounds));
  endtask

`ifndef ELT_GATE_LEVEL
  // A core reset alone in mid-traffic, with the port time state rows holding
  // the ports' old mirrors (1,000 s and more). The PHC comes back at 317 s,
  // so a port whose first marker read its old rows would be stepped by the
  // stale mirror and lock seconds away. In the build without the macros the
  // rows are also overwritten with random values during the reset, which
  // any field read from them would carry into the stamps.
  localparam int StateRows = 4;

  // Each port's first loop stage after the reset must start from a zero
  // integrator, which only the cleared loop row gives
  bit [NumPorts-1:0] first_loop_seen;

  task automatic watch_first_loops(string tag);
    first_loop_seen = '0;
    while (first_loop_seen != '1) begin
      @(negedge clk);
      if (u_dut.u_port_time_core.loop_valid) begin
        int p;
        p = int'(u_dut.u_port_time_core.loop_port);
        if (!first_loop_seen[p]) begin
          first_loop_seen[p] = 1'b1;
          check(u_dut.u_port_time_core.row_integral == '0, $sformatf(
                "%s: port %0d's first loop stage after the reset took integrator %0d", tag, p,
                $signed(u_dut.u_port_time_core.row_integral)));
        end
      end
    end
  endtask

  task automatic test_core_reset_state();
    string tag;
    tag = "core_reset_state";
    bring_up();
    traffic('1, 1);
    wait_ns(3000.0);
    for (int p = 0; p < NumPorts; p++) begin
      check(u_dut.u_port_time_core.state_valid[p], $sformatf(
            "%s: port %0d has no valid state before the reset", tag, p));
    end
    host_on = 0;
    ptp.core_reset_begin($realtime);
    rst_n = 1'b0;
    cycles(20);
`ifndef ELT_ASAP7_MACROS
    for (int p = 0; p < NumPorts; p++) begin
      for (int r = 0; r < StateRows; r++) begin
        u_dut.u_port_time_core.u_state.memory[p*StateRows+r] = {$urandom, $urandom};
      end
    end
`endif
    check(u_dut.u_port_time_core.state_valid == '0, $sformatf(
          "%s: port state still valid in the core reset", tag));
    @(negedge clk);
    rst_n = 1'b1;
    fork
      watch_first_loops(tag);
    join_none
    regs.reset_mirror();
    phc.reset();
    sb.clear();
    ptp.core_reset_end();
    for (int p = 0; p < NumPorts; p++) begin
      port_locked[p] = 0;
      two_step_queue[p].delete();
    end
    host_setup(RingBase + 64'h10_0000, 16);
    time_write(64'd317, 32'd500_000_000);
    wait_step_done();
    calibrate_time();
    configure_ports(60.0, 40.0);
    wait_locked('1);
    figure($sformatf("%s.relock_us", tag), $sformatf("%.1f", lock_time_us));
    check(first_loop_seen == '1, $sformatf(
          "%s: loop stages after the reset seen for ports %b only", tag, first_loop_seen));
    wait_included(has_rx ? 8'hFF : 8'h55);
    wait_ns(20000.0);
    drain();
    for (int p = 0; p < NumPorts; p++) begin
      check(sb.port_checked[p] > 20, $sformatf(
            "%s: only %0d stamps of port %0d checked after the reset", tag, sb.port_checked[p],
            p));
    end
    check(sb.worst_error_ns <= 1.5 && sb.worst_error_ns >= -1.5, $sformatf(
          "%s: worst stamp error %.3f ns after the core reset", tag, sb.worst_error_ns));
    closing_checks(0, tag);
    report_figures(tag);
  endtask
`endif

  // The port 0 reset falls after each beat of an Ethernet II and a UDP Sync
  // but the last. The cut frame goes to the pcap as far as it went, and
  // the bytes it has must hold its own stamp.
  task automatic test_sync_port_reset();
    string   tag;
    int      rounds;
    bit      found;
    realtime out_t;
    realtime acquired_t;
    tag = "sync_port_reset";
    sync_traffic();
    record_cut_frames = 1;
    rounds = 0;
    bring_up();
    traffic('1, 0);
    for (int encap = 0; encap < 2; encap++) begin
      int beats;
      sync_encap = encap;
      beats = encap ? UdpSyncBeats : EthernetSyncBeats;
      wait_ns(1000.0);
      for (int beat = 0; beat < beats - 1; beat++) begin
        wait_sync_beat(beat, found);
        check(found, $sformatf("%s: no Sync on port 0", tag));
        port_rst_n[0] = 1'b0;
        out_t = $realtime;
        wait_ns(60.0);
        port_rst_n[0] = 1'b1;
        port_locked[0] = 0;
        rounds++;
        wait_acquired(0, acquired_t);
        wait_included(has_rx ? 8'hFF : 8'h55);
        allow_loss(0, out_t - SkidWindowNs, $realtime + 500.0);
        wait_ns(1500.0);
      end
    end
    drain();
    closing_checks(0, tag);
    ptp.check_pcap(pcap_path());
    check(ptp.cut_frames >= rounds, $sformatf(
          "%s: %0d frames cut by %0d resets", tag, ptp.cut_frames, rounds));
    report_figures(tag);
    report_one_step(tag);
    figure($sformatf("%s.port_resets", tag), $sformatf("%0d", rounds));
    figure($sformatf("%s.cut_frames", tag), $sformatf("%0d", ptp.cut_frames));
  endtask

  // ---------------------------------------------------------------------------
  // RX frames around a port reset
  // ---------------------------------------------------------------------------

  // The MAC runs through the port reset. A client frame must start with a
  // first beat from the MAC, and its sideband is valid only when it does and
  // the port's local time has been set since the reset: surely not within the
  // step lead of the reset, surely once the port is seen locked.
  bit rx_edge_check;

  for (genvar p = 0; p < NumPorts; p++) begin : g_rx_edges
    bit      client_open;
    bit      whole;
    bit      first_taken;
    bit      time_unset;
    bit      time_set;
    realtime reset_at;
    int      frames_whole;
    int      frames_checked;
    int      frames_time_unset;

    always @(negedge port_rst_n[p]) reset_at = $realtime;

    always @(posedge port_clk[p] or negedge port_rst_n[p]) begin
      if (!port_rst_n[p]) begin
        client_open = 0;
        first_taken = 0;
      end else if (rx_edge_check && has_rx) begin
        // The client shows the beat the design takes at this edge
        first_taken = rx_mac[p].tvalid && g_port[p].u_rx_source.mac_first;
        if (rx_client[p].tvalid) begin
          if (!client_open) begin
            whole = first_taken;
            time_set = port_locked[p];
            time_unset = !time_set && $realtime - reset_at < real'(elt_pkg::StepLeadNs);
            check(whole, $sformatf(
                  "port %0d: rx_client starts a frame without its first beat at %.1f ns",
                  p,
                  $realtime
                  ));
          end
          if (rx_client[p].tlast) begin
            frames_checked++;
            if (whole) frames_whole++;
            if (whole && time_unset) frames_time_unset++;
            if (!whole || time_unset || time_set) begin
              check(rx_client[p].stamp.valid == (whole && time_set), $sformatf(
                    "port %0d: sideband valid %0b on a client frame %s its first beat, local time %s, at %.1f ns",
                    p,
                    rx_client[p].stamp.valid,
                    whole ? "with" : "without",
                    time_set ? "set" : "not set",
                    $realtime
                    ));
            end
          end
          client_open = !rx_client[p].tlast;
        end
      end
    end
  end

  task automatic test_rx_reset_edges();
    string tag;
    int    release_at   [int];
    int    fall_at      [int];
    int    resets;
    int    whole_frames;
    int    client_frames;
    tag = "rx_reset_edges";
    for (int p = 0; p < NumPorts; p++) rx_mac_free[p] = 1;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    bring_up();
    rx_edge_check = 1;
    traffic('1, 1);
    wait_ns(2000.0);
    resets = 0;
    for (int p = 0; p < NumPorts; p++) begin
      realtime acquired_t;
      realtime out_t;
      out_t = $realtime;
      for (int round = 0; round < 14; round++) begin
        int      hold;
        realtime limit;
        // Fall while beat 'round' of a frame is on rx_mac (round 13 between
        // frames), then hold for 2 to 14 cycles
        limit = $realtime + 2000.0;
        do begin
          @(posedge port_clk[p]);
          #0.3;
        end while ((round < 13 ? !rx_mac[p].tvalid || rx_beat_index(p) != round + 1 :
                    rx_mac[p].tvalid) && $realtime < limit);
        fall_at[rx_mac[p].tvalid ? rx_beat_index(p) - 1 : -1] = 1;
        port_rst_n[p] = 1'b0;
        hold = 2 + (round * 5) % 13;
        repeat (hold) @(posedge port_clk[p]);
        #0.3;
        port_rst_n[p] = 1'b1;
        port_locked[p] = 0;
        release_at[rx_mac[p].tvalid ? rx_beat_index(p) - 1 : -1] = 1;
        resets++;
        wait_ns(200.0 + 37.0 * round);
      end
      wait_acquired(p, acquired_t);
      wait_included(has_rx ? 8'hFF : 8'h55, 40.0);
      allow_loss(p, out_t - SkidWindowNs, $realtime + 500.0);
    end
    wait_ns(2000.0);
    drain();
    rx_edge_check = 0;
    whole_frames = g_rx_edges[0].frames_whole + g_rx_edges[1].frames_whole +
        g_rx_edges[2].frames_whole + g_rx_edges[3].frames_whole;
    client_frames = g_rx_edges[0].frames_checked + g_rx_edges[1].frames_checked +
        g_rx_edges[2].frames_checked + g_rx_edges[3].frames_checked;
    figure($sformatf("%s.port_resets", tag), $sformatf("%0d", resets));
    figure($sformatf("%s.fall_positions", tag), $sformatf("%0d", fall_at.num()));
    figure($sformatf("%s.release_positions", tag), $sformatf("%0d", release_at.num()));
    figure($sformatf("%s.client_frames", tag), $sformatf("%0d", client_frames));
    figure($sformatf("%s.whole_frames", tag), $sformatf("%0d", whole_frames));
    figure($sformatf("%s.whole_frames_before_time_set", tag), $sformatf(
           "%0d",
           g_rx_edges[0].frames_time_unset + g_rx_edges[1].frames_time_unset +
               g_rx_edges[2].frames_time_unset + g_rx_edges[3].frames_time_unset));
    check(has_rx, $sformatf("%s: needs RX stamping", tag));
    check(release_at.num() >= 10, $sformatf(
          "%s: the resets ended at only %0d beat positions", tag, release_at.num()));
    check(client_frames > 0, $sformatf("%s: no RX frame reached the client", tag));
    check_running_ports(tag);
    closing_checks(0, tag);
    report_figures(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Two-step completion FIFOs
  // ---------------------------------------------------------------------------

  // Reads a port's completion FIFO empty. Captures the model still holds
  // after that were dropped, which the sticky overflow bit must show.
  task automatic empty_completion(int p, string tag, output int dropped);
    bit [31:0] status;
    bit        overflowed;
    dropped = 0;
    read_reg(port_reg(p, PortTsStatus), status);
    overflowed = status[8] || ts_dropping[p];
    for (int i = 0; i < 8; i++) two_step_poll(p);
    read_reg(port_reg(p, PortTsStatus), status);
    overflowed = overflowed || status[8];
    check(status[4:0] == 0, $sformatf("%s: port %0d completion FIFO still holds %0d", tag, p,
                                      status[4:0]));
    if (two_step_queue[p].size() > 0) begin
      if (!overflowed)
        $display("%s: port %0d, frame %08h taken at %.1f ns never read, %0d more", tag, p,
                 two_step_queue[p][0].frame_id, two_step_queue[p][0].t,
                 two_step_queue[p].size() - 1);
      check(overflowed, $sformatf(
            "%s: port %0d lost %0d captures without TS_STATUS.overflow",
            tag,
            p,
            two_step_queue[p].size()
            ));
      dropped = two_step_queue[p].size();
      two_step_dropped += dropped;
      two_step_queue[p].delete();
      write_reg(port_reg(p, PortTsStatus), 32'h100);
    end
  endtask

  task automatic report_completion(string tag);
    figure($sformatf("%s.two_step_reads", tag), $sformatf("%0d", two_step_reads));
    figure($sformatf("%s.two_step_dropped", tag), $sformatf("%0d", two_step_dropped));
    figure($sformatf("%s.two_step_checked", tag), $sformatf("%0d", two_step_checked));
    figure($sformatf("%s.worst_two_step_error_ns", tag), $sformatf("%.3f", worst_two_step_ns));
  endtask

  task automatic check_no_overflow(string tag);
    bit [31:0] value;
    for (int p = 0; p < NumPorts; p++) begin
      read_reg(port_reg(p, PortTsStatus), value);
      check(!value[8], $sformatf("%s: port %0d TS_STATUS %08h shows an overflow", tag, p, value));
    end
    read_reg(RegStatus, value);
    check(!value[StatusTsOverflow], $sformatf("%s: STATUS %08h shows TS_OVERFLOW", tag, value));
    check(two_step_dropped == 0, $sformatf(
          "%s: %0d two-step captures dropped", tag, two_step_dropped));
  endtask

  // Transfers back to back: the caller is at a rising edge
  task automatic read_now(int unsigned addr, output bit [31:0] data);
    logic [31:0] value;
    bit          err;
    u_apb.transfer(1'b0, ApbAddrWidth'(addr), 32'h0, 4'h0, value, err, 1'b1);
    data = value;
  endtask

  // One four-word completion read in 8 core cycles. A read that finds the
  // FIFO empty returns 0 in every word, even if a capture arrives meanwhile.
  int completion_empty_reads;

  task automatic completion_read(int p);
    bit [31:0] frame_id;
    bit [31:0] ns_word;
    bit [31:0] sec_low;
    bit [31:0] sec_high;
    read_now(port_reg(p, PortTsFrameId), frame_id);
    read_now(port_reg(p, PortTsNs), ns_word);
    read_now(port_reg(p, PortTsSecLo), sec_low);
    read_now(port_reg(p, PortTsSecHi), sec_high);
    if (frame_id == 0) begin
      completion_empty_reads++;
      ts_dropping[p] = 0;
      check(ns_word == 0 && sec_low == 0 && sec_high == 0, $sformatf(
            "completion read of port %0d found no capture but read %08h %08h %08h",
            p,
            ns_word,
            sec_low,
            sec_high
            ));
      return;
    end
    two_step_check(p, frame_id, ns_word, sec_low, sec_high);
  endtask

  // A host that reads port 1's completions with idle cycles between reads
  bit completion_reader_on;

  task automatic start_completion_reader(int idle_min, int idle_max);
    completion_reader_on = 1;
    fork
      begin
        @(posedge clk);
        while (completion_reader_on) begin
          completion_read(1);
          if (idle_max > 0) cycles(idle_min + int'($urandom % (idle_max - idle_min + 1)));
        end
      end
    join_none
  endtask

  task automatic stop_completion_reader();
    completion_reader_on = 0;
    cycles(40);
  endtask

  // Full load on every port, port 1 with every frame a two-step request (a
  // capture every 9.68 core cycles), and a host reading port 1 back to back
  // (every 8 cycles, idle) or every 12 cycles (over)
  task automatic completion_rate(string tag, int idle);
    int        dropped;
    bit [31:0] value;
    real       share;
    full_load();
    two_step_port_pct[1] = 100;
    bring_up(60.0, 40.0, 18);
    host_rdptr_hold = 1;
    ts_skip_unread = 1;
    start_completion_reader(idle, idle);
    traffic('1, 1);
    wait_ns(20_000.0);
    traffic('0, 0);
    wait_ns(3000.0);
    stop_completion_reader();
    ts_skip_unread = 0;
    host_rdptr_hold = 0;
    drain();
    read_reg(port_reg(1, PortTsStatus), value);
    figure($sformatf("%s.reads_after_drops", tag), $sformatf("%0d", ts_unread_skips));
    check(ts_unread_skips == 0 || value[8], $sformatf(
          "%s: %0d reads came after dropped captures, TS_STATUS %08h", tag, ts_unread_skips, value));
    read_reg(RegStatus, value);
    if (idle == 0) begin
      check(!value[StatusTsOverflow], $sformatf("%s: STATUS %08h shows TS_OVERFLOW", tag, value));
    end else begin
      check(value[StatusTsOverflow], $sformatf("%s: STATUS %08h without TS_OVERFLOW", tag, value));
      cycles(200);
      read_reg(RegStatus, value);
      check(value[StatusTsOverflow], $sformatf("%s: STATUS.TS_OVERFLOW did not stay set", tag));
    end
    empty_completion(1, tag, dropped);
    share = real'(two_step_dropped) / real'(two_step_dropped + two_step_reads);
    figure($sformatf("%s.read_every_cycles", tag), $sformatf("%0d", 8 + idle));
    figure($sformatf("%s.dropped_share", tag), $sformatf("%.3f", share));
    figure($sformatf("%s.empty_reads", tag), $sformatf("%0d", completion_empty_reads));
    if (idle == 0) begin
      check_no_overflow(tag);
    end else begin
      check(two_step_dropped > 0, $sformatf("%s: a slow host lost no capture", tag));
      check(share <= 1.0 - 9.68 / real'(8 + idle) + 0.05, $sformatf(
            "%s: %.1f%% of the captures dropped at one read every %0d cycles",
            tag,
            100.0 * share,
            8 + idle
            ));
      read_reg(port_reg(1, PortTsStatus), value);
      if (value[8]) write_reg(port_reg(1, PortTsStatus), 32'h100);
      read_reg(port_reg(1, PortTsStatus), value);
      check(!value[8], $sformatf("%s: port 1 overflow bit still set after its W1C", tag));
      clear_status(32'(1) << StatusTsOverflow);
      read_reg(RegStatus, value);
      check(!value[StatusTsOverflow], $sformatf("%s: TS_OVERFLOW still set after its W1C", tag));
    end
    check(two_step_reads > 500, $sformatf("%s: only %0d captures read", tag, two_step_reads));
    closing_checks(1, tag);
    report_figures(tag);
    report_completion(tag);
  endtask

  task automatic test_ts_rate_ok();
    completion_rate(build_tag("ts_rate_ok"), 0);
  endtask

  task automatic test_ts_rate_over();
    completion_rate("ts_rate_over", 4);
  endtask

  // Port 1 alone with captures at random times, and a host reading four
  // words back to back with 0 to 4 idle cycles between reads, so that
  // captures arrive in every cycle of a read. Every capture is read exactly
  // once and an empty read returns nothing.
  task automatic test_ts_read_race();
    string tag;
    int    dropped;
    tag = build_tag("ts_read_race");
    speculative_pct = 100;
    two_step_pct = 60;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = 0;
      gap_max[p] = 60;
    end
    bring_up();
    start_completion_reader(0, 4);
    traffic(4'b0010, 0);
    wait_ns(40_000.0);
    drain();
    stop_completion_reader();
    empty_completion(1, tag, dropped);
    check_no_overflow(tag);
    figure($sformatf("%s.empty_reads", tag), $sformatf("%0d", completion_empty_reads));
    check(two_step_reads > 200, $sformatf("%s: only %0d captures read", tag, two_step_reads));
    check(completion_empty_reads > 200, $sformatf(
          "%s: only %0d reads found the FIFO empty", tag, completion_empty_reads));
    closing_checks(1, tag);
    report_figures(tag);
    report_completion(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  // A driver disables a port, writes new latencies and enables it again,
  // once with the port's clock stopped and once with the port in reset.
  // Every later stamp is checked against the new latencies.
  task automatic rewrite_compensation(int p, real egress_ns, real ingress_ns);
    write_reg(port_reg(p, PortCtrl), 0);
    write_reg(port_reg(p, PortEgress), $rtoi(egress_ns * 256.0 + 0.5));
    write_reg(port_reg(p, PortIngress), $rtoi(ingress_ns * 256.0 + 0.5));
    write_reg(port_reg(p, PortCtrl), 1);
  endtask

  task automatic test_comp_rewrite();
    string     tag;
    realtime   out_t;
    realtime   acquired_t;
    int        checked_before [NumPorts];
    int        rx_before;
    bit [31:0] value;
    tag = build_tag("comp_rewrite");
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    set_rx_ptp(4, 10, 0);
    bring_up(60.0, 40.0);
    traffic('1, 1);
    wait_ns(4000.0);

    // Port 1 with its clock stopped
    @(posedge port_clk[1]);
    run_port_clock(1, 0);
    out_t = $realtime;
    port_locked[1] = 0;
    wait_ns(500.0);
    rewrite_compensation(1, 92.5, 23.25);
    wait_ns(500.0);
    run_port_clock(1, 1);

    // The settings cross in the port clock, so they take effect only once the
    // clock runs, and until then the port keeps the enable it had at the stop.
    // Release is held meanwhile for the bound, which the outage tests judge.
    sb.enabled_before[1] = 1'b1;
    sb.enabled_at[1] = $realtime;
    allow_loss(-1, out_t, $realtime);
    wait_acquired(1, acquired_t);
    wait_locked(4'b0010, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    allow_loss(1, out_t - SkidWindowNs, $realtime + 500.0);

    // Port 2 in reset
    port_rst_n[2] = 1'b0;
    out_t = $realtime;
    port_locked[2] = 0;
    wait_ns(200.0);
    rewrite_compensation(2, 17.75, 71.0);
    wait_ns(200.0);
    port_rst_n[2] = 1'b1;
    wait_acquired(2, acquired_t);
    wait_locked(4'b0100, 300.0);
    wait_included(has_rx ? 8'hFF : 8'h55);
    allow_loss(2, out_t - SkidWindowNs, $realtime + 500.0);

    for (int p = 0; p < NumPorts; p++) checked_before[p] = sb.port_checked[p];
    rx_before = ptp.rx_stamps_checked;
    wait_ns(8000.0);
    drain();
    for (int p = 1; p <= 2; p++) begin
      read_reg(port_reg(p, PortEgress), value);
      read_reg(port_reg(p, PortIngress), value);
      figure($sformatf("%s.port%0d_stamps_after", tag, p), $sformatf(
             "%0d", sb.port_checked[p] - checked_before[p]));
      check(sb.port_checked[p] - checked_before[p] > 50, $sformatf(
            "%s: only %0d locked stamps of port %0d checked after the rewrite",
            tag,
            sb.port_checked[p] - checked_before[p],
            p
            ));
    end
    figure($sformatf("%s.rx_stamps_after", tag), $sformatf("%0d", ptp.rx_stamps_checked - rx_before
           ));
    check(!has_rx || ptp.rx_stamps_checked - rx_before > 50, $sformatf(
          "%s: no RX sideband checked after the rewrite", tag));
    check_running_ports(tag);
    closing_checks(0, tag);
    report_figures(tag);
    report_rx(tag);
  endtask

  // A driver disables port 1 and enables it again while its clock is stopped,
  // at four phases against its frames. The port keeps its enable through the
  // restart, so every frame, decision and RX event it takes afterwards must be
  // logged or counted. A last stop leaves the port disabled.
  task automatic test_enable_stopped();
    string   tag;
    realtime out_t;
    realtime acquired_t;
    int      checked_before;
    tag = build_tag("enable_stopped");
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    set_rx_ptp(4, 10, 0);
    bring_up(60.0, 40.0);
    traffic('1, 1);
    wait_ns(4000.0);

    for (int round = 0; round < 4; round++) begin
      @(posedge port_clk[1]);
      wait_ns(0.7 * round);
      run_port_clock(1, 0);
      out_t = $realtime;
      port_locked[1] = 0;
      wait_ns(300.0);
      write_reg(port_reg(1, PortCtrl), 0);
      write_reg(port_reg(1, PortCtrl), 1);
      wait_ns(300.0);
      run_port_clock(1, 1);
      sb.enabled_before[1] = 1'b1;
      sb.enabled_at[1] = $realtime;
      allow_loss(-1, out_t, $realtime);
      wait_acquired(1, acquired_t);
      wait_included(has_rx ? 8'hFF : 8'h55);
      allow_loss(1, out_t - SkidWindowNs, $realtime + 500.0);
      wait_ns(2000.0);
    end

    // The port must take a disable written while its clock was stopped within
    // 10 port and 8 core cycles of its first edge, and take no event after
    // that. One more port cycle covers the first edge and one the sampling.
    @(posedge port_clk[1]);
    run_port_clock(1, 0);
    out_t = $realtime;
    port_locked[1] = 0;
    wait_ns(300.0);
    write_reg(port_reg(1, PortCtrl), 1);
    write_reg(port_reg(1, PortCtrl), 0);
    wait_ns(300.0);
    run_port_clock(1, 1);
    sb.enabled_before[1] = 1'b1;
    sb.enabled_at[1] = $realtime;
    sb.enable_earliest[1] = 0.0;
    sb.enable_latest[1] = 12 * EnablePortNs + 8 * EnableCoreNs + 0.1;
    allow_loss(-1, out_t, $realtime);
    wait_ns(1000.0);
    write_reg(port_reg(1, PortCtrl), 1);
    wait_acquired(1, acquired_t);
    wait_included(has_rx ? 8'hFF : 8'h55);
    allow_loss(1, out_t - SkidWindowNs, $realtime + 500.0);
    wait_locked(4'b0010, 300.0);

    checked_before = sb.port_checked[1];
    wait_ns(4000.0);
    drain();
    figure($sformatf("%s.port1_stamps_after", tag), $sformatf(
           "%0d", sb.port_checked[1] - checked_before));
    check(sb.port_checked[1] - checked_before > 50, $sformatf(
          "%s: only %0d stamps of port 1 checked after the last restart", tag,
          sb.port_checked[1] - checked_before));
    check_running_ports(tag);
    closing_checks(0, tag);
    report_figures(tag);
  endtask

  // Latency of PORT_CTRL.enable: Syncs back to back on port 0 and RX event
  // messages on every other frame. A frame is stamped (Sync rewritten,
  // sideband valid) or not, and the change must come once, within the bound,
  // after the write.
  // A SOF in a port cycle that begins 8 core and 4 port cycles after the
  // write is stamped under the new setting
  localparam real EnableBoundNs = 8 * 2.778 + 4 * 2.56 + 2.56;

  task automatic enable_edge(string tag, realtime written, bit enable, bit rx_side);
    realtime last_old;
    realtime first_new;
    int      after_change;
    int      frames;
    last_old = -1.0;
    first_new = -1.0;
    after_change = 0;
    frames = 0;
    if (!rx_side) begin
      foreach (ptp.tx_frames[i]) begin
        tb_ptp_tx_t entry;
        entry = ptp.tx_frames[i];
        if (entry.port != 0 || !entry.sync_frame) continue;
        if (entry.sof.t < written - 1000.0 || entry.sof.t > written + 1000.0) continue;
        frames++;
        if (entry.changed == enable) begin
          if (first_new < 0) first_new = entry.sof.t;
        end else begin
          last_old = entry.sof.t;
          if (first_new >= 0) after_change++;
        end
      end
    end else begin
      foreach (ptp.rx_frames[i]) begin
        if (ptp.rx_frames[i].port != 0 || !ptp.rx_frames[i].info.rx_event) continue;
        if (ptp.rx_frames[i].t < written - 1000.0 || ptp.rx_frames[i].t > written + 1000.0)
          continue;
        frames++;
        if (ptp.rx_frames[i].stamp_seen == enable) begin
          if (first_new < 0) first_new = ptp.rx_frames[i].t;
        end else begin
          last_old = ptp.rx_frames[i].t;
          if (first_new >= 0) after_change++;
        end
      end
    end
    figure($sformatf("%s.frames", tag), $sformatf("%0d", frames));
    figure($sformatf("%s.last_old_ns", tag), $sformatf("%.1f", last_old - written));
    figure($sformatf("%s.first_new_ns", tag), $sformatf("%.1f", first_new - written));
    check(first_new >= 0 && last_old >= 0, $sformatf(
          "%s: no change of stamping around the write", tag));
    check(after_change == 0, $sformatf(
          "%s: %0d frames went back to the old state after the change", tag, after_change));
    check(first_new >= written, $sformatf(
          "%s: a frame %.1f ns before the write already changed", tag, written - first_new));
    check(last_old - written <= EnableBoundNs, $sformatf(
          "%s: a frame %.1f ns after the write is still in the old state, bound %.1f ns",
          tag,
          last_old - written,
          EnableBoundNs
          ));
  endtask

  task automatic test_enable_latency();
    string   tag;
    realtime off_t;
    realtime on_t;
    tag = "enable_latency";
    sync_traffic();
    sync_encap = 0;
    set_rx_ptp(2, 0, 1);
    bring_up();
    traffic('1, 1);
    wait_ns(3000.0);
    write_reg(port_reg(0, PortCtrl), 0);
    off_t = sb.enabled_at[0];
    wait_ns(3000.0);
    write_reg(port_reg(0, PortCtrl), 1);
    on_t = sb.enabled_at[0];
    wait_ns(3000.0);
    drain();
    enable_edge({tag, ".tx_off"}, off_t, 0, 0);
    enable_edge({tag, ".tx_on"}, on_t, 1, 0);
    if (has_rx) begin
      enable_edge({tag, ".rx_off"}, off_t, 0, 1);
      enable_edge({tag, ".rx_on"}, on_t, 1, 1);
    end
    closing_checks(0, tag);
    ptp.check_pcap(pcap_path());
    report_figures(tag);
    report_one_step(tag);
  endtask

  initial begin
    wait (test_started);
    if (test_name == "stop_lossless") begin
      test_stop_lossless();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "stop_restart") begin
      test_stop_restart();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "pause_short") begin
      test_pause_short();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "clock_bursty") begin
      test_clock_bursty();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "stop_step") begin
      test_stop_step();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "sync_core_reset") begin
      test_sync_core_reset();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "sync_port_reset") begin
      test_sync_port_reset();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "rx_reset_edges") begin
      test_rx_reset_edges();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "ts_rate_ok") begin
      test_ts_rate_ok();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "ts_rate_over") begin
      test_ts_rate_over();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "ts_read_race") begin
      test_ts_read_race();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "comp_rewrite") begin
      test_comp_rewrite();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "enable_stopped") begin
      test_enable_stopped();
      test_finished = 1;
    end
  end

`ifndef ELT_GATE_LEVEL
  initial begin
    wait (test_started);
    if (test_name == "core_reset_state") begin
      test_core_reset_state();
      test_finished = 1;
    end
  end
`endif

  initial begin
    wait (test_started);
    if (test_name == "enable_latency") begin
      test_enable_latency();
      test_finished = 1;
    end
  end
