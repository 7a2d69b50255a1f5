// Lock flag after a clock restart, slew reversals, replacements and nested ends, seconds wrap

  function automatic bit time_edges_test(string name);
    return name inside {"lock_restart", "slew_reversals_up", "slew_reversals_down",
                          "slew_reversals_minimal", "slew_replace_run", "slew_replace_lead",
                          "slew_replace_nested", "slew_reversals_nested",
                          "slew_reversals_nested_down", "slew_train_up", "slew_train_down",
                          "slew_train_minimal", "slew_train_extended", "sec_wrap"};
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
  // port oscillator 100 ppm the other way, TX at line rate on every port
  task automatic slew_reversals_start(string tag, int sign);
    bit [31:0] word;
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
  endtask

  // Last slew in FREQ_ADJ's direction, then the lock and stamp checks
  task automatic slew_reversals_end(string tag, int sign, int last_ns);
    bit [31:0] value;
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

  // Each slew is replaced at a random point of its run by one of the
  // opposite sign, and the last by a slew in FREQ_ADJ's direction.
  task automatic test_slew_reversals(string tag, int sign, int reversals, int last_ns);
    slew_reversals_start(tag, sign);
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
    slew_reversals_end(tag, sign, last_ns);
  endtask

  // ---------------------------------------------------------------------------
  // Slews replaced in their run or lead, and a nested replacement
  // ---------------------------------------------------------------------------

  typedef enum int {
    SlewCaseRun,
    SlewCaseLead,
    SlewCaseNested
  } slew_case_e;

  localparam int SlewReplaceRate = 500;
  localparam int SlewReplaceNs = 40;
  localparam int SlewFirstWrite = 48;
  localparam int SlewReadSpacing = 8;
  localparam int SlewTailCycles = 800;
  localparam int SlewLeadLength = 256;
  localparam int SlewReachBound = 356;
  localparam int SlewReadyBound = 100;

  // Slack on the 256 cycles a replaced slew keeps its extra, for where the
  // design counts "from the write on"
  localparam int SlewKeptSlack = 4;

  localparam real CorePeriodNs = 1000.0 / CoreMhz;

  // One access that starts at the current core edge
  task automatic slew_access(bit write, int unsigned addr, bit [31:0] wdata,
                             output bit [31:0] rdata);
    logic [31:0] data;
    bit          err;
    u_apb.transfer(write, ApbAddrWidth'(addr), wdata, write ? 4'hF : 4'h0, data, err, 1'b1);
    rdata = data;
  endtask

  // TIME_NS, TIME_FRAC and TIME_SEC_LO back to back from the current edge P.
  // The read returns the PHC time of edge P + 1, which holds every increment
  // up to and including the one at edge P.
  task automatic slew_time_read(output tb_time_t seen);
    bit [31:0] ns_word;
    bit [31:0] frac;
    bit [31:0] sec_low;
    slew_access(1'b0, RegTimeNs, 32'h0, ns_word);
    slew_access(1'b0, RegTimeFrac, 32'h0, frac);
    slew_access(1'b0, RegTimeSecLo, 32'h0, sec_low);
    seen = tb_make(longint'(sec_low), ns_word[29:0], frac);
  endtask

  function automatic longint slew_nf(tb_time_t difference);
    return difference.sec * NfPerSec + difference.nf;
  endfunction

  function automatic int slew_ceil_read(int target);
    return (target + SlewReadSpacing - 1) / SlewReadSpacing;
  endfunction

  // First write +40 ns, the replacing write first_gap cycles later, and in
  // the nested case a third write of +40 ns nested_gap cycles after that.
  // The PHC is read every 8 cycles, and the time each read shows beyond
  // the addend alone is counted in cycles of the 500 ppm extra. Edges are
  // counted from the first read, and every write completes on a read edge.
  task automatic slew_replace_round(string tag, int round, slew_case_e kind, int first_gap,
                                    int nested_gap);
    int          write_edge  [$];
    int          write_value [$];
    longint      extra_nf    [$];
    int          count       [$];
    tb_time_t    seen;
    tb_time_t    origin;
    bit   [31:0] value;
    realtime     start_t;
    longint      unit;
    string       name;
    int          at;
    int          next;
    int          last_edge;
    int          replace_edge;
    int          nested_edge;
    int          replace_read;
    int          rise;
    int          peak;
    int          kept;
    int          found;
    int          sign;
    int          bad;

    name = $sformatf("%s round %0d", tag, round + 1);
    check(first_gap % SlewReadSpacing == 0 && nested_gap % SlewReadSpacing == 0, $sformatf(
          "%s: write gaps %0d and %0d are off the read grid", name, first_gap, nested_gap));
    replace_edge = SlewFirstWrite + first_gap;
    nested_edge = replace_edge + nested_gap;
    write_edge.push_back(SlewFirstWrite);
    write_value.push_back(SlewReplaceNs);
    write_edge.push_back(replace_edge);
    write_value.push_back(-SlewReplaceNs);
    if (kind == SlewCaseNested) begin
      write_edge.push_back(nested_edge);
      write_value.push_back(SlewReplaceNs);
    end
    last_edge = write_edge[write_edge.size()-1] + SlewTailCycles;
    unit = AddendNominal * SlewReplaceRate / 1_000_000;

    // Reads on the 8-cycle grid, each write in the two cycles before a read
    @(posedge clk);
    start_t = $realtime;
    at = 0;
    next = 0;
    while (at <= last_edge) begin
      slew_time_read(seen);
      if (at == 0) origin = seen;
      extra_nf.push_back(slew_nf(tb_sub(seen, origin)) - longint'(at) * AddendNominal);
      if (next < write_edge.size() && write_edge[next] == at + SlewReadSpacing) begin
        slew_access(1'b1, RegSlewOffset, 32'(write_value[next]), value);
        next++;
      end else begin
        cycles(2);
      end
      at += SlewReadSpacing;
    end
    check($rtoi(($realtime - start_t) / CorePeriodNs + 0.5) == at, $sformatf(
          "%s: %0d core edges counted, %.1f passed", name, at, ($realtime - start_t) / CorePeriodNs
          ));

    // Extra in whole cycles of the 500 ppm extra
    bad = 0;
    foreach (extra_nf[k]) begin
      longint rest;
      count.push_back(int'((extra_nf[k] + (extra_nf[k] >= 0 ? unit / 2 : -unit / 2)) / unit));
      rest = extra_nf[k] - longint'(count[k]) * unit;
      if ((rest < 0 ? -rest : rest) > longint'(count[k] < 0 ? -count[k] : count[k]) + 8) begin
        if (bad == 0)
          check(0, $sformatf(
                "%s: time at edge %0d is %0d/2^32 ns past the addend alone, not a whole number of 500 ppm extras (%0d/2^32 ns)",
                name,
                k * SlewReadSpacing,
                extra_nf[k],
                unit
                ));
        bad++;
      end
    end
    if (trace_stamps)
      foreach (count[k]) $display("SLEWREAD %s edge %0d extras %0d", name, k * SlewReadSpacing, count[k]);

    // Nothing before the first slew's lead has passed
    found = -1;
    for (int k = 0; k * SlewReadSpacing < SlewFirstWrite + SlewLeadLength &&
         k * SlewReadSpacing <= replace_edge; k++)
      if (found < 0 && count[k] != 0) found = k;
    check(found < 0, $sformatf(
          "%s: %0d cycles of extra in time %0d cycles after the first write, inside its 256-cycle lead",
          name, found < 0 ? 0 : count[found], found * SlewReadSpacing - SlewFirstWrite));

    // The first slew in its run when it is replaced there
    if (kind != SlewCaseLead) begin
      found = -1;
      foreach (count[k]) if (found < 0 && count[k] > 0) found = k;
      check(count[slew_ceil_read(SlewFirstWrite + SlewReachBound)] > 0, $sformatf(
            "%s: the first slew's extra is not in the time read %0d cycles after its write",
            name, slew_ceil_read(SlewFirstWrite + SlewReachBound) * SlewReadSpacing - SlewFirstWrite));
      if (found > 0)
        figure($sformatf("%s.round%0d_first_from", tag, round + 1), $sformatf(
               "%0d", found * SlewReadSpacing - count[found] + 1 - SlewFirstWrite));
      for (int k = slew_ceil_read(SlewFirstWrite + SlewReachBound) + 1;
           k * SlewReadSpacing <= replace_edge; k++)
        check(count[k] - count[k-1] == SlewReadSpacing, $sformatf(
              "%s: %0d cycles of extra in the 8 cycles before edge %0d of the first slew's run",
              name, count[k] - count[k-1], k * SlewReadSpacing));
    end

    // The replaced slew's extra after the replacing write E, until it stops.
    // Replaced in its lead, it reaches time only after E.
    replace_read = replace_edge / SlewReadSpacing;
    rise = replace_read;
    if (kind == SlewCaseLead)
      while (rise + 1 < count.size() && count[rise+1] == count[rise]) rise++;
    peak = rise;
    while (peak + 1 < count.size() && count[peak+1] > count[peak]) peak++;
    kept = count[peak] - count[replace_read];
    figure($sformatf("%s.round%0d_kept_cycles", tag, round + 1), $sformatf("%0d", kept));
    if (kind == SlewCaseLead) begin
      int kept_from;
      check(kept >= first_gap - SlewReadyBound - SlewKeptSlack && kept <= first_gap + SlewKeptSlack,
            $sformatf(
            "%s: time kept the replaced slew's extra for %0d cycles after E, the ports had it for %0d to %0d",
            name,
            kept,
            first_gap - SlewReadyBound,
            first_gap - 1
            ));
      if (kept > 0) begin
        kept_from = (rise + 1) * SlewReadSpacing - (count[rise+1] - count[rise]) + 1;
        figure($sformatf("%s.round%0d_first_from", tag, round + 1), $sformatf(
               "%0d", kept_from - SlewFirstWrite));
        check(kept_from >= SlewFirstWrite + SlewLeadLength + 1 - SlewKeptSlack &&
              kept_from <= SlewFirstWrite + SlewReachBound + SlewKeptSlack, $sformatf(
              "%s: time took the first slew's extra from %0d cycles after its write, expected %0d to %0d",
              name,
              kept_from - SlewFirstWrite,
              SlewLeadLength + 1,
              SlewReachBound
              ));
        check(kept_from + kept >= replace_edge + SlewLeadLength - SlewKeptSlack &&
              kept_from + kept <= replace_edge + SlewLeadLength + SlewKeptSlack, $sformatf(
              "%s: time took the replaced slew's extra until E+%0d, expected E+%0d",
              name,
              kept_from + kept - replace_edge,
              SlewLeadLength
              ));
      end
    end else begin
      check(kept >= SlewLeadLength - SlewKeptSlack && kept <= SlewLeadLength + SlewKeptSlack,
            $sformatf(
            "%s: time kept the replaced slew's extra for %0d cycles after E, expected 256",
            name,
            kept
            ));
    end
    for (int k = rise + 2; k < peak; k++)
      check(count[k] - count[k-1] == SlewReadSpacing, $sformatf(
            "%s: %0d cycles of the replaced slew's extra in the 8 cycles before E+%0d",
            name, count[k] - count[k-1], k * SlewReadSpacing - replace_edge));

    // The new slew, or in the nested case the third
    if (kind != SlewCaseNested) begin
      int bound_read;
      found = -1;
      for (int k = peak + 1; k < count.size(); k++)
        if (found < 0 && count[k] > count[k-1]) found = k;
      check(found < 0, $sformatf(
            "%s: time took a positive extra again in the 8 cycles before E+%0d",
            name, found * SlewReadSpacing - replace_edge));
      found = -1;
      for (int k = peak + 1; k < count.size(); k++)
        if (found < 0 && count[k] < count[peak]) found = k;
      bound_read = slew_ceil_read(replace_edge + SlewReachBound);
      check(count[bound_read] < count[peak], $sformatf(
            "%s: the new slew's extra is not in the time read at E+%0d (%s), the specification's bound is E+%0d",
            name,
            bound_read * SlewReadSpacing - replace_edge,
            found < 0 ? "never seen" : $sformatf(
                "first seen at E+%0d, from about E+%0d",
                found * SlewReadSpacing - replace_edge,
                found * SlewReadSpacing - (count[peak] - count[found]) + 1 - replace_edge
            ),
            SlewReachBound
            ));
      if (found > 0)
        figure($sformatf("%s.round%0d_new_from", tag, round + 1), $sformatf(
               "%0d", found * SlewReadSpacing - (count[peak] - count[found]) + 1 - replace_edge));
      sign = -1;
    end else begin
      int bound_read;
      int low;
      int taken;
      int second_from;
      int second_end;

      // The second slew after the first's ending, 256 cycles after the ports
      // had it and for as many cycles as they had it
      found = -1;
      for (int k = peak + 1; k < count.size(); k++)
        if (found < 0 && count[k] < count[k-1]) found = k;
      check(found > 0, $sformatf("%s: time never took the second slew's extra", name));
      low = (found > 0) ? found : peak;
      while (low + 1 < count.size() && count[low+1] < count[low]) low++;
      taken = count[peak] - count[low];
      figure($sformatf("%s.round%0d_second_cycles", tag, round + 1), $sformatf("%0d", taken));
      if (found > 0) begin
        second_from = found * SlewReadSpacing - (count[found-1] - count[found]) + 1;
        second_end = second_from + taken;
        figure($sformatf("%s.round%0d_second_from", tag, round + 1), $sformatf(
               "%0d", second_from - replace_edge));
        check(taken >= nested_gap - SlewReadyBound - SlewKeptSlack &&
              taken <= nested_gap + SlewKeptSlack, $sformatf(
              "%s: time took the second slew's extra for %0d cycles, the ports had it for %0d to %0d",
              name,
              taken,
              nested_gap - SlewReadyBound,
              nested_gap - 1
              ));
        check(second_from >= replace_edge + SlewLeadLength + 1 - SlewKeptSlack &&
              second_from <= replace_edge + SlewReachBound + SlewKeptSlack, $sformatf(
              "%s: time took the second slew's extra from E+%0d, expected E+%0d to E+%0d",
              name,
              second_from - replace_edge,
              SlewLeadLength + 1,
              SlewReachBound
              ));
        check(second_end >= nested_edge + SlewLeadLength - SlewKeptSlack &&
              second_end <= nested_edge + SlewLeadLength + SlewKeptSlack, $sformatf(
              "%s: time took the second slew's extra until E3+%0d, expected E3+%0d",
              name,
              second_end - nested_edge,
              SlewLeadLength
              ));
        for (int k = found + 1; k < low; k++)
          check(count[k] - count[k-1] == -SlewReadSpacing, $sformatf(
                "%s: %0d cycles of the second slew's extra in the 8 cycles before E+%0d",
                name, count[k-1] - count[k], k * SlewReadSpacing - replace_edge));
      end

      // Then the third, and no more of the second
      found = -1;
      for (int k = low + 1; k < count.size(); k++)
        if (found < 0 && count[k] < count[low]) found = k;
      check(found < 0, $sformatf(
            "%s: time took a negative extra again in the 8 cycles before E3+%0d",
            name, found * SlewReadSpacing - nested_edge));
      found = -1;
      for (int k = low + 1; k < count.size(); k++)
        if (found < 0 && count[k] > count[low]) found = k;
      bound_read = slew_ceil_read(nested_edge + SlewReachBound);
      check(count[bound_read] > count[low], $sformatf(
            "%s: the third slew's extra is not in the time read at E3+%0d (%s), the specification's bound is E3+%0d",
            name,
            bound_read * SlewReadSpacing - nested_edge,
            found < 0 ? "never seen" : $sformatf(
                "first seen at E3+%0d, from about E3+%0d",
                found * SlewReadSpacing - nested_edge,
                found * SlewReadSpacing - (count[found] - count[low]) + 1 - nested_edge
            ),
            SlewReachBound
            ));
      if (found > 0)
        figure($sformatf("%s.round%0d_third_from", tag, round + 1), $sformatf(
               "%0d", found * SlewReadSpacing - (count[found] - count[low]) + 1 - nested_edge));
      sign = 1;
    end

    // The last slew runs at 500 ppm to the end
    for (int k = count.size() - 20; k < count.size(); k++)
      check(count[k] - count[k-1] == sign * SlewReadSpacing, $sformatf(
            "%s: %0d cycles of extra in the last slew's run, 8 cycles before E+%0d",
            name, count[k] - count[k-1], k * SlewReadSpacing - replace_edge));

    // A zero write ends the last slew the same way, and the bit stays set meanwhile
    write_reg(RegSlewOffset, 32'h0);
    cycles(100);
    read_reg(RegPhcStatus, value);
    check(value[SlewStatusBit], $sformatf(
          "%s: PHC_STATUS %08h while the slew ended by a zero write still runs", name, value));
    cycles(900);
    read_reg(RegPhcStatus, value);
    check(!value[SlewStatusBit] && !phc.slew_active(), $sformatf(
          "%s: PHC_STATUS %08h 1,000 cycles after a zero write, model slew active %0b",
          name, value, phc.slew_active()));
    check_time_read();
  endtask

  task automatic test_slew_replace(string tag, slew_case_e kind);
    reset_all();
    time_write(64'd1000, 32'd250_000_000);
    wait_step_done();
    calibrate_time();
    check_time_read();
    write_reg(RegSlewRate, SlewReplaceRate);
    cycles(200);
    for (int round = 0; round < 3; round++) begin
      case (kind)
        SlewCaseRun: slew_replace_round(tag, round, kind, 1192 + 8 * round, 0);
        SlewCaseLead: slew_replace_round(tag, round, kind, 192 + 8 * round, 0);
        default: slew_replace_round(tag, round, kind, 1200, 152 + 48 * round);
      endcase
    end
    figure($sformatf("%s.worst_time_read_ns", tag), $sformatf("%.3f", worst_time_read_ns));
  endtask

  // ---------------------------------------------------------------------------
  // Slew reversals with nested ends
  // ---------------------------------------------------------------------------

  localparam int SlewNestedGapMin = 100;
  localparam int SlewNestedGapMax = 250;

  // A write issued at a core edge completes three edges later
  localparam int SlewWriteCycles = 3;

  // The slew_reversals setting, where the given number of replacements are
  // followed 100 to 250 cycles later by a write of the replaced slew's sign.
  // Time is then still taking the replaced slew's extra and the ports already
  // have the replacing slew's, so the replacing slew is ended in its lead and
  // time takes both, one after the other, before the third.
  task automatic test_slew_reversals_nested(string tag, int sign, int reversals, int nests,
                                            int last_ns);
    bit      nested       [int];
    int      order        [$];
    int      nested_positive;
    int      nested_negative;
    int      running;
    int      made;
    int      gap_low;
    int      gap_high;
    int      tries;

    // Which replacements are nested, with replacing slews of both signs
    for (int k = 1; k < reversals; k++) order.push_back(k);
    tries = 0;
    do begin
      order.shuffle();
      nested.delete();
      for (int i = 0; i < nests && i < order.size(); i++) nested[order[i]] = 1;
      nested_positive = 0;
      nested_negative = 0;
      running = sign;
      for (int k = 1; k < reversals; k++) begin
        if (!nested.exists(k)) running = -running;
        else if (running > 0) nested_negative++;
        else nested_positive++;
      end
      tries++;
    end while ((nested_positive < nests / 4 || nested_negative < nests / 4) && tries < 100);
    check(nested_positive >= nests / 4 && nested_negative >= nests / 4, $sformatf(
          "%s: no choice of %0d nested ends among %0d replacements covers slews of both signs", tag,
          nests, reversals - 1));

    slew_reversals_start(tag, sign);
    made = 0;
    gap_low = SlewNestedGapMax;
    gap_high = SlewNestedGapMin;
    running = 0;
    for (int k = 0; k < reversals; k++) begin
      int      offset_ns;
      real     run_ns;
      real     cut_ns;
      realtime written_t;
      offset_ns = $urandom_range(29, 10) * (running == 0 ? sign : -running);
      write_reg(RegSlewOffset, 32'(offset_ns));
      written_t = $realtime;

      // Third write while the replaced slew is still being ended
      if (nested.exists(k)) begin
        int gap;
        int seen_gap;
        int third_ns;
        gap = $urandom_range(SlewNestedGapMax, SlewNestedGapMin);
        third_ns = $urandom_range(29, 10) * running;
        cycles(gap - SlewWriteCycles);
        check(phc.ending_cycles() > SlewWriteCycles && phc.slew_in_ports(), $sformatf(
              "%s: slew %0d of %0d ns would not be ended in its lead by a write %0d cycles after it (model: replaced slew %0d cycles left, extra in the ports %0b)",
              tag, k + 1, offset_ns, gap, phc.ending_cycles(), phc.slew_in_ports()));
        write_reg(RegSlewOffset, 32'(third_ns));
        seen_gap = $rtoi(($realtime - written_t) / CorePeriodNs + 0.5);
        check(seen_gap >= SlewNestedGapMin && seen_gap <= SlewNestedGapMax, $sformatf(
              "%s: the third write completed %0d cycles after the replacing one", tag, seen_gap));
        if (trace_stamps)
          $display("SLEW %0d ns at %t, ended %0d cycles later by %0d ns", offset_ns, written_t,
                   seen_gap, third_ns);
        if (seen_gap < gap_low) gap_low = seen_gap;
        if (seen_gap > gap_high) gap_high = seen_gap;
        made++;
        offset_ns = third_ns;
        written_t = $realtime;
      end
      running = (offset_ns > 0) ? 1 : -1;

      // The running slew is replaced at a random point of its run
      run_ns = magnitude(real'(offset_ns)) * 1.0e6 / SlewReversalRate;
      cut_ns = run_ns * real'($urandom_range(90, 10)) / 100.0;
      if (trace_stamps)
        $display("SLEW %0d ns at %t, replaced after %.0f ns", offset_ns, written_t, cut_ns);
      wait_ns(cut_ns / 2.0);
      check_time_read();
      wait_ns(cut_ns - ($realtime - written_t));
    end
    check(made >= nests, $sformatf(
          "%s: %0d slews ended in their lead, %0d planned", tag, made, nests));
    figure($sformatf("%s.nested_ends", tag), $sformatf("%0d", made));
    figure($sformatf("%s.nested_positive", tag), $sformatf("%0d", nested_positive));
    figure($sformatf("%s.nested_negative", tag), $sformatf("%0d", nested_negative));
    figure($sformatf("%s.nested_gap_cycles", tag), $sformatf("%0d to %0d", gap_low, gap_high));
    slew_reversals_end(tag, sign, last_ns);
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
      "slew_replace_run": test_slew_replace("slew_replace_run", SlewCaseRun);
      "slew_replace_lead": test_slew_replace("slew_replace_lead", SlewCaseLead);
      "slew_replace_nested": test_slew_replace("slew_replace_nested", SlewCaseNested);
      "slew_reversals_nested": test_slew_reversals_nested("slew_reversals_nested", 1, 24, 18, 20);
      "slew_reversals_nested_down":
      test_slew_reversals_nested("slew_reversals_nested_down", -1, 24, 18, 20);
      "slew_train_up": test_slew_train("slew_train_up", 1);
      "slew_train_down": test_slew_train("slew_train_down", -1);
      "slew_train_minimal": test_slew_train("slew_train_minimal", 1);
      "slew_train_extended": test_slew_train("slew_train_extended", 1);
      "sec_wrap": test_sec_wrap();
      default: ;
    endcase
    if (time_edges_test(test_name)) test_finished = 1;
  end
