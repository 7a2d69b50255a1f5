// SLEW_OFFSET probes at the rate bounds

  function automatic bit slew_probe_test(string name);
    return name inside {"slew_probe_edges_up", "slew_probe_edges_down", "slew_probe_marker_up",
                        "slew_probe_marker_down", "slew_probe_rates_up", "slew_probe_rates_down",
                        "slew_probe_freq_up", "slew_probe_freq_down", "slew_probe_long_up",
                        "slew_probe_long_down", "slew_probe_long_minimal",
                        "slew_probe_long_extended", "slew_probe_pace"};
  endfunction

  localparam int ProbeSlewNs = 300;
  localparam int ProbeRunIn = 600;
  localparam int ProbeTailGap = 400;
  localparam int ProbeStartEdges = 24;
  localparam int ProbeHoldEdges = 16;

  // Cycles of extra that time may take more or less than the model for each
  // slew ended while the ports may have it. The model gives the ports the
  // extra 82 cycles after the write and the design 85 to 100, counted from
  // the access phase. A frequency job before the extra is ready moves it by
  // up to a load and a computation.
  localparam int ProbeSlack = 20;
  localparam int ProbeFreqSlack = 200;
  localparam real ProbeReadNs = 0.02;

  // A ramp's steps may fall a few cycles from the model's, each step 32 ppm
  localparam real ProbeRampNs = 0.1;

  // Frequency job timing the model is moved onto: the first ramp step 83
  // cycles after the write, then the slew computation, as the model takes it
  localparam int ProbeLoadCycles = 83;
  localparam int ProbeReadyCycles = 82;

  // The model holds a remainder in 64 bits, so -2^31 ns is kept one unit
  // short of -2^63
  localparam longint ProbeLeftMin = -64'sh7FFF_FFFF_FFFF_FFFF;

  typedef struct {
    int          at;
    int unsigned addr;
    bit [31:0]   data;
  } probe_access_t;

  probe_access_t probe_plan            [$];
  realtime       probe_origin;
  int            probe_late;
  int            probe_off_grid;
  int            probe_groups;
  int            probe_ended;
  real           probe_tolerance_ns;
  int            probe_slack;
  real           probe_worst_ns;
  real           probe_worst_margin_ns;
  string         probe_worst_group;
  real           probe_drift_ns;
  real           probe_worst_anchor_ns;
  real           probe_last_ns;
  int            probe_restart_limit;
  bit            probe_model_restarted;
  int            probe_unlocked_groups;
  int            probe_exact_groups;
  longint        probe_slew_edge;
  longint        probe_slew_left;
  longint        probe_slew_step;
  longint        probe_freq_edge;
  bit            probe_hold_host;
  int            probe_gap_low;
  int            probe_gap_high;

  // The slave has no wait states outside reset
  int probe_wait_states;
  bit trace_plan = $test$plusargs("trace_plan");

  always @(posedge clk) begin
    if (rst_n && apb_req.psel && apb_req.penable && !apb_rsp.pready) begin
      if (probe_wait_states < 10)
        $display("PROBEWAIT %t: %s of %03h waits", $realtime, apb_req.pwrite ? "write" : "read",
                 apb_req.paddr);
      probe_wait_states++;
    end
  end

  // Core edges from the origin, called at an edge
  function automatic longint probe_edge();
    return longint'($rtoi(($realtime - probe_origin) / SlewCycleNs + 0.5));
  endfunction

  function automatic longint probe_step_now();
    return longint'($rtoi(real'(phc.addend_base) * real'(phc.slew_rate) * 1.0e-6));
  endfunction

  function automatic longint probe_abs(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // After each write: the slack for a slew it ends, and the model's slew
  // computation moved behind a frequency job
  function automatic void probe_note(int unsigned addr, longint cycle);
    if (addr == RegSlewOffset) begin
      longint gap;
      longint offset;
      gap = cycle - probe_slew_edge;
      if (probe_slew_left != 0 && gap > 80 &&
          gap <= probe_slew_left / probe_slew_step + SlewReadyMax + 2 * probe_slack) begin
        probe_tolerance_ns += real'(probe_slack) * real'(probe_slew_step) / NfPerNsReal;
        probe_ended++;
      end
      offset = longint'(int'(regs.mirror_of(RegSlewOffset))) * NfPerNs;
      if (offset < ProbeLeftMin && phc.slews.exists(phc.slew_newest)) begin
        phc.slews[phc.slew_newest].left = ProbeLeftMin;
        phc.slew_left = ProbeLeftMin;
        offset = ProbeLeftMin;
      end
      probe_slew_edge = cycle;
      probe_slew_left = probe_abs(offset);
      probe_slew_step = probe_step_now();
      if (probe_slew_step < 1) probe_slew_step = 1;
      if (phc.slew_computing >= 0 && cycle < probe_freq_edge + ProbeLoadCycles)
        phc.slew_compute_wait = int'(probe_freq_edge + ProbeLoadCycles + ProbeReadyCycles - cycle);
    end else if (addr == RegFreqAdj || addr == RegAddendInt) begin
      probe_freq_edge = cycle;
      if (phc.slew_computing >= 0 && cycle - probe_slew_edge < probe_restart_limit) begin
        phc.slew_compute_wait = ProbeLoadCycles + ProbeReadyCycles;
        probe_model_restarted = 1;
      end
    end
  endfunction

  // Pointer writes released, and the pointer the host consumed while they
  // were held written at once. The host writes it only once it consumes
  // more, and with the ring full it would wait for ever.
  task automatic probe_release_host();
    host_rdptr_hold = 0;
    write_reg(RegRingRdptr, host_rdptr);
  endtask

  // One write completing at the given edge. Pointer writes of the host are
  // held back just before it, so that the bus is free.
  task automatic probe_write_at(longint cycle, int unsigned addr, bit [31:0] data);
    longint done;
    if (probe_edge() > cycle - SlewApbCycles) probe_late++;
    while (probe_edge() < cycle - ProbeHoldEdges) @(posedge clk);
    host_rdptr_hold = 1;
    while (probe_edge() < cycle - SlewApbCycles) @(posedge clk);
    write_reg(addr, data);
    done = probe_edge();
    probe_note(addr, done);
    if (!probe_hold_host) probe_release_host();
    if (done != cycle) begin
      if (probe_off_grid < 5)
        $display("PROBEGRID write of %03h due at edge %0d completed at %0d", addr, cycle, done);
      probe_off_grid++;
    end
  endtask

  function automatic void probe_add(int at, int unsigned addr, bit [31:0] data);
    probe_access_t access;
    access.at = at;
    access.addr = addr;
    access.data = data;
    probe_plan.push_back(access);
  endfunction

  // The plan's writes at their edges, counted from a start a little ahead
  task automatic probe_play();
    longint start;
    probe_hold_host = 1;
    host_rdptr_hold = 1;
    cycles(ProbeHoldEdges);
    start = probe_edge() + ProbeStartEdges;
    if (trace_plan) begin
      string line;
      line = "";
      foreach (probe_plan[i])
        line = {line, $sformatf(" %0d:%03h=%0d", probe_plan[i].at, probe_plan[i].addr,
                                int'(probe_plan[i].data))};
      $display("PROBEPLAN %t%s", $realtime, line);
    end
    foreach (probe_plan[i]) begin
      probe_hold_host = i + 1 < probe_plan.size() &&
          probe_plan[i+1].at - probe_plan[i].at < 2 * ProbeHoldEdges;
      probe_write_at(start + probe_plan[i].at, probe_plan[i].addr, probe_plan[i].data);
    end
    probe_hold_host = 0;
    probe_release_host();
    probe_plan.delete();
  endtask

  // Lock and filtered error of every port, and the sticky loss of lock
  task automatic probe_poll(string name);
    bit [31:0] value;
    real       phase_ns;
    string     line;
    line = "";
    for (int p = 0; p < NumPorts; p++) begin
      read_reg(port_reg(p, PortStatus), value);
      if (!value[PortLockedBit]) begin
        if (slew_unlocked_reads[p] == 0)
          check(0, $sformatf("%s: port %0d unlocked (PORT_STATUS %02h)", name, p, value[7:0]));
        slew_unlocked_reads[p]++;
      end
      read_reg(port_reg(p, PortPhaseErr), value);
      phase_ns = real'(int'(value)) / 65536.0;
      if (magnitude(phase_ns) > slew_worst_phase_ns[p]) slew_worst_phase_ns[p] = magnitude(phase_ns);
      line = {line, $sformatf(" %.3f", phase_ns)};
    end
    read_reg(RegStatus, value);
    $display("PROBEPOLL %t %s: filtered errors%s ns, PORT_UNLOCKED %0b", $realtime, name, line,
             value[StatusPortUnlocked]);
    if (value[StatusPortUnlocked]) begin
      if (probe_unlocked_groups == 0)
        check(0, $sformatf("%s: a port lost lock (STATUS %08h)", name, value));
      probe_unlocked_groups++;
      clear_status(32'(1) << StatusPortUnlocked);
    end
  endtask

  // Time against the model once every slew has run out, within the slack of
  // the slews ended meanwhile, then the model is moved onto the design
  task automatic probe_time_check(string name);
    tb_time_t seen;
    tb_time_t expected;
    bit       valid;
    real      difference;
    real      bound;
    read_time(seen, expected, valid);
    difference = tb_diff_ns(seen, expected);
    bound = probe_tolerance_ns + ProbeReadNs;
    if (probe_tolerance_ns == 0.0) probe_exact_groups++;
    if (magnitude(difference) > magnitude(probe_worst_ns)) begin
      probe_worst_ns = difference;
      probe_worst_group = name;
    end
    if (magnitude(difference) - bound > probe_worst_margin_ns)
      probe_worst_margin_ns = magnitude(difference) - bound;
    $display("PROBETIME %s: %.4f ns from the model, bound %.4f ns", name, difference, bound);
    check(valid && magnitude(difference) <= bound, $sformatf(
          "%s: PHC read %s, model %s (%.4f ns, bound %.4f ns for %0d ended slews)", name,
          tb_str(seen), tb_str(expected), difference, bound, probe_ended));
    probe_drift_ns += difference;
    probe_last_ns = difference;
    phc.calibrate(tb_sub(seen, expected));
    probe_tolerance_ns = 0.0;
    probe_ended = 0;
    probe_groups++;
  endtask

  // End of a group: every slew runs out, time is checked and the ports polled
  task automatic probe_close(string name, int limit);
    slew_wait_idle(name, limit);
    cycles(8);
    probe_time_check(name);
    probe_poll(name);
  endtask

  // Cycle after its write at which the ports lose a slew of offset_nf by
  // its natural end, as the model runs it
  function automatic int probe_natural_end(longint offset_nf, longint step);
    longint left;
    left = probe_abs(offset_nf);
    for (int c = ProbeReadyCycles + 1; c < 1_000_000; c++) begin
      longint taken;
      taken = (c > ProbeReadyCycles + SlewLead) ? longint'(c - ProbeReadyCycles - SlewLead) * step : 0;
      if ((left - taken) / SlewLead <= step) return c;
    end
    return 1_000_000;
  endfunction

  // Ports 100 ppm against the PHC's rate, two of them drifting inside that
  // unless held, full TX load, RX events where the build has RX, addend base
  // and FREQ_ADJ at their bounds and SLEW_RATE 500
  task automatic probe_start(string tag, int sign, bit steady, bit bounds = 1,
                             real port_ppm = 100.0);
    bit [31:0] word;
    full_load();
    if (has_rx) set_rx_ptp(4, 0, 1);
    set_port_clock(0, -sign * port_ppm, 0.0);
    set_port_clock(1, -sign * port_ppm, 0.0);
    set_port_clock(2, -sign * (steady ? port_ppm : 97.0), steady ? 0.0 : -sign * 0.02);
    set_port_clock(3, -sign * (steady ? port_ppm : 99.5), steady ? 0.0 : -sign * 0.01);
    bring_up(60.0, 40.0, 16);
    clear_status(32'(1) << StatusPortUnlocked);
    trim_worst_anchor_ns = 0.0;
    if (bounds) begin
      set_rate_bounds(tag, sign, word);
      wait_ns(1000.0);
      follow_servo_word(word);
      wait_ns(FreqEdgeSettleNs);
    end

    traffic('1, has_rx);
    wait_ns(5000.0);
    check_time_read();
    write_reg(RegSlewRate, SlewReversalRate);
    slew_rate_now = SlewReversalRate;

    @(posedge clk);
    probe_origin = $realtime;
    probe_late = 0;
    probe_off_grid = 0;
    probe_groups = 0;
    probe_ended = 0;
    probe_tolerance_ns = 0.0;
    probe_slack = ProbeSlack;
    probe_worst_ns = 0.0;
    probe_worst_margin_ns = -1.0e9;
    probe_worst_group = "none";
    probe_drift_ns = 0.0;
    probe_worst_anchor_ns = 0.0;
    probe_unlocked_groups = 0;
    probe_exact_groups = 0;
    probe_slew_edge = 0;
    probe_slew_left = 0;
    probe_slew_step = 1;
    probe_freq_edge = -1000;
    probe_restart_limit = 1 << 30;
    probe_gap_low = 1 << 30;
    probe_gap_high = 0;
    slew_model_active = 0;
    slew_model_clear_cycle = core_cycle;
    slew_watch = 1;
  endtask

  task automatic probe_finish(string tag);
    slew_watch = 0;
    check(probe_late == 0 && probe_off_grid == 0, $sformatf(
          "%s: %0d writes issued late and %0d completed off their edge", tag, probe_late,
          probe_off_grid));
    check(probe_groups > 0, $sformatf("%s: no group checked", tag));
    check(probe_wait_states == 0, $sformatf("%s: %0d APB wait states", tag, probe_wait_states));
    figure($sformatf("%s.groups", tag), $sformatf("%0d, %0d with no slew ended", probe_groups,
           probe_exact_groups));
    figure($sformatf("%s.worst_group_time_ns", tag), $sformatf("%.4f in %s", probe_worst_ns,
           probe_worst_group));
    figure($sformatf("%s.worst_group_margin_ns", tag), $sformatf("%.4f", -probe_worst_margin_ns));
    figure($sformatf("%s.model_moved_ns", tag), $sformatf("%.4f", probe_drift_ns));
    figure($sformatf("%s.worst_anchor_in_train_ns", tag), $sformatf("%.4f", probe_worst_anchor_ns));
    figure($sformatf("%s.unlocked_groups", tag), $sformatf("%0d", probe_unlocked_groups));
    for (int p = 0; p < NumPorts; p++)
      figure($sformatf("%s.port%0d_unlocked_reads", tag, p), $sformatf(
             "%0d", slew_unlocked_reads[p]));

    // Writes stopped: time settles on the model and stays there
    wait_ns(5000.0);
    check_time_read();
    drain();
    check_edge_end(tag);
    if (has_rx) report_rx(tag);
    slew_port_figures(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Boundary cycles, scanned one cycle at a time
  // ---------------------------------------------------------------------------

  // A slew in FREQ_ADJ's direction runs into time first, so that the first
  // write of each group ends a slew that time is taking
  function automatic void probe_run_in(int sign);
    probe_add(0, RegSlewOffset, 32'(sign * ProbeSlewNs));
  endfunction

  task automatic test_probe_edges(string tag, int sign);
    int  count;
    int  natural;
    int  small_ns;
    probe_start(tag, sign, 1'b0);

    // The second write before, at and after the cycle the ports would get
    // the first's extra
    for (int pass = 0; pass < 2; pass++) begin
      for (int gap = 76; gap <= 106; gap++) begin
        int first;
        first = (pass == 0) ? -sign : sign;
        probe_run_in(sign);
        probe_add(ProbeRunIn, RegSlewOffset, 32'(first * ProbeSlewNs));
        probe_add(ProbeRunIn + gap, RegSlewOffset, 32'(-first * ProbeSlewNs));
        probe_add(ProbeRunIn + gap + ProbeTailGap, RegSlewOffset, 32'h0);
        probe_play();
        probe_close($sformatf("%s ready pass %0d gap %0d", tag, pass, gap), 2000);
      end
    end

    // Three and four slews ended within one lead
    for (int pass = 0; pass < 2; pass++) begin
      for (int gap = 84; gap <= 92; gap++) begin
        int at;
        probe_run_in(sign);
        at = ProbeRunIn;
        for (int k = 0; k < 4; k++) begin
          int value;
          value = (pass == 0) ? ((k == 3) ? sign : -sign) : ((k % 2 == 0) ? -sign : sign);
          probe_add(at, RegSlewOffset, 32'(value * ProbeSlewNs));
          at += gap;
        end
        probe_add(at - gap + ProbeTailGap, RegSlewOffset, 32'h0);
        probe_play();
        probe_close($sformatf("%s lead pass %0d gaps %0d", tag, pass, gap), 2000);
      end
    end
    for (int last = 78; last <= 100; last++) begin
      probe_run_in(sign);
      probe_add(ProbeRunIn, RegSlewOffset, 32'(-sign * ProbeSlewNs));
      probe_add(ProbeRunIn + 86, RegSlewOffset, 32'(-sign * ProbeSlewNs));
      probe_add(ProbeRunIn + 172, RegSlewOffset, 32'(-sign * ProbeSlewNs));
      probe_add(ProbeRunIn + 172 + last, RegSlewOffset, 32'(sign * ProbeSlewNs));
      probe_add(ProbeRunIn + 172 + last + ProbeTailGap, RegSlewOffset, 32'h0);
      probe_play();
      probe_close($sformatf("%s lead 86 86 %0d", tag, last), 2000);
    end

    // The second write where time stops taking the slew the first ended, and
    // where it starts taking the first's own extra
    for (int gap = 248; gap <= 362; gap++) begin
      if (gap > 264 && gap < 330) continue;
      probe_run_in(sign);
      probe_add(ProbeRunIn, RegSlewOffset, 32'(-sign * ProbeSlewNs));
      probe_add(ProbeRunIn + gap, RegSlewOffset, 32'(sign * ProbeSlewNs));
      probe_add(ProbeRunIn + gap + ProbeTailGap, RegSlewOffset, 32'h0);
      probe_play();
      probe_close($sformatf("%s lead end gap %0d", tag, gap), 2000);
    end

    // A short slew ended around its natural end in the ports, and around the
    // end of time's tail
    small_ns = 2;
    natural = probe_natural_end(longint'(small_ns) * NfPerNs, probe_step_now());
    figure($sformatf("%s.natural_end_cycles", tag), $sformatf("%0d", natural));
    count = 0;
    for (int delta = -16; delta <= 16 + 256 + 8; delta++) begin
      if (delta > 16 && delta < 256 - 8) continue;
      probe_add(0, RegSlewOffset, 32'(sign * small_ns));
      probe_add(natural + delta, RegSlewOffset, 32'(-sign * ProbeSlewNs));
      probe_add(natural + delta + ProbeTailGap, RegSlewOffset, 32'h0);
      probe_play();
      probe_close($sformatf("%s natural end %s%0d", tag, (delta < 0) ? "" : "+", delta), 3000);
      count++;
    end

    // The same short slew run to its end alone, which time must take exactly
    probe_add(0, RegSlewOffset, 32'(sign * small_ns));
    probe_play();
    probe_close($sformatf("%s natural end alone", tag), natural + 2000);
    probe_finish(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Writes paced by a port's markers
  // ---------------------------------------------------------------------------

  // Writes every marker period (or two) of port 0 at a fixed phase, so that
  // each slew starts and ends at the same point of the ports' marker
  // intervals. All ports run at one rate, so each keeps its own phase.
  longint probe_port_edges;

  always @(posedge port_clk[0]) probe_port_edges++;

  task automatic probe_marker_train(string name, string figure_name, int sign, int periods,
                                    int pattern, int phase, int writes);
    longint   next;
    longint   cycle;
    tb_time_t from;
    from = phc.now;
    next = probe_port_edges + 64;
    for (int k = 0; k <= writes; k++) begin
      int value;
      case (pattern)
        0: value = sign;
        1: value = -sign;
        default: value = (k % 2 == 0) ? sign : -sign;
      endcase
      if (k == writes) value = 0;
      while (probe_port_edges < next - 12) @(posedge port_clk[0]);
      host_rdptr_hold = 1;
      while (probe_port_edges < next) @(posedge port_clk[0]);
      @(posedge clk);
      cycles(phase);
      write_reg(RegSlewOffset, 32'(value * ProbeSlewNs));
      cycle = probe_edge();
      probe_release_host();
      if (k > 0) begin
        if (int'(cycle - probe_slew_edge) < probe_gap_low) probe_gap_low = int'(cycle - probe_slew_edge);
        if (int'(cycle - probe_slew_edge) > probe_gap_high) probe_gap_high = int'(cycle - probe_slew_edge);
      end
      probe_note(RegSlewOffset, cycle);
      next += 256 * periods;
    end
    probe_close(name, 2000);
    probe_segment_figures(figure_name, from, phc.now);
  endtask

  task automatic test_probe_marker(string tag, int sign);
    probe_start(tag, sign, 1'b1);
    for (int phase = 0; phase < 236; phase += 12) begin
      probe_marker_train($sformatf("%s with phase %0d", tag, phase), $sformatf(
                         "%s.with_phase%0d_worst_locked_stamp_ns", tag, phase), sign, 1, 0, phase,
                         24);
      probe_marker_train($sformatf("%s against phase %0d", tag, phase), $sformatf(
                         "%s.against_phase%0d_worst_locked_stamp_ns", tag, phase), sign, 1, 1,
                         phase, 24);
      probe_marker_train($sformatf("%s alternating phase %0d", tag, phase), $sformatf(
                         "%s.alternating_phase%0d_worst_locked_stamp_ns", tag, phase), sign, 1, 2,
                         phase, 24);
      probe_marker_train($sformatf("%s two periods phase %0d", tag, phase), $sformatf(
                         "%s.two_periods_phase%0d_worst_locked_stamp_ns", tag, phase), sign, 2, 0,
                         phase, 12);
    end
    figure($sformatf("%s.write_gaps", tag), $sformatf("%0d to %0d", probe_gap_low, probe_gap_high));
    probe_finish(tag);
  endtask

  // One train from plusargs: writes every probe_period core cycles, or every
  // marker period of port 0 at probe_phase when probe_period is 0, with or
  // without the rate bounds and with the ports at probe_ppm
  task automatic test_probe_pace(string tag);
    int  period;
    int  phase;
    int  writes;
    int  pattern;
    int  bounds;
    real ppm;
    if (!$value$plusargs("probe_period=%d", period)) period = 0;
    if (!$value$plusargs("probe_phase=%d", phase)) phase = 0;
    if (!$value$plusargs("probe_writes=%d", writes)) writes = 24;
    if (!$value$plusargs("probe_pattern=%d", pattern)) pattern = 0;
    if (!$value$plusargs("probe_bounds=%d", bounds)) bounds = 1;
    if (!$value$plusargs("probe_ppm=%f", ppm)) ppm = 100.0;
    probe_start(tag, 1, 1'b1, bounds[0], ppm);
    if (period == 0) begin
      probe_marker_train($sformatf("%s phase %0d", tag, phase), $sformatf(
                         "%s.train_worst_locked_stamp_ns", tag), 1, 1, pattern, phase, writes);
    end else begin
      for (int k = 0; k < writes; k++)
        probe_add(k * period, RegSlewOffset, 32'((pattern == 1 || (pattern == 2 && k % 2 == 1)) ?
                  -ProbeSlewNs : ProbeSlewNs));
      probe_add(writes * period, RegSlewOffset, 32'h0);
      probe_play();
      probe_close($sformatf("%s period %0d", tag, period), 2000);
    end
    figure($sformatf("%s.write_gaps", tag), $sformatf("%0d to %0d", probe_gap_low, probe_gap_high));
    probe_finish(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Every slew rate and offset range
  // ---------------------------------------------------------------------------

  function automatic int probe_offset(int draw);
    case (draw)
      0: return 1;
      1: return 2;
      2: return 3;
      3: return ProbeSlewNs;
      4: return 65_535;
      5: return 32'h7FFF_FFFF;
      default: return $urandom_range(1000, 1);
    endcase
  endfunction

  task automatic test_probe_rates(string tag, int sign);
    int rates[$];
    int min_seen;
    rates = '{1, 2, 3, 20, 99, 100, 101, 255, 256, 257, 498, 499, 500, 32'h3FF, 0, 501};
    probe_start(tag, sign, 1'b0);
    min_seen = 0;
    foreach (rates[r]) begin
      int  at;
      int  rate_in_force;
      bit [31:0] value;
      write_reg(RegSlewRate, rates[r]);
      read_reg(RegSlewRate, value);
      rate_in_force = (rates[r] < 1) ? 1 : (rates[r] > 500) ? 500 : rates[r];
      check(value == rate_in_force, $sformatf(
            "%s: SLEW_RATE written %0d reads %0d", tag, rates[r], value));

      // Same sign, then alternating, each slew ended by the next
      for (int pass = 0; pass < 2; pass++) begin
        at = 0;
        for (int k = 0; k < 8; k++) begin
          int offset;
          int value_sign;
          offset = probe_offset($urandom_range(7, 0));
          if (pass == 0) value_sign = (r % 2 == 0) ? sign : -sign;
          else value_sign = (k % 2 == 0) ? sign : -sign;
          if (pass == 1 && k == 3) begin
            probe_add(at, RegSlewOffset, 32'h8000_0000);
            min_seen++;
          end else begin
            probe_add(at, RegSlewOffset, 32'(value_sign * offset));
          end
          at += $urandom_range(300, 86);
        end
        probe_add(at, RegSlewOffset, 32'h0);
        probe_play();
        probe_close($sformatf("%s rate %0d pass %0d", tag, rates[r], pass), 2000);
      end

      // 1 ns and 2 ns run to their end, where the run is short enough
      if (rate_in_force >= 20) begin
        for (int offset = 1; offset <= 2; offset++) begin
          int run;
          probe_add(0, RegSlewOffset, 32'(((offset == 1) ? sign : -sign) * offset));
          probe_play();
          run = int'(longint'(offset) * NfPerNs / probe_slew_step);
          probe_close($sformatf("%s rate %0d %0d ns alone", tag, rates[r], offset),
                      run + 3000);
        end
      end
    end
    check(min_seen > 0, $sformatf("%s: no write of -2^31 ns", tag));
    probe_finish(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Frequency and base writes in a slew train
  // ---------------------------------------------------------------------------

  // FREQ_ADJ one step off the word in force, or the addend base one LSB off,
  // at offset d from a slew write that the next write ends g cycles later.
  // Each group puts the word or base back and waits for the rate unit.
  task automatic probe_freq_group(string name, int sign, int kind, int delta, int gap,
                                  bit [31:0] word, bit [31:0] near_word, longint base,
                                  longint near_base);
    int end_at;
    probe_run_in(sign);
    if (kind == 1) probe_add(8, RegAddendFrac, near_base[31:0]);
    probe_add(ProbeRunIn, RegSlewOffset, 32'(-sign * ProbeSlewNs));
    probe_add(ProbeRunIn + gap, RegSlewOffset, 32'(sign * ProbeSlewNs));
    probe_add(ProbeRunIn + delta, kind ? RegAddendInt : RegFreqAdj,
              kind ? 32'(near_base >> 32) : near_word);
    end_at = ProbeRunIn + ((gap > delta) ? gap : delta) + ProbeTailGap;
    probe_add(end_at, RegSlewOffset, 32'h0);
    if (kind == 1) probe_add(end_at + 4, RegAddendFrac, base[31:0]);
    probe_add(end_at + 8, kind ? RegAddendInt : RegFreqAdj, kind ? 32'(base >> 32) : word);
    probe_plan.sort with (item.at);
    probe_play();
    probe_close(name, 2000);
    cycles(200);
  endtask

  task automatic test_probe_freq(string tag, int sign);
    int        deltas [$];
    int        gaps   [$];
    bit [31:0] word;
    bit [31:0] near_word;
    longint    base;
    longint    near_base;
    int        boundary;
    deltas = '{-60, -40, -20, -8, 5, 10, 20, 40, 60, 80, 90, 100, 120, 160};
    gaps = '{120, 200, 250, 300};
    probe_start(tag, sign, 1'b0);
    probe_slack = ProbeFreqSlack;

    // At the bounds
    word = (sign > 0) ? 32'h0384_0000 : 32'hFC7C_0000;
    near_word = (sign > 0) ? 32'h0383_0000 : 32'hFC7D_0000;
    base = regs.addend_base;
    near_base = base - sign;

    // Latest word write that still restarts the slew's computation. The
    // model restarts it up to its own ready point (82 cycles), and where the
    // design does otherwise the ended slew leaves time 0.2 ns off the model.
    // Later groups restart the model's computation only before that point.
    boundary = -1;
    for (int delta = 60; delta <= 100; delta += 2) begin
      bit restarted;
      probe_model_restarted = 0;
      probe_freq_group($sformatf("%s restart d %0d", tag, delta), sign, 0, delta, 250, word,
                       near_word, base, near_base);
      restarted = probe_model_restarted == (magnitude(probe_last_ns) < 0.05);
      if (!restarted && boundary < 0) boundary = delta;
      check(!(restarted && boundary >= 0), $sformatf(
            "%s: a word written %0d cycles after the slew restarts it, one at %0d did not", tag,
            delta, boundary));
    end
    check(boundary >= 0 && boundary <= SlewReadyMax + 1, $sformatf(
          "%s: a word written up to 100 cycles after the slew restarts it", tag));
    figure($sformatf("%s.first_word_without_restart_cycles", tag), $sformatf("%0d", boundary));
    if (boundary >= 0 && boundary < ProbeReadyCycles) probe_restart_limit = boundary;

    foreach (deltas[i])
      foreach (gaps[j])
        for (int kind = 0; kind < 2 && (deltas[i] - gaps[j] >= 4 || gaps[j] - deltas[i] >= 4);
             kind++)
          probe_freq_group($sformatf("%s bound %s d %0d g %0d", tag, kind ? "base" : "word",
                           deltas[i], gaps[j]), sign, kind, deltas[i], gaps[j], word, near_word,
                           base, near_base);

    // FREQ_ADJ rewritten every 60 cycles while a slew is computed, then the
    // slew ended by the next
    probe_run_in(sign);
    probe_add(ProbeRunIn, RegSlewOffset, 32'(-sign * ProbeSlewNs));
    for (int k = 1; k <= 10; k++) probe_add(ProbeRunIn + 60 * k, RegFreqAdj, (k % 2) ? near_word : word);
    probe_add(ProbeRunIn + 700, RegSlewOffset, 32'(sign * ProbeSlewNs));
    probe_add(ProbeRunIn + 700 + ProbeTailGap, RegSlewOffset, 32'h0);
    probe_add(ProbeRunIn + 700 + ProbeTailGap + 8, RegFreqAdj, word);
    probe_play();
    probe_close($sformatf("%s word rewritten", tag), 3000);

    // SLEW_OFFSET every 60 cycles during a ramp of 4 steps, which must wait
    probe_add(0, RegFreqAdj, word - 32'(sign * (4 << 21)));
    for (int k = 0; k < 12; k++) probe_add(40 + 60 * k, RegSlewOffset, 32'((k % 2 ? sign : -sign) * ProbeSlewNs));
    probe_add(40 + 60 * 12, RegSlewOffset, 32'h0);
    probe_play();
    probe_tolerance_ns += ProbeRampNs;
    probe_close($sformatf("%s ramp held", tag), 3000);
    write_reg(RegFreqAdj, word);
    cycles(3000);
    probe_tolerance_ns += ProbeRampNs;
    probe_close($sformatf("%s ramp back", tag), 3000);

    // Away from the bounds: 256 ppm and the nominal base
    write_reg(RegAddendFrac, AddendNominal[31:0]);
    write_reg(RegAddendInt, 32'(AddendNominal >> 32));
    word = 32'(sign * (256 << 16));
    near_word = word - 32'(sign * (1 << 16));
    write_reg(RegFreqAdj, word);
    cycles(10_000);
    probe_tolerance_ns += ProbeRampNs;
    probe_close($sformatf("%s away", tag), 3000);
    base = regs.addend_base;
    near_base = base + sign;
    foreach (deltas[i])
      if (i % 3 == 0)
        for (int kind = 0; kind < 2; kind++)
          probe_freq_group($sformatf("%s away %s d %0d", tag, kind ? "base" : "word", deltas[i]),
                           sign, kind, deltas[i], gaps[(i / 3 + 1) % 4], word, near_word, base,
                           near_base);

    // Back to the bounds for the end
    write_reg(RegAddendFrac, sign > 0 ? 32'hFFFF_FFFF : 32'h0000_0000);
    write_reg(RegAddendInt, sign > 0 ? 32'hFF : 32'h0);
    write_reg(RegFreqAdj, sign > 0 ? 32'h7FFF_FFFF : 32'h8000_0000);
    cycles(10_000);
    probe_tolerance_ns += ProbeRampNs;
    probe_close($sformatf("%s bounds again", tag), 3000);
    probe_finish(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Long trains with gaps from narrow windows
  // ---------------------------------------------------------------------------

  typedef struct {
    int low;
    int high;
    int pattern;
    int largest_ns;
  } probe_window_t;

  // Worst error of the stamps marked locked whose true time lies between
  // two model times, each port alone
  task automatic probe_segment_figures(string tag, tb_time_t from, tb_time_t to);
    real worst   [MaxPorts];
    int  checked [MaxPorts];
    int  order   [MaxPorts];
    string line;
    for (int p = 0; p < NumPorts; p++) begin
      worst[p] = 0.0;
      checked[p] = 0;
      order[p] = 0;
    end
    foreach (sb.logged[j]) begin
      tb_record_t rec;
      longint     k;
      int         i;
      tb_time_t   offset;
      real        error_ns;
      rec = sb.logged[j].rec;
      if (!(rec.kind inside {KindTxSof, KindCommit, KindAbort}) || rec.unlocked) continue;
      k = sb.key(rec.port, rec.kind, rec.payload);
      if (!sb.index_of.exists(k)) continue;
      i = sb.index_of[k];
      if (!sb.events[i].time_valid ||
          !phc.epoch_offset(sb.events[i].epoch, sb.logged[j].abs_epoch, offset))
        continue;
      if (tb_diff_ns(sb.events[i].true_time, from) < 0.0 ||
          tb_diff_ns(sb.events[i].true_time, to) >= 0.0)
        continue;
      error_ns = tb_diff_ns(rec.time_value, tb_add(sb.events[i].true_time, offset));
      checked[rec.port]++;
      if (magnitude(error_ns) > magnitude(worst[rec.port])) worst[rec.port] = error_ns;
    end
    if (has_rx) begin
      foreach (ptp.rx_frames[i]) begin
        int       p;
        tb_time_t offset;
        real      error_ns;
        p = ptp.rx_frames[i].port;
        if (order[p] >= slew_rx_locked[p].size()) continue;
        order[p]++;
        if (!slew_rx_locked[p][order[p]-1] || !ptp.rx_frames[i].stamp_seen ||
            !ptp.rx_frames[i].time_valid ||
            !phc.epoch_offset(ptp.rx_frames[i].epoch, ptp.rx_frames[i].stamp_epoch, offset))
          continue;
        if (tb_diff_ns(ptp.rx_frames[i].line_time, from) < 0.0 ||
            tb_diff_ns(ptp.rx_frames[i].line_time, to) >= 0.0)
          continue;
        error_ns = tb_diff_ns(ptp.rx_frames[i].stamp, tb_add(ptp.rx_frames[i].line_time, offset));
        checked[p]++;
        if (magnitude(error_ns) > magnitude(worst[p])) worst[p] = error_ns;
      end
    end
    line = "";
    for (int p = 0; p < NumPorts; p++)
      line = {line, $sformatf("%s%.3f (%0d)", p > 0 ? ", " : "", worst[p], checked[p])};
    figure(tag, line);
  endtask

  // Time read in a train and the model moved onto it, without a check,
  // because the slews ended just before may still differ from the model's.
  // Those few stay in the bound of the next check.
  task automatic probe_anchor();
    tb_time_t seen;
    tb_time_t expected;
    bit       valid;
    real      difference;
    read_time(seen, expected, valid);
    difference = tb_diff_ns(seen, expected);
    if (magnitude(difference) > probe_worst_anchor_ns) probe_worst_anchor_ns = magnitude(difference);
    probe_drift_ns += difference;
    phc.calibrate(tb_sub(seen, expected));
    probe_tolerance_ns = 3.0 * real'(probe_slack) * real'(probe_slew_step) / NfPerNsReal;
  endtask

  localparam int ProbeAnchorWrites = 16;

  // Pattern: 0 with FREQ_ADJ, 1 against it, 2 alternating, 3 random. The
  // windows around one marker period (236 cycles) come last.
  task automatic test_probe_long(string tag, int sign, int writes);
    probe_window_t windows[$];
    windows = '{
        '{86, 96, 2, 300},
        '{86, 96, 0, 300},
        '{86, 96, 1, 300},
        '{100, 130, 3, 300},
        '{250, 262, 2, 300},
        '{330, 360, 1, 300},
        '{81, 90, 3, 300},
        '{500, 700, 2, 300},
        '{86, 96, 0, 3},
        '{150, 170, 2, 32'h7FFF_FFFF},
        '{196, 256, 0, 300},
        '{236, 240, 0, 300}
    };
    probe_start(tag, sign, 1'b0);
    foreach (windows[w]) begin
      longint   cycle;
      int       low;
      int       high;
      tb_time_t from;
      low = 1 << 30;
      high = 0;
      from = phc.now;
      @(posedge clk);
      cycle = probe_edge() + ProbeStartEdges;
      for (int k = 0; k < writes; k++) begin
        int offset;
        int value_sign;
        longint previous;
        case (windows[w].pattern)
          0: value_sign = sign;
          1: value_sign = -sign;
          2: value_sign = (k % 2 == 0) ? sign : -sign;
          default: value_sign = $urandom_range(1, 0) ? sign : -sign;
        endcase
        offset = (windows[w].largest_ns > 1000) ? windows[w].largest_ns - $urandom_range(1000, 0) :
            $urandom_range(windows[w].largest_ns, 1);
        previous = probe_slew_edge;
        probe_write_at(cycle, RegSlewOffset, 32'(value_sign * offset));
        if (k > 0) begin
          if (int'(probe_slew_edge - previous) < low) low = int'(probe_slew_edge - previous);
          if (int'(probe_slew_edge - previous) > high) high = int'(probe_slew_edge - previous);
        end
        cycle += $urandom_range(windows[w].high, windows[w].low);
        if (k % ProbeAnchorWrites == ProbeAnchorWrites - 1) probe_anchor();
      end
      probe_write_at(cycle, RegSlewOffset, 32'h0);
      probe_close($sformatf("%s window %0d", tag, w), 3000);
      probe_segment_figures($sformatf("%s.window%0d_worst_locked_stamp_ns", tag, w), from, phc.now);
      check(low >= windows[w].low && high <= windows[w].high, $sformatf(
            "%s: window %0d gaps %0d to %0d, drawn from %0d to %0d", tag, w, low, high,
            windows[w].low, windows[w].high));
      figure($sformatf("%s.window%0d", tag, w), $sformatf("%0d to %0d, pattern %0d, %0d writes",
             low, high, windows[w].pattern, writes));
    end
    probe_finish(tag);
  endtask

  initial begin
    wait (test_started);
    case (test_name)
      "slew_probe_edges_up": test_probe_edges("slew_probe_edges_up", 1);
      "slew_probe_edges_down": test_probe_edges("slew_probe_edges_down", -1);
      "slew_probe_marker_up": test_probe_marker("slew_probe_marker_up", 1);
      "slew_probe_marker_down": test_probe_marker("slew_probe_marker_down", -1);
      "slew_probe_rates_up": test_probe_rates("slew_probe_rates_up", 1);
      "slew_probe_rates_down": test_probe_rates("slew_probe_rates_down", -1);
      "slew_probe_freq_up": test_probe_freq("slew_probe_freq_up", 1);
      "slew_probe_freq_down": test_probe_freq("slew_probe_freq_down", -1);
      "slew_probe_long_up": test_probe_long("slew_probe_long_up", 1, 200);
      "slew_probe_long_down": test_probe_long("slew_probe_long_down", -1, 200);
      "slew_probe_long_minimal": test_probe_long("slew_probe_long_minimal", 1, 200);
      "slew_probe_long_extended": test_probe_long("slew_probe_long_extended", 1, 200);
      "slew_probe_pace": test_probe_pace("slew_probe_pace");
      default: ;
    endcase
    if (slew_probe_test(test_name)) test_finished = 1;
  end
