  // Tick-to-trade latency histograms

  function automatic bit hist_test(string name);
    return name inside {"hist_line_rate", "hist_swaps", "hist_edges", "hist_early",
                        "hist_causes", "hist_same_bin", "hist_host", "hist_resets",
                        "hist_random", "hist_rapid", "hist_port_enable"};
  endfunction

  initial begin
    wait (test_started);
    if (Cfg.HasHist) hist_registers();
  end

  // RX frames as the order engine sees them, for its triggers
  for (genvar p = 0; p < NumPorts; p++) begin : g_hist_rx
    always @(posedge port_clk[p] or negedge port_rst_n[p]) begin
      if (!port_rst_n[p]) begin
        hist.rx_reset(p);
      end else if (Cfg.HasHist && rx_client[p].tvalid) begin
        hist.rx_beat(p, rx_client[p], $realtime);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host side
  // ---------------------------------------------------------------------------

  // A bank as read, with the boundaries that open and close its interval
  typedef struct {
    string         tag;
    tb_hist_bank_t ports[MaxPorts];
    realtime       open_from;
    realtime       open_to;
    realtime       close_from;
    realtime       close_to;
    bit            restart;
  } tb_hist_read_t;

  tb_hist_read_t hist_reads[$];
  realtime       hist_open_from;
  realtime       hist_open_to;
  bit            hist_active;
  int            hist_swaps_taken;

  task automatic hist_status(output bit [31:0] value);
    read_reg(RegHistStatus, value);
  endtask

  task automatic hist_wait_ready(real timeout_us = 5.0);
    bit [31:0] value;
    realtime limit;
    limit = $realtime + timeout_us * 1000.0;
    do begin
      hist_status(value);
    end while ((value & (HistInit | HistClearing)) != 0 && $realtime < limit);
    check((value & (HistInit | HistClearing)) == 0 && (value & HistReady) != 0, $sformatf(
          "HIST_STATUS %08h, still clearing after %.0f us", value, timeout_us));
  endtask

  task automatic hist_settings(int p, longint bin_base, int shift);
    write_reg(RegHistBase0 + 8 * p, 32'(bin_base));
    write_reg(RegHistShift0 + 8 * p, 32'(shift));
    hist.base[p] = bin_base;
    hist.width_log2[p] = shift;
  endtask

  // After a reset: wait for the reset clear, program every port, enable
  task automatic hist_start(longint bin_base[MaxPorts], int shift[MaxPorts]);
    bit [31:0] value;
    hist_wait_ready();
    hist_status(value);
    check(value == HistReady, $sformatf("HIST_STATUS %08h after the reset clear", value));
    for (int p = 0; p < NumPorts; p++) hist_settings(p, bin_base[p], shift[p]);
    hist_open_from = $realtime;
    write_reg(RegHistCtrl, 1);
    hist_open_to = $realtime;
    hist_active = 0;
    hist.on = 1;
  endtask

  // Registers that hold their value, checked by the register model
  task automatic hist_read_settings();
    bit [31:0] value;
    read_reg(RegHistCtrl, value);
    read_reg(RegHistCmd, value);
    read_reg(RegHistIntEn, value);
    for (int p = 0; p < NumPorts; p++) begin
      read_reg(RegHistBase0 + 8 * p, value);
      read_reg(RegHistShift0 + 8 * p, value);
    end
  endtask

  task automatic hist_read_bank(int bank, output tb_hist_bank_t words[MaxPorts]);
    bit [31:0] value;
    write_reg(RegHistAddr, 32'(bank) << 12);
    for (int p = 0; p < MaxPorts; p++) begin
      for (int i = 0; i < HistWords; i++) begin
        read_reg(RegHistData, value);
        if (i < HistBins) words[p].bin_counts[i] = value;
        else if (i == HistBinned) words[p].count = value;
        else if (i == HistMin) words[p].minimum = value;
        else if (i == HistMax) words[p].maximum = value;
        else if (i == HistSumLo) words[p].sum = value;
        else if (i == HistSumHi) words[p].sum |= longint'(value) << 32;
        else if (i == HistLost) words[p].lost = value;
        else words[p].causes[i-HistCauseFirst] = value;
      end
      words[p].no_bins = 0;
    end
  endtask

  // The words after the bins only, port by port
  task automatic hist_read_counts(int bank, output tb_hist_bank_t words[MaxPorts]);
    bit [31:0] value;
    for (int p = 0; p < MaxPorts; p++) begin
      write_reg(RegHistAddr, (32'(bank) << 12) | (32'(p) << 7) | 32'(HistBinned));
      for (int i = HistBinned; i < HistWords; i++) begin
        read_reg(RegHistData, value);
        if (i == HistBinned) words[p].count = value;
        else if (i == HistMin) words[p].minimum = value;
        else if (i == HistMax) words[p].maximum = value;
        else if (i == HistSumLo) words[p].sum = value;
        else if (i == HistSumHi) words[p].sum |= longint'(value) << 32;
        else if (i == HistLost) words[p].lost = value;
        else words[p].causes[i-HistCauseFirst] = value;
      end
      foreach (words[p].bin_counts[b]) words[p].bin_counts[b] = 0;
      words[p].no_bins = 1;
    end
  endtask

  function automatic bit bank_is_zero(tb_hist_bank_t words[MaxPorts]);
    foreach (words[p]) begin
      if (words[p].count != 0 || words[p].minimum != 0 || words[p].maximum != 0 ||
          words[p].sum != 0 || words[p].lost != 0)
        return 0;
      foreach (words[p].bin_counts[b]) if (words[p].bin_counts[b] != 0) return 0;
      foreach (words[p].causes[c]) if (words[p].causes[c] != 0) return 0;
    end
    return 1;
  endfunction

  // A swap that must be taken. Its setup edge lies within the write.
  task automatic hist_swap(output realtime from, output realtime to, input bit read_next = 0);
    bit [31:0] value;
    from = $realtime;
    write_reg(RegHistCmd, 1);
    to = $realtime;
    if (read_next) read_reg(RegHistData, hist_first_word);
    hist_status(value);
    check((value & HistSwapDone) != 0 && (value & HistSwapRefused) == 0 &&
              ((value & HistActive) != 0) == !hist_active, $sformatf(
          "HIST_STATUS %08h after a swap from bank %0d", value, hist_active));
    write_reg(RegHistStatus, HistSwapDone);
    hist_active = !hist_active;
    hist_swaps_taken++;
  endtask

  // Close the interval, read the frozen bank, keep it for the check after
  // drain, and clear it for the next swap
  bit [31:0] hist_first_word;

  task automatic hist_close_interval(string tag, bit clear = 1, bit read_next = 0,
                                     bit counts_only = 0);
    tb_hist_read_t entry;
    realtime       from;
    realtime       to;
    hist_swap(from, to, read_next);
    entry.tag = tag;
    entry.open_from = hist_open_from;
    entry.open_to = hist_open_to;
    entry.close_from = from;
    entry.close_to = to;
    entry.restart = 0;
    if (counts_only) hist_read_counts(!hist_active, entry.ports);
    else hist_read_bank(!hist_active, entry.ports);
    hist_reads.push_back(entry);
    hist_open_from = from;
    hist_open_to = to;
    if (clear) hist_clear_bank();
  endtask

  task automatic hist_clear_bank();
    bit [31:0] value;
    realtime limit;
    write_reg(RegHistCmd, 2);
    limit = $realtime + 2000.0;
    do begin
      hist_status(value);
    end while ((value & HistClearDone) == 0 && $realtime < limit);
    check((value & (HistClearDone | HistReady)) == (HistClearDone | HistReady) &&
              (value & HistClearing) == 0, $sformatf("HIST_STATUS %08h after a clear", value));
    write_reg(RegHistStatus, HistClearDone);
  endtask

  // Every bank read against the model, once the log holds every SOF
  function automatic void hist_check_reads();
    foreach (hist_reads[i]) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (hist_reads[i].restart) hist.next_first[p] = -1;
        hist.check_interval(hist_reads[i].tag, p, hist_reads[i].ports[p], hist_reads[i].open_from,
                            hist_reads[i].open_to, hist_reads[i].close_from,
                            hist_reads[i].close_to);
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      check(hist.next_first[p] == hist.samples[p].size(), $sformatf(
            "port %0d: the banks read hold %0d of the model's %0d samples",
            p,
            hist.next_first[p],
            hist.samples[p].size()
            ));
    end
    hist_reads.delete();
  endfunction

  task automatic hist_finish(string tag);
    wait_ns(200.0);
    hist_close_interval(tag);
    hist_check_reads();
    hist_report(tag);
  endtask

  function automatic void hist_report(string tag);
    int binned;
    int causes[HistCauses];
    binned = 0;
    for (int o = 0; o < HistBins; o++) binned += hist.outcome_seen[o];
    for (int c = 0; c < HistCauses; c++) causes[c] = hist.outcome_seen[OutcomeCause+c];
    figure($sformatf("%s.samples", tag), $sformatf("%0d", hist.orders));
    figure($sformatf("%s.samples_binned", tag), $sformatf("%0d", binned));
    figure($sformatf("%s.underflow", tag), $sformatf("%0d", hist.outcome_seen[0]));
    figure($sformatf("%s.overflow", tag), $sformatf("%0d", hist.outcome_seen[HistBins-1]));
    figure($sformatf("%s.epoch_mismatch", tag), $sformatf("%0d", causes[CauseEpoch]));
    figure($sformatf("%s.port_unlocked", tag), $sformatf("%0d", causes[CausePortUnlocked]));
    figure($sformatf("%s.trigger_unlocked", tag), $sformatf("%0d", causes[CauseTriggerUnlocked]));
    figure($sformatf("%s.trigger_late", tag), $sformatf("%0d", causes[CauseLate]));
    figure($sformatf("%s.samples_either_way", tag), $sformatf("%0d", hist.unsettled_seen));
    figure($sformatf("%s.early_orders", tag), $sformatf("%0d", hist.early_orders));
    figure($sformatf("%s.early_binned", tag), $sformatf("%0d", hist.early_binned));
    figure($sformatf("%s.latencies_checked", tag), $sformatf("%0d", hist.accuracy_checked));
    figure($sformatf("%s.worst_latency_error_ns", tag), $sformatf("%.3f", hist.worst_accuracy_ns
           ));
    figure($sformatf("%s.early_stamps_checked", tag), $sformatf("%0d", hist.sideband_checked));
    figure($sformatf("%s.swaps", tag), $sformatf("%0d", hist_swaps_taken));
    check(hist.orders > 0, $sformatf("%s: no samples", tag));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Minimum-size frames at line rate on all four ports, both directions
  task automatic hist_line_rate_setup();
    beats_min = 8;
    beats_max = 8;
    speculative_pct = 100;
    two_step_pct = 0;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 0;
      ifg_mode[p] = 1;
      gap_min[p] = 0;
      gap_max[p] = 0;
    end
    set_rx_ptp(0, 0, 1);
    u_mem.set_latency(200);
    hist.trigger_pct = 100;
  endtask

  // RX first, so that the first orders already find triggers
  task automatic hist_traffic_on();
    for (int p = 0; p < NumPorts; p++) rx_on[p] = 1;
    wait_ns(200.0);
    traffic('1, 1);
  endtask

  task automatic hist_bring_up(longint bin_base[MaxPorts], int shift[MaxPorts]);
    bring_up(60.0, 40.0, 16);
    hist_start(bin_base, shift);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Natural latencies of about 100 to 135 ns, spread over a different
  // window on each port
  task automatic test_hist_line_rate();
    hist_line_rate_setup();
    two_step_pct = 3;
    hist_bring_up('{1536, 1600, 1400, 1700}, '{3, 2, 4, 1});
    two_step_service = 1;
    hist_traffic_on();
    wait_ns(20_000.0);
    drain();
    finish_two_step();
    hist_finish("hist_line_rate");
    figure("hist_line_rate.two_step_samples", $sformatf("%0d", hist_two_step_samples()));
    check(hist_two_step_samples() > 0, "hist_line_rate: no two-step frame gave a sample");
    begin
      tb_hist_bank_t words[MaxPorts];
      hist_read_bank(hist_active, words);
      check(bank_is_zero(words), "hist_line_rate: the active bank does not read 0");
    end
    closing_checks(1, "hist_line_rate");
    report_figures("hist_line_rate");
  endtask

  function automatic int hist_two_step_samples();
    int count;
    count = 0;
    for (int p = 0; p < NumPorts; p++) begin
      foreach (hist.samples[p][i]) if (hist.samples[p][i].two_step) count++;
    end
    return count;
  endfunction

  // A swap every few microseconds under full load, one order in five without
  // a trigger. The transfer after each
  // swap reads one port's BINNED, which must already count every sample the
  // old bank takes.
  task automatic test_hist_swaps();
    bit [31:0] value;
    hist_line_rate_setup();
    hist.trigger_pct = 80;
    hist.junk_untriggered = 1;
    hist_bring_up('{1536, 1600, 1400, 1700}, '{3, 2, 4, 1});
    hist_traffic_on();
    for (int i = 0; i < 8; i++) begin
      int p;
      p = i % NumPorts;
      wait_ns(real'($urandom_range(3000, 500)));
      write_reg(RegHistAddr, (32'(hist_active) << 12) | (32'(p) << 7) | 32'(HistBinned));
      hist_close_interval($sformatf("hist_swaps.%0d", i), 1, 1);
      check(hist_reads[$].ports[p].count == hist_first_word, $sformatf(
            "hist_swaps.%0d: port %0d BINNED read %0d in the transfer after the swap, %0d later",
            i,
            p,
            hist_first_word,
            hist_reads[$].ports[p].count
            ));
    end
    drain();
    hist_finish("hist_swaps");
    closing_checks(1, "hist_swaps");
    report_figures("hist_swaps");
  endtask

  // Latencies spread over a target range, every value of which is a
  // bin edge at k = 0, and every eighth at k = 3
  longint hist_edge_hits[longint];

  function automatic void hist_count_edges(longint bin_base, int shift, string tag);
    int missed;
    longint latency;
    hist_edge_hits.delete();
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < hist.samples[p].size(); i++) begin
        if (hist.samples[p][i].base != bin_base || hist.samples[p][i].width_log2 != shift) continue;
        if (hist.outcome_at(p, i, latency) < HistBins) hist_edge_hits[latency]++;
      end
    end
    missed = 0;
    for (int n = 0; n <= HistMiddleBins; n++) begin
      if (!hist_edge_hits.exists(bin_base + (longint'(n) << shift))) missed++;
    end
    if (!hist_edge_hits.exists(bin_base + (longint'(HistMiddleBins) << shift) - 1)) missed++;
    if (!hist_edge_hits.exists(bin_base - 1)) missed++;
    figure($sformatf("%s.edges_missed", tag), $sformatf("%0d", missed));
    check(missed == 0, $sformatf(
          "%s: %0d of the bin edges were never hit, more samples are needed", tag, missed));
  endfunction

  task automatic hist_edge_phase(string tag, longint bin_base, int shift, longint low,
                                 longint high, real run_ns);
    longint bases[MaxPorts];
    int     shifts[MaxPorts];
    for (int p = 0; p < MaxPorts; p++) begin
      bases[p]  = bin_base;
      shifts[p] = shift;
    end
    hist_edge_phase_ports(tag, bases, shifts, low, high, run_ns);
  endtask

  task automatic hist_edge_phase_ports(string tag, longint bin_base[MaxPorts],
                                       int shift[MaxPorts], longint low, longint high,
                                       real run_ns);
    for (int p = 0; p < NumPorts; p++) hist_settings(p, bin_base[p], shift[p]);
    hist.target_low  = low;
    hist.target_high = high;
    hist_traffic_on();
    wait_ns(run_ns);
    drain();
    wait_ns(200.0);
    hist_close_interval(tag);
  endtask

  task automatic test_hist_edges();
    longint top;
    hist_line_rate_setup();
    hist_bring_up('{0, 0, 0, 0}, '{0, 0, 0, 0});

    // 1/16 ns bins: every latency is an edge
    hist_edge_phase("hist_edges.k0", 1600, 0, 1600 - 24, 1600 + 62 + 24, 10_000.0);

    // 0.5 ns bins over 31 ns
    hist_edge_phase("hist_edges.k3", 1600, 3, 1600 - 40, 1600 + 496 + 40, 40_000.0);

    // Around the clamp, with the last bins just below it
    top = HistSaturation;
    hist_edge_phase("hist_edges.clamp", top - 40, 0, top - 80, top + 80, 6_000.0);

    // A latency of 0 is binned and one of -1 is late
    hist_edge_phase("hist_edges.zero", 0, 0, -48, 110, 6_000.0);

    // Extreme settings: the base at the clamp, the widest bins, a base at
    // the last value below the clamp
    hist_edge_phase_ports("hist_edges.extremes", '{top, 0, 1600, top - 1}, '{31, 31, 28, 0},
                          top - 3000, top + 3000, 6_000.0);
    hist_check_reads();
    begin
      longint raw;
      int     zero_hits;
      int     minus_one_hits;
      zero_hits = 0;
      minus_one_hits = 0;
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < hist.samples[p].size(); i++) begin
          if (hist.samples[p][i].base != 0 || hist.samples[p][i].width_log2 != 0) continue;
          if (!hist.raw_at(p, i, raw)) continue;
          if (raw == 0) zero_hits++;
          if (raw == -1) minus_one_hits++;
        end
      end
      figure("hist_edges.zero_latencies", $sformatf("%0d", zero_hits));
      figure("hist_edges.minus_one_latencies", $sformatf("%0d", minus_one_hits));
      check(zero_hits > 0 && minus_one_hits > 0, $sformatf(
            "hist_edges.zero: latencies 0 and -1 seen %0d and %0d times", zero_hits, minus_one_hits
            ));
    end
    hist_count_edges(1600, 0, "hist_edges.k0");
    hist_count_edges(1600, 3, "hist_edges.k3");
    hist_edge_hits.delete();
    begin
      longint latency;
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < hist.samples[p].size(); i++) begin
          if (hist.samples[p][i].base == top - 40 && hist.outcome_at(p, i, latency) < HistBins)
            hist_edge_hits[latency]++;
        end
      end
      check(hist_edge_hits.exists(top - 41) && hist_edge_hits.exists(top - 40) &&
                hist_edge_hits.exists(top - 1) && hist_edge_hits.exists(top), $sformatf(
            "hist_edges.clamp: latencies 2^28 - 42, - 41, - 2 and the clamp seen %0d, %0d, %0d and %0d times",
            hist_edge_hits.exists(top - 41) ? hist_edge_hits[top-41] : 0,
            hist_edge_hits.exists(top - 40) ? hist_edge_hits[top-40] : 0,
            hist_edge_hits.exists(top - 1) ? hist_edge_hits[top-1] : 0,
            hist_edge_hits.exists(top) ? hist_edge_hits[top] : 0
            ));
    end
    hist_report("hist_edges");
    closing_checks(1, "hist_edges");
    report_figures("hist_edges");
  endtask

  // RX frames of 8 to 24 beats, and triggers only from frames still arriving
  task automatic test_hist_early();
    hist_line_rate_setup();
    set_rx_ptp(0, 0, 0);
    hist.in_flight_only = 1;
    hist_bring_up('{1536, 1536, 1536, 1536}, '{3, 3, 3, 3});
    hist_traffic_on();
    wait_ns(15_000.0);
    drain();
    hist_finish("hist_early");
    check(hist.early_binned > 100 && hist.early_binned == hist.early_orders, $sformatf(
          "hist_early: %0d of %0d orders sent before their trigger frame ended were binned",
          hist.early_binned,
          hist.early_orders
          ));
    closing_checks(1, "hist_early");
    report_figures("hist_early");
  endtask

  // Older by just over 1 s, 2.5 s and 3.5 s, and later by 1 us and 1 s
  longint hist_cause_shifts[5] = '{
      SixteenthsPerSec + 64'sd1600,
      SixteenthsPerSec * 5 / 2,
      SixteenthsPerSec * 7 / 2,
      -64'sd16000,
      -SixteenthsPerSec
  };

  // One plan of each kind, then a plain order
  task automatic hist_plan_round(int p);
    tb_hist_plan_t plan;
    plan.target = 0;
    plan.epoch_add = 0;
    plan.unlocked = 0;
    plan.source = -1;
    foreach (hist_cause_shifts[i]) begin
      plan.value = hist_cause_shifts[i];
      hist.plans[p].push_back(plan);
    end
    plan.value = 0;
    plan.epoch_add = 1;
    hist.plans[p].push_back(plan);
    plan.epoch_add = 0;
    plan.unlocked = 1;
    hist.plans[p].push_back(plan);
    plan.unlocked = 0;
    hist.plans[p].push_back(plan);
  endtask

  function automatic int hist_second_crossings();
    int crossings;
    longint latency;
    crossings = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < hist.samples[p].size(); i++) begin
        tb_hist_sample_t s;
        longint k;
        s = hist.samples[p][i];
        k = ptp.frame_key(p, s.frame_id);
        if (s.shift != 0 || !ptp.sof_log_time.exists(k)) continue;
        if (hist.outcome_at(p, i, latency) < HistBins &&
            (ptp.sof_log_time[k].sec % 4) != longint'(s.trigger.sec))
          crossings++;
      end
    end
    return crossings;
  endfunction

  task automatic test_hist_causes();
    int crossings;
    hist_line_rate_setup();
    hist_bring_up('{1536, 1536, 1536, 1536}, '{4, 4, 4, 4});
    hist_traffic_on();
    wait_ns(2000.0);

    // Directed triggers: too old, late, other epoch, unlocked
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < NumPorts; p++) hist_plan_round(p);
      wait_ns(500.0);
    end
    wait_ns(1000.0);

    // A time write just before a second that ends in binary 11: the step
    // changes the epoch, and 15 us later orders in the next second carry
    // triggers from the one before
    time_write(64'd1023, 32'd999_985_000);
    wait_step_done();
    calibrate_time();
    wait_ns(16_000.0);

    // Port 2 reset: its SOFs unlocked until it locks again, its RX stamps
    // unlocked as triggers for the others
    port_rst_n[2] = 1'b0;
    wait_ns(60.0);
    port_rst_n[2] = 1'b1;
    port_locked[2] = 0;
    wait_locked(4'b0100, 300.0);
    wait_included(8'hFF, 40.0);
    wait_ns(3000.0);
    drain();
    hist_finish("hist_causes");
    crossings = hist_second_crossings();
    figure("hist_causes.second_crossings", $sformatf("%0d", crossings));
    check(crossings > 0, "hist_causes: no binned sample had its trigger in the second before");
    for (int c = 0; c < HistCauses; c++) begin
      check(hist.outcome_seen[OutcomeCause+c] > 0, $sformatf(
            "hist_causes: no sample counted as %s", hist.outcome_name(OutcomeCause + c)));
    end
    check(hist.outcome_seen[HistBins-1] > 0, "hist_causes: no clamped sample");
    closing_checks(0, "hist_causes");
    report_figures("hist_causes");
  endtask

  // Every sample of every port in bin 1, with ports 0 and 2 aligned and
  // ports 1 and 3 sweeping across them
  task automatic test_hist_same_bin();
    set_port_clock(1, 100.0, 0.0);
    set_port_clock(3, -100.0, 0.0);
    hist_line_rate_setup();
    hist_bring_up('{0, 0, 0, 0}, '{27, 27, 27, 31});
    hist_traffic_on();
    wait_ns(30_000.0);
    drain();
    hist_finish("hist_same_bin");
    for (int p = 0; p < NumPorts; p++) begin
      check(hist.samples[p].size() > 500, $sformatf(
            "hist_same_bin: only %0d samples on port %0d", hist.samples[p].size(), p));
    end
    closing_checks(1, "hist_same_bin");
    report_figures("hist_same_bin");
  endtask

  // Swaps refused, clears and reads that meet, reads under load
  task automatic test_hist_host();
    bit [31:0]     value;
    bit [31:0]     words_before[$];
    tb_hist_bank_t first[MaxPorts];
    tb_hist_bank_t again[MaxPorts];
    tb_hist_bank_t zero[MaxPorts];
    realtime       from;
    realtime       to;
    longint        clear_cycle;
    realtime       clear_start;
    int            entries;
    hist_line_rate_setup();
    hist_bring_up('{1536, 1600, 1400, 1700}, '{3, 2, 4, 1});
    hist_read_settings();
    hist_traffic_on();
    wait_ns(3000.0);

    // Swap taken, then refused while the frozen bank is not clean
    hist_swap(from, to);
    write_reg(RegHistCmd, 1);
    hist_status(value);
    check((value & HistSwapRefused) != 0 && (value & HistSwapDone) == 0 &&
              ((value & HistActive) != 0) == hist_active && (value & HistReady) == 0, $sformatf(
          "HIST_STATUS %08h after a swap with the frozen bank not cleared", value));
    write_reg(RegHistStatus, HistSwapRefused);

    // Read the frozen bank twice under load: both reads the same
    hist_read_bank(!hist_active, first);
    hist_read_bank(!hist_active, again);
    check(first == again, "hist_host: two reads of the frozen bank under load differ");

    // The active bank reads 0, and the address wraps from port 3 to port 0
    hist_read_bank(hist_active, zero);
    check(bank_is_zero(zero), "hist_host: the active bank does not read 0");
    write_reg(RegHistAddr, (32'(!hist_active) << 12) | (32'd3 << 7) | 32'd70);
    for (int i = 0; i < 8; i++) begin
      read_reg(RegHistData, value);
      words_before.push_back(value);
    end
    check(words_before[3] == first[3].lost && words_before[4] == first[0].bin_counts[0] &&
              words_before[7] == first[0].bin_counts[3], $sformatf(
          "hist_host: words read across the port 3 to port 0 wrap are %p", words_before));
    read_reg(RegHistAddr, value);
    check(value == ((32'(!hist_active) << 12) | 32'd4), $sformatf(
          "HIST_ADDR %08h after reading on from port 3 index 70", value));
    write_reg(RegHistAddr, (32'(!hist_active) << 12) | 32'd74);
    read_reg(RegHistData, value);
    check(value == 0, $sformatf("hist_host: index 74 reads %08h", value));
    read_reg(RegHistAddr, value);
    check(value == ((32'(!hist_active) << 12) | (32'd1 << 7)), $sformatf(
          "HIST_ADDR %08h after a read of port 0 index 74", value));
    write_reg(RegHistAddr, (32'(!hist_active) << 12) | (32'd3 << 7) | 32'd127);
    read_reg(RegHistData, value);
    check(value == 0, $sformatf("hist_host: index 127 reads %08h", value));
    read_reg(RegHistAddr, value);
    check(value == (32'(!hist_active) << 12), $sformatf(
          "HIST_ADDR %08h after a read of port 3 index 127", value));

    // Clear under load: reads return 0 and a swap is refused until it ends.
    // It is held up one cycle by every entry binned meanwhile.
    clear_start = $realtime;
    write_reg(RegHistCmd, 2);
    clear_cycle = core_cycle;
    hist_status(value);
    check((value & HistClearing) != 0 && (value & HistReady) == 0, $sformatf(
          "HIST_STATUS %08h just after a clear", value));
    write_reg(RegHistAddr, 32'(!hist_active) << 12);
    read_reg(RegHistData, value);
    check(value == 0, $sformatf("hist_host: bin 0 of a bank being cleared reads %08h", value));
    write_reg(RegHistCmd, 1);
    hist_status(value);
    check((value & HistSwapRefused) != 0 && ((value & HistActive) != 0) == hist_active &&
              (value & HistClearing) != 0, $sformatf(
          "HIST_STATUS %08h after a swap during a clear", value));
    write_reg(RegHistStatus, HistSwapRefused);
    do begin
      hist_status(value);
    end while ((value & HistClearing) != 0 && core_cycle < clear_cycle + 1000);
    entries = 0;
    for (int p = 0; p < NumPorts; p++) begin
      foreach (hist.samples[p][i]) begin
        if (hist.samples[p][i].t >= clear_start - HistBankDelayNs) entries++;
      end
    end
    figure("hist_host.loaded_clear_cycles_seen", $sformatf("%0d", core_cycle - clear_cycle));
    figure("hist_host.loaded_clear_entries_at_most", $sformatf("%0d", entries));
    check(core_cycle - clear_cycle >= 126 && core_cycle - clear_cycle <= 129 + entries + 8,
          $sformatf(
          "hist_host: a clear under load ended %0d cycles after its write, with at most %0d entries binned meanwhile",
          core_cycle - clear_cycle,
          entries
          ));
    check((value & (HistClearDone | HistReady)) == (HistClearDone | HistReady), $sformatf(
          "HIST_STATUS %08h after the clear", value));
    write_reg(RegHistStatus, HistClearDone);
    hist_read_bank(!hist_active, zero);
    check(bank_is_zero(zero), "hist_host: the cleared bank does not read 0");

    // The first bank is kept for the check
    begin
      tb_hist_read_t entry;
      entry.tag = "hist_host.first";
      entry.open_from = hist_open_from;
      entry.open_to = hist_open_to;
      entry.close_from = from;
      entry.close_to = to;
      entry.restart = 0;
      entry.ports = first;
      hist_reads.push_back(entry);
      hist_open_from = from;
      hist_open_to = to;
    end

    // Swap and clear in one write: the clear starts, the swap is refused
    wait_ns(2000.0);
    hist_close_interval("hist_host.second", 0);
    write_reg(RegHistCmd, 3);
    hist_status(value);
    check((value & HistSwapRefused) != 0 && (value & HistClearing) != 0 &&
              ((value & HistActive) != 0) == hist_active, $sformatf(
          "HIST_STATUS %08h after swap and clear in one write", value));
    write_reg(RegHistStatus, HistSwapRefused);
    do begin
      hist_status(value);
    end while ((value & HistClearing) != 0);
    write_reg(RegHistStatus, HistClearDone);
    wait_ns(2000.0);

    // Disabled under load: the next bank gets nothing until the enable
    begin
      tb_hist_read_t entry;
      entry.tag = "hist_host.disabled";
      entry.open_from = hist_open_from;
      entry.open_to = hist_open_to;
      entry.close_from = $realtime;
      write_reg(RegHistCtrl, 0);
      entry.close_to = $realtime;
      entry.restart = 0;
      wait_ns(1000.0);

      // irq follows SWAP_DONE and CLEAR_DONE once they are enabled. A STATUS
      // enable whose bit stays clear keeps the bench's own irq check off.
      write_reg(RegIntEn, 32'(1) << StatusDmaError);
      write_reg(RegHistIntEn, HistSwapDone | HistClearDone);
      cycles(2);
      check(irq === 1'b0, "hist_host: irq high with no HIST_STATUS event");
      from = $realtime;
      write_reg(RegHistCmd, 1);
      to = $realtime;
      cycles(1);
      check(irq === 1'b1, "hist_host: irq low after SWAP_DONE with its enable set");
      hist_status(value);
      check((value & HistSwapDone) != 0 && ((value & HistActive) != 0) == !hist_active,
            $sformatf("HIST_STATUS %08h after a swap with the unit disabled", value));
      write_reg(RegHistStatus, HistSwapDone);
      cycles(2);
      check(irq === 1'b0, "hist_host: irq high after SWAP_DONE was cleared");
      hist_active = !hist_active;
      hist_swaps_taken++;
      hist_read_bank(!hist_active, entry.ports);
      hist_reads.push_back(entry);
      // With no entries the clear takes 129 cycles, and a second clear
      // written meanwhile does not restart it
      write_reg(RegHistCmd, 2);
      clear_cycle = core_cycle;
      cycles(40);
      write_reg(RegHistCmd, 2);
      while (core_cycle < clear_cycle + 120) @(posedge clk);
      check(irq === 1'b0, "hist_host: irq high while the clear runs");
      while (core_cycle < clear_cycle + 136) @(posedge clk);
      check(irq === 1'b1, "hist_host: irq low 136 cycles after a clear with no entries");
      hist_status(value);
      check((value & (HistClearDone | HistReady | HistClearing)) == (HistClearDone | HistReady),
            $sformatf("HIST_STATUS %08h after a clear", value));
      write_reg(RegHistStatus, HistClearDone);
      cycles(2);
      check(irq === 1'b0, "hist_host: irq high after CLEAR_DONE was cleared");
      write_reg(RegHistIntEn, 0);
      write_reg(RegIntEn, 0);
      wait_ns(1500.0);
      hist_open_from = $realtime;
      write_reg(RegHistCtrl, 1);
      hist_open_to = $realtime;
    end
    wait_ns(2000.0);
    drain();
    wait_ns(200.0);
    hist_close_interval("hist_host.enabled");
    hist_reads[$].restart = 1;
    hist_check_reads();
    hist_report("hist_host");
    closing_checks(1, "hist_host");
    report_figures("hist_host");
  endtask

  // Each port reset alone, then the core reset alone, all under traffic
  task automatic test_hist_resets();
    bit            err;
    logic   [31:0] data;
    bit     [31:0] value;
    tb_hist_bank_t words[MaxPorts];
    hist_line_rate_setup();
    hist_bring_up('{1536, 1600, 1400, 1700}, '{3, 2, 4, 1});
    hist_traffic_on();
    for (int p = 0; p < NumPorts; p++) begin
      wait_ns(2000.0);
      port_rst_n[p] = 1'b0;
      wait_ns(60.0);
      port_rst_n[p] = 1'b1;
      port_locked[p] = 0;
      wait_locked(NumPorts'(1) << p, 300.0);
      wait_included(8'hFF, 40.0);
    end
    wait_ns(2000.0);
    drain();
    hist_finish("hist_resets.ports");

    // Bank 1 active and filling when the core reset falls, bank 0 frozen
    // and holding the port resets' samples
    hist_traffic_on();
    wait_ns(3000.0);
    core_reset_pulse();
    hist.clear();
    hist.on = 0;
    @(posedge clk);
    u_apb.transfer(1'b0, ApbAddrWidth'(RegHistStatus), 32'h0, 4'h0, data, err, 1'b1);
    check(data == (HistInit | HistClearing) && !err, $sformatf(
          "HIST_STATUS %08h in the first cycle after the core reset", data));
    write_reg(RegHistCmd, 1);
    hist_status(value);
    check(value == (HistInit | HistClearing | HistSwapRefused), $sformatf(
          "HIST_STATUS %08h after a swap during the reset clear", value));
    write_reg(RegHistStatus, HistSwapRefused);
    hist_read_bank(1, words);
    check(bank_is_zero(words), "hist_resets: bank 1 does not read 0 during the reset clear");
    hist_wait_ready();
    hist_read_settings();
    hist_read_bank(1, words);
    check(bank_is_zero(words), "hist_resets: bank 1 does not read 0 after the reset clear");

    host_setup(RingBase + 64'h10_0000, 16);
    time_write(64'd2000, 32'd100);
    wait_step_done();
    calibrate_time();
    configure_ports(60.0, 40.0);
    wait_locked('1);
    wait_included(8'hFF, 40.0);
    hist_reads.delete();
    hist_swaps_taken = 0;
    hist_start('{1536, 1600, 1400, 1700}, '{3, 2, 4, 1});
    wait_ns(4000.0);
    drain();
    hist_finish("hist_resets.core");
    closing_checks(0, "hist_resets");
    report_figures("hist_resets");
  endtask

  // Ports disabled and enabled under load, one of them with a new egress
  // latency: a SOF taken while its port is disabled gives no sample, and the
  // port is unlocked until it has been acquired and locked again
  task automatic test_hist_port_enable();
    hist_line_rate_setup();
    hist_bring_up('{1536, 1600, 1400, 1700}, '{3, 2, 4, 1});
    hist_traffic_on();
    wait_ns(3000.0);
    hist_close_interval("hist_port_enable.before");
    write_reg(port_reg(1, PortCtrl), 0);
    port_locked[1] = 0;
    wait_ns(1500.0);
    write_reg(port_reg(1, PortEgress), $rtoi(80.0 * 256.0));
    write_reg(port_reg(1, PortCtrl), 1);
    wait_ns(1000.0);
    write_reg(port_reg(3, PortCtrl), 0);
    port_locked[3] = 0;
    wait_ns(200.0);
    write_reg(port_reg(3, PortCtrl), 1);
    wait_locked(4'b1010, 300.0);
    wait_included(8'hFF, 40.0);
    wait_ns(3000.0);
    drain();
    hist_finish("hist_port_enable");
    closing_checks(0, "hist_port_enable");
    report_figures("hist_port_enable");
  endtask

  // Swaps as fast as the host can clear, with only the counts after the bins
  // read, so that many samples fall near a swap
  task automatic test_hist_rapid();
    hist_line_rate_setup();
    hist_bring_up('{1536, 1600, 1400, 1700}, '{3, 2, 4, 1});
    hist_traffic_on();
    for (int i = 0; i < 40; i++) begin
      hist_close_interval($sformatf("hist_rapid.%0d", i), 1, 0, 1);

      // Let the host's ring reads in
      wait_ns(150.0);
    end
    drain();
    hist_finish("hist_rapid");
    closing_checks(1, "hist_rapid");
    report_figures("hist_rapid");
  endtask

  // Frames of random length with random gaps and backpressure, so that the
  // ports and the RX frames drift against each other, and random settings
  task automatic test_hist_random();
    longint bin_base[MaxPorts];
    int     shift[MaxPorts];
    beats_min = 8;
    beats_max = 24;
    speculative_pct = 70;
    two_step_pct = 3;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 20;
      gap_min[p] = 0;
      gap_max[p] = 6;
      bin_base[p] = longint'($urandom_range(2000, 1200));
      shift[p] = $urandom_range(6, 0);
    end
    set_rx_ptp(0, 0, 0);
    u_mem.set_stall(10);
    u_mem.set_latency(200);
    hist.trigger_pct = 90;
    hist.junk_untriggered = 1;
    hist_bring_up(bin_base, shift);
    two_step_service = 1;
    hist_traffic_on();
    for (int i = 0; i < 3; i++) begin
      wait_ns(real'($urandom_range(8000, 2000)));
      hist_close_interval($sformatf("hist_random.%0d", i));
    end
    wait_ns(3000.0);
    drain();
    finish_two_step();
    hist_finish("hist_random");
    closing_checks(1, "hist_random");
    report_figures("hist_random");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  initial begin
    wait (test_started);
    if (test_name == "hist_port_enable") begin
      test_hist_port_enable();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_rapid") begin
      test_hist_rapid();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_random") begin
      test_hist_random();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_line_rate") begin
      test_hist_line_rate();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_swaps") begin
      test_hist_swaps();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_edges") begin
      test_hist_edges();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_early") begin
      test_hist_early();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_causes") begin
      test_hist_causes();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_same_bin") begin
      test_hist_same_bin();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_host") begin
      test_hist_host();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "hist_resets") begin
      test_hist_resets();
      test_finished = 1;
    end
  end
