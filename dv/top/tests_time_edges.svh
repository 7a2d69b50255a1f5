// Lock flag after a clock restart, slew reversals at the rate bounds, 48-bit seconds wrap

  function automatic bit time_edges_test(string name);
    return name inside {"lock_restart", "slew_reversals_up", "slew_reversals_down",
                          "slew_reversals_minimal", "sec_wrap"};
  endfunction

  // ---------------------------------------------------------------------------
  // Lock flag after a clock restart
  // ---------------------------------------------------------------------------

  localparam int RestartPort = 1;
  localparam real RestartStopNs = 2200.0;
  localparam real RelockPollNs = 200.0;

  typedef struct {
    realtime sof_t;
    int      sof_edge;
    bit      locked;
  } restart_sideband_t;

  // Port 1 edges counted from a restart, with the TX and RX frame starts they
  // carried and every sideband that left on rx_client
  bit                restart_watch;
  int                restart_edges;
  int                restart_tx_sof_edge;
  int unsigned       restart_tx_frame;
  int                restart_rx_sof_edge;
  bit                restart_rx_open;
  realtime           restart_rx_sof_t;
  int                restart_rx_sof_index;
  restart_sideband_t restart_sidebands    [$];

  always @(posedge port_clk[RestartPort]) begin
    if (restart_watch) begin
      restart_edges++;
      if (restart_tx_sof_edge < 0 && tx_mac[RestartPort].tvalid && tx_mac_ready[RestartPort]) begin
        restart_tx_sof_edge = restart_edges;
        restart_tx_frame = tx_mac[RestartPort].tuser.frame_id;
      end
      if (restart_rx_sof_edge < 0 && rx_mac[RestartPort].tvalid &&
            g_port[RestartPort].u_rx_source.mac_first)
        restart_rx_sof_edge = restart_edges;
      if (rx_client[RestartPort].tvalid) begin
        if (!restart_rx_open) begin
          restart_rx_sof_t = $realtime;
          restart_rx_sof_index = restart_edges;
        end
        restart_rx_open = !rx_client[RestartPort].tlast;
        if (rx_client[RestartPort].tlast && rx_client[RestartPort].stamp.valid) begin
          restart_sideband_t entry;
          entry.sof_t = restart_rx_sof_t;
          entry.sof_edge = restart_rx_sof_index;
          entry.locked = rx_client[RestartPort].stamp.locked;
          restart_sidebands.push_back(entry);
        end
      end
    end
  end

  // Port 1 between frames in both directions: the MAC holds the next TX
  // frame's first beat with ready low, and the RX source is idle
  task automatic hold_restart_port();
    rx_on[RestartPort] = 0;
    @(posedge port_clk[RestartPort] iff (tx_mac[RestartPort].tvalid &&
                                           tx_mac_ready[RestartPort] && tx_mac[RestartPort].tlast));
    ready_low_pct[RestartPort] = 100;
    do begin
      @(posedge port_clk[RestartPort]);
      #0.1;
    end while (
        !(tx_mac[RestartPort].tvalid && !tx_mac_ready[RestartPort] &&
          !g_port[RestartPort].u_tx_sink.in_frame && g_port[RestartPort].u_tx_sink.ifg_left == 0 &&
          g_port[RestartPort].u_tx_sink.stall_left == 0 &&
          g_port[RestartPort].u_rx_source.frame_beats == 0 &&
          g_port[RestartPort].u_rx_source.gap_left == 0));
  endtask

  // One stop of 2.2 us, with a TX SOF and an RX first beat at the given edge
  // after the restart. Returns the restart time and when relock was seen.
  task automatic restart_round(string tag, int start_edge, output realtime restart_t,
                               output realtime relock_t, output int unsigned tx_frame);
    bit      [31:0] value;
    realtime        stop_t;
    realtime        limit;
    hold_restart_port();
    if (start_edge == 1) begin
      ready_low_pct[RestartPort] = 0;
      @(posedge port_clk[RestartPort]);
      #0.1;
    end
    run_port_clock(RestartPort, 0);
    stop_t = $realtime;
    wait_ns(RestartStopNs);
    read_reg(port_reg(RestartPort, PortStatus), value);
    port_locked[RestartPort] = 0;
    check(value[PortTimeoutBit] && !value[PortLockedBit], $sformatf(
          "%s: port %0d status %02h after its clock stopped for %.0f ns",
          tag,
          RestartPort,
          value[7:0],
          RestartStopNs
          ));

    // Frames placed against the restart
    rx_on[RestartPort] = 1;
    g_port[RestartPort].u_rx_source.first_beat_at(start_edge);
    if (start_edge == 2) ready_low_pct[RestartPort] = 0;
    restart_edges = 0;
    restart_tx_sof_edge = -1;
    restart_rx_sof_edge = -1;
    restart_rx_open = 0;
    restart_sidebands.delete();
    restart_watch = 1;
    run_port_clock(RestartPort, 1);
    restart_t = $realtime;
    if (start_edge == 3) begin
      @(posedge port_clk[RestartPort]);
      #0.1;
      ready_low_pct[RestartPort] = 0;
    end
    wait_ns(200.0);
    check(restart_tx_sof_edge == start_edge && restart_rx_sof_edge == start_edge, $sformatf(
          "%s: TX SOF at edge %0d and RX first beat at edge %0d after the restart, wanted %0d",
          tag,
          restart_tx_sof_edge,
          restart_rx_sof_edge,
          start_edge
          ));

    // Relock, seen to within a poll
    limit = $realtime + 300_000.0;
    do begin
      wait_ns(RelockPollNs);
      read_reg(port_reg(RestartPort, PortStatus), value);
    end while (!value[PortLockedBit] && $realtime < limit);
    check(value[PortLockedBit], $sformatf("%s: port %0d not locked again", tag, RestartPort));
    tx_frame = restart_tx_frame;
    relock_t = $realtime;
    port_locked[RestartPort] = 1;
    restart_watch = 0;
    allow_loss(RestartPort, stop_t - SkidWindowNs, relock_t + 20_000.0);
    figure($sformatf("%s.edge%0d_relock_us", tag, start_edge), $sformatf(
           "%.1f", (relock_t - restart_t) / 1000.0));

    // No sideband of a frame started before relock says locked
    begin
      int early;
      int flagged;
      early   = 0;
      flagged = 0;
      foreach (restart_sidebands[i]) begin
        if (restart_sidebands[i].sof_t > relock_t - RelockPollNs - 100.0) continue;
        early++;
        if (restart_sidebands[i].locked) begin
          if (flagged == 0)
            check(0, $sformatf(
                  "%s: RX frame with its first beat at edge %0d after the restart has a sideband flagged locked, before the port locked again",
                  tag,
                  restart_sidebands[i].sof_edge
                  ));
          flagged++;
        end
      end
      figure($sformatf("%s.edge%0d_sidebands_before_relock", tag, start_edge), $sformatf(
             "%0d", early));
      figure($sformatf("%s.edge%0d_flagged_locked", tag, start_edge), $sformatf("%0d", flagged));
      check(
          early > 0 && restart_sidebands.size() > 0 && restart_sidebands[0].sof_edge == start_edge,
          $sformatf("%s: no sideband for the frame started at edge %0d", tag, start_edge));
    end
    wait_included(8'hFF);
  endtask

  // Every port locked and included under load, port 1's clock stopped
  // for 2.2 us three times, with frames starting at the first, second and
  // third edge after each restart
  task automatic test_lock_restart();
    string              tag;
    realtime            restart_t[3];
    realtime            relock_t [3];
    int unsigned        tx_frame [3];
    bit          [31:0] value;
    tag = "lock_restart";
    full_load();
    set_rx_ptp(4, 0, 1);
    rx_udp = 0;
    bring_up(60.0, 40.0, 16);
    read_reg(RegPhcStatus, value);
    check(!value[4], $sformatf("%s: step outstanding before the stop", tag));
    rx_lock_checked[RestartPort] = 1;
    traffic('1, 1);
    wait_ns(5000.0);
    for (int start_edge = 1; start_edge <= 3; start_edge++) begin
      restart_round(tag, start_edge, restart_t[start_edge-1], relock_t[start_edge-1],
                    tx_frame[start_edge-1]);
      wait_ns(3000.0);
    end
    drain();

    // TX records of the port from the restart to relock, if logged, say unlocked
    index_log();
    for (int round = 0; round < 3; round++) begin
      int logged;
      int flagged;
      logged  = 0;
      flagged = 0;
      foreach (sb.events[i]) begin
        if (sb.events[i].port != RestartPort || !event_position.exists(i)) continue;
        if (sb.events[i].t < restart_t[round] ||
              sb.events[i].t > relock_t[round] - RelockPollNs - 100.0)
          continue;
        logged++;
        if (!sb.logged[event_position[i]].rec.unlocked) flagged++;
      end
      figure($sformatf("%s.edge%0d_tx_records_before_relock", tag, round + 1), $sformatf(
             "%0d", logged));

      // The SOF at the chosen edge is logged only if the port was back in the log
      begin
        longint k;
        k = sb.key(RestartPort, KindTxSof, tx_frame[round]);
        figure($sformatf("%s.edge%0d_tx_sof_logged", tag, round + 1), $sformatf(
               "%0d", sb.index_of.exists(k) && event_position.exists(sb.index_of[k])));
      end
      check(flagged == 0, $sformatf(
            "%s: %0d TX records of port %0d taken after restart %0d, before relock, are flagged locked",
            tag,
            flagged,
            RestartPort,
            round + 1
            ));
    end
    check_running_ports(tag);
    closing_checks(0, tag);
    report_figures(tag);
    report_rx(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Slew reversals at the rate bounds
  // ---------------------------------------------------------------------------

  localparam int SlewReversalRate = 500;
  localparam int SlewStatusBit = 5;

  // Addend base and FREQ_ADJ at their bounds in the direction given, every
  // port oscillator 100 ppm the other way, TX at line rate on every port.
  // Each slew is replaced at a random point of its run by one of the
  // opposite sign, and the last by a slew in FREQ_ADJ's direction.
  task automatic test_slew_reversals(string tag, int sign, int reversals, int last_ns);
    bit [31:0] word;
    bit [31:0] value;
    full_load();
    for (int p = 0; p < NumPorts; p++) set_port_clock(p, -sign * 100.0, 0.0);
    bring_up(60.0, 40.0, 16);
    clear_status(32'(1) << StatusPortUnlocked);
    trim_worst_anchor_ns = 0.0;

    set_rate_bounds(tag, sign, word);
    wait_ns(1000.0);
    follow_servo_word(word);
    wait_ns(FreqEdgeSettleNs);

    traffic('1, 0);
    wait_ns(5000.0);
    check_time_read();
    write_reg(RegSlewRate, SlewReversalRate);
    for (int k = 0; k < reversals; k++) begin
      int  offset_ns;
      real run_ns;
      real cut_ns;
      offset_ns = $urandom_range(29, 10) * ((k % 2 == 0) ? sign : -sign);
      run_ns = magnitude(real'(offset_ns)) * 1.0e6 / SlewReversalRate;
      cut_ns = run_ns * real'($urandom_range(95, 5)) / 100.0;
      if (trace_stamps) $display("SLEW %0d ns, replaced after %.0f ns", offset_ns, cut_ns);
      write_reg(RegSlewOffset, 32'(offset_ns));
      wait_ns(cut_ns);
    end
    write_reg(RegSlewOffset, 32'(sign * last_ns));
    for (int i = 0; i < 12; i++) begin
      wait_ns(5000.0);
      check_time_read();
      read_reg(RegPhcStatus, value);
      if (!value[SlewStatusBit]) break;
    end
    check(!value[SlewStatusBit], $sformatf("%s: last slew still active after 60 us", tag));
    wait_ns(5000.0);
    drain();
    check_edge_end(tag);
    figure($sformatf("%s.worst_time_read_ns", tag), $sformatf("%.3f", worst_time_read_ns));
  endtask

  // ---------------------------------------------------------------------------
  // 48-bit seconds wrap
  // ---------------------------------------------------------------------------

  localparam longint LastSecond = 64'h0000_FFFF_FFFF_FFFF;

  // A time write to 2^48 - 1 s and 999,990,000 ns, so the PHC wraps to 0 s
  // about 10 us later under TX and RX traffic
  task automatic test_sec_wrap();
    tb_time_t seen;
    tb_time_t expected;
    bit       valid;
    int       last_second;
    int       second_zero;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    set_rx_ptp(4, 20, 0);
    bring_up();
    traffic('1, 1);
    wait_ns(3000.0);
    time_write(LastSecond, 32'd999_990_000);
    wait_step_done();
    calibrate_time();
    read_time(seen, expected, valid);
    check(seen.sec == LastSecond, $sformatf("sec_wrap: PHC at %s after the time write", tb_str(seen)
          ));
    check_time_read();
    wait_ns(15_000.0);
    read_time(seen, expected, valid);
    check(seen.sec == 0, $sformatf("sec_wrap: PHC at %s after the wrap", tb_str(seen)));
    check_time_read();
    wait_ns(3000.0);
    drain();

    // Records on both sides of the wrap
    last_second = 0;
    second_zero = 0;
    foreach (sb.logged[j]) begin
      if (!(sb.logged[j].rec.kind inside {KindTxSof, KindCommit, KindAbort, KindRxPtp})) continue;
      if (sb.logged[j].rec.time_value.sec == LastSecond) last_second++;
      if (sb.logged[j].rec.time_value.sec == 0) second_zero++;
    end
    figure("sec_wrap.records_last_second", $sformatf("%0d", last_second));
    figure("sec_wrap.records_second_0", $sformatf("%0d", second_zero));
    check(last_second > 0 && second_zero > 0, $sformatf(
          "sec_wrap: %0d records in second 2^48 - 1 and %0d in second 0", last_second, second_zero
          ));
    closing_checks(1, "sec_wrap");
    check(ptp.rx_records > 0, "sec_wrap: no RX PTP record reached the host");
    report_figures("sec_wrap");
    report_rx("sec_wrap");
    figure("sec_wrap.worst_time_read_ns", $sformatf("%.3f", worst_time_read_ns));
  endtask

  initial begin
    wait (test_started);
    case (test_name)
      "lock_restart": test_lock_restart();
      "slew_reversals_up": test_slew_reversals("slew_reversals_up", 1, 24, 20);
      "slew_reversals_down": test_slew_reversals("slew_reversals_down", -1, 24, 20);
      "slew_reversals_minimal": test_slew_reversals("slew_reversals_minimal", 1, 8, 10);
      "sec_wrap": test_sec_wrap();
      default: ;
    endcase
    if (time_edges_test(test_name)) test_finished = 1;
  end
