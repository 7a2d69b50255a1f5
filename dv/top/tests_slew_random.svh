// Random slew writes at the rate bounds

  function automatic bit slew_random_test(string name);
    return name inside {"slew_random_up", "slew_random_down", "slew_random_minimal"};
  endfunction

  typedef enum int {
    SlewGapDense,
    SlewGapMedium,
    SlewGapLong
  } slew_gap_e;

  typedef enum int {
    SlewDense,
    SlewTrains,
    SlewMedium,
    SlewMixed
  } slew_kind_e;

  // Stretches in order: kind, signs against FREQ_ADJ or random, writes
  task automatic slew_plan(int index, output slew_kind_e kind, output bit against,
                           output int writes);
    case (index)
      0: {kind, against, writes} = {SlewDense, 1'b1, 32'd48};
      1: {kind, against, writes} = {SlewTrains, 1'b0, 32'd36};
      2: {kind, against, writes} = {SlewMedium, 1'b1, 32'd24};
      3: {kind, against, writes} = {SlewMixed, 1'b0, 32'd30};
      4: {kind, against, writes} = {SlewTrains, 1'b1, 32'd96};
      5: {kind, against, writes} = {SlewDense, 1'b0, 32'd48};
      6: {kind, against, writes} = {SlewMixed, 1'b1, 32'd30};
      7: {kind, against, writes} = {SlewMedium, 1'b0, 32'd24};
      8: {kind, against, writes} = {SlewTrains, 1'b1, 32'd96};
      9: {kind, against, writes} = {SlewDense, 1'b1, 32'd48};
      10: {kind, against, writes} = {SlewMixed, 1'b0, 32'd30};
      default: {kind, against, writes} = {SlewTrains, 1'b1, 32'd96};
    endcase
  endtask

  // Gap bands between write completions, in core cycles
  localparam int SlewDenseMin = 81;
  localparam int SlewDenseMax = 260;
  localparam int SlewMediumMax = 1000;
  localparam int SlewTrainMediumMin = 340;
  localparam int SlewTrainMediumMax = 600;
  localparam int SlewTightMax = 110;
  localparam int SlewBurstMin = 85;
  localparam int SlewBurstMax = 87;

  localparam int SlewOffsetMaxNs = 300;
  localparam int SlewZeroPct = 6;
  localparam int SlewRateWritePct = 10;
  localparam int SlewAgainstPct = 90;
  localparam int SlewRandomActiveBit = 5;

  // Slew timing from the specification, in core cycles
  localparam int SlewPortsCycles = 85;
  localparam int SlewReadyMax = 100;
  localparam int SlewLead = 256;
  localparam int SlewTail = 257;
  localparam int SlewApbCycles = 3;

  // Where the design's slew active bit may clear against the model's: the
  // extra may be ready anywhere in its 100 cycles, and a read takes 4
  localparam int SlewClearSlack = 104;
  localparam int SlewPollCycles = 16;
  localparam real SlewLockPollNs = 2500.0;
  localparam real SlewCycleNs = 1000.0 / CoreMhz;

  typedef struct {
    longint cycle;
    int     offset_ns;
    longint extra;
    bit     ends;
  } slew_write_t;

  slew_write_t slew_writes            [$];
  realtime     slew_last_t;
  bit          slew_polling;
  int          slew_train_left;
  bit          slew_train_first;
  int          slew_burst_left;
  real         slew_stretch_worst_ns;
  int          slew_in_lead;
  int          slew_most_in_lead;
  int          slew_band_count        [3];
  int          slew_zero_writes;
  int          slew_rate_writes;
  int          slew_low_rates;
  int          slew_idle_checks;
  int          slew_worst_idle_cycles;
  int          slew_unlocked_reads    [MaxPorts];
  real         slew_worst_phase_ns    [MaxPorts];
  int          slew_rate_now;

  // Model's slew active bit, and the cycle it last cleared
  bit          slew_watch;
  bit          slew_model_active;
  longint      slew_model_clear_cycle;

  always @(posedge clk) begin
    if (slew_watch) begin
      automatic bit active = phc.slew_active();
      if (slew_model_active && !active) slew_model_clear_cycle = core_cycle;
      slew_model_active = active;
    end
  end

  // Lock flag of every RX sideband, in the order the PTP model takes them
  bit slew_rx_locked[NumPorts][$];

  for (genvar p = 0; p < NumPorts; p++) begin : g_slew_rx
    always @(posedge port_clk[p]) begin
      if ((port_rst_n[p] | rx_mac_free[p]) && rx_client[p].tvalid && rx_client[p].tlast &&
          rx_ptp_mode[p])
        slew_rx_locked[p].push_back(rx_client[p].stamp.valid && rx_client[p].stamp.locked);
    end
  end

  function automatic int slew_cycles_since(realtime t);
    return $rtoi(($realtime - t) / SlewCycleNs + 0.5);
  endfunction

  function automatic longint slew_extra_now();
    return longint'($rtoi(real'(regs.addend_base) * real'(slew_rate_now) * 1.0e-6));
  endfunction

  // Cycles for which an offset adds the extra
  function automatic longint slew_run_cycles(int offset_ns, longint extra);
    longint left;
    left = longint'(offset_ns < 0 ? -offset_ns : offset_ns) * NfPerNs;
    return (left + extra - 1) / extra;
  endfunction

  // Port lock and filtered error, polled under the writes
  task automatic slew_poll_locks(string tag);
    bit [31:0] value;
    real       phase_ns;
    while (slew_polling) begin
      for (int p = 0; p < NumPorts; p++) begin
        read_reg(port_reg(p, PortStatus), value);
        if (!value[PortLockedBit]) begin
          if (slew_unlocked_reads[p] == 0)
            check(0, $sformatf("%s: port %0d unlocked (PORT_STATUS %02h)", tag, p, value[7:0]));
          slew_unlocked_reads[p]++;
        end
        read_reg(port_reg(p, PortPhaseErr), value);
        phase_ns = real'(int'(value)) / 65536.0;
        if (magnitude(phase_ns) > slew_worst_phase_ns[p])
          slew_worst_phase_ns[p] = magnitude(phase_ns);
      end
      wait_ns(SlewLockPollNs);
    end
  endtask

  // Time against the model, which is then moved onto the design's time. The
  // extra may be ready anywhere in the first 100 cycles after a write, where
  // the model takes one point, so each slew that is ended in its lead can
  // leave the two a few cycles of extra apart.
  task automatic slew_time_check(string tag, bit anchor);
    tb_time_t seen;
    tb_time_t expected;
    bit       valid;
    real      difference;
    read_time(seen, expected, valid);
    difference = tb_diff_ns(seen, expected);
    if (magnitude(difference) > slew_stretch_worst_ns)
      slew_stretch_worst_ns = magnitude(difference);
    if (magnitude(difference) > worst_time_read_ns) worst_time_read_ns = magnitude(difference);
    check(valid && magnitude(difference) < 0.5, $sformatf(
          "%s: PHC read %s, model %s (%.3f ns)", tag, tb_str(seen), tb_str(expected), difference));
    if (anchor) phc.calibrate(tb_sub(seen, expected));
  endtask

  // Slew active bit polled until it clears, which must fall where the model's
  // does. limit counts from the call.
  task automatic slew_wait_idle(string tag, int limit);
    bit     [31:0] value;
    longint        start;
    longint        last_set;
    longint        first_clear;
    int            outside;
    start = core_cycle;
    last_set = -1;
    forever begin
      read_reg(RegPhcStatus, value);
      if (!value[SlewRandomActiveBit] || core_cycle - start > limit) break;
      last_set = core_cycle;
      cycles(SlewPollCycles);
    end
    first_clear = core_cycle;
    check(!value[SlewRandomActiveBit], $sformatf(
          "%s: slew still active %0d cycles after the write that should end it", tag,
          first_clear - start));
    while (slew_model_active && core_cycle - first_clear < SlewClearSlack) cycles(1);
    outside = 0;
    if (slew_model_active) outside = SlewClearSlack + 1;
    else if (slew_model_clear_cycle > first_clear)
      outside = int'(slew_model_clear_cycle - first_clear);
    else if (last_set >= 0 && slew_model_clear_cycle <= last_set)
      outside = int'(last_set - slew_model_clear_cycle) + 1;
    slew_idle_checks++;
    if (outside > slew_worst_idle_cycles) slew_worst_idle_cycles = outside;
    check(outside <= SlewClearSlack, $sformatf(
          "%s: slew active bit cleared between cycles %0d and %0d, the model's %s", tag,
          last_set, first_clear, slew_model_active ? $sformatf(
          "still set at %0d", core_cycle) : $sformatf("at %0d", slew_model_clear_cycle)));
  endtask

  // One SLEW_OFFSET write, gap cycles after the last one completed. A write
  // is taken to end the running slew once the ports have its extra, from 85
  // cycles after its write until 256 cycles before its offset runs out. An
  // earlier write restarts the computation and ends nothing.
  task automatic slew_write(int gap, int offset_ns);
    slew_write_t entry;
    int          wait_cycles;
    wait_cycles = gap - slew_cycles_since(slew_last_t) - SlewApbCycles;
    if (wait_cycles > 0) cycles(wait_cycles);
    write_reg(RegSlewOffset, 32'(offset_ns));
    slew_last_t = $realtime;
    entry.cycle = core_cycle;
    entry.offset_ns = offset_ns;
    entry.extra = slew_extra_now();
    entry.ends = 0;
    if (slew_writes.size() > 0) begin
      slew_write_t previous;
      longint      since;
      previous = slew_writes[$];
      since = entry.cycle - previous.cycle;
      entry.ends = previous.offset_ns != 0 && since >= SlewPortsCycles &&
          since <= slew_run_cycles(previous.offset_ns, previous.extra) - SlewLead;
    end
    if (entry.offset_ns == 0) slew_zero_writes++;
    slew_writes.push_back(entry);

    // Slews ended inside one 256-cycle lead
    if (entry.ends) begin
      int chain;
      chain = 1;
      for (int i = slew_writes.size() - 2; i >= 0; i--) begin
        if (entry.cycle - slew_writes[i].cycle >= SlewLead) break;
        if (slew_writes[i].ends) chain++;
      end
      if (chain > 1) slew_in_lead++;
      if (chain > slew_most_in_lead) slew_most_in_lead = chain;
    end
  endtask

  // Against FREQ_ADJ, a slew that the next write ends in its lead goes
  // against it and one that runs goes with it, so the ended slews push the
  // ports the way the PHC already runs fastest
  function automatic int slew_sign(int sign, bit against, slew_gap_e band);
    if (!against) return $urandom_range(1, 0) ? 1 : -1;
    if (band != SlewGapDense) sign = -sign;
    return ($urandom_range(99, 0) < SlewAgainstPct) ? -sign : sign;
  endfunction

  // Half the dense gaps are kept to 110 cycles or less, so that several
  // slews are ended within one lead, and in dense stretches one in ten starts
  // three gaps of 85 to 87 cycles, so that the slews ended within one lead
  // fill the PHC's queue. The first of a train is
  // longer, so that the ports have the slew it ends for longer.
  function automatic int slew_dense_gap(slew_kind_e kind);
    if (slew_train_first) begin
      slew_train_first = 0;
      return $urandom_range(SlewDenseMax, SlewTightMax + 1);
    end
    if (slew_burst_left == 0 && kind == SlewDense && $urandom_range(9, 0) == 0)
      slew_burst_left = 3;
    if (slew_burst_left > 0) begin
      slew_burst_left--;
      return $urandom_range(SlewBurstMax, SlewBurstMin);
    end
    return $urandom_range($urandom_range(1, 0) ? SlewTightMax : SlewDenseMax, SlewDenseMin);
  endfunction

  // Band of the gap after a write. A train is a medium gap of 340 to 600
  // cycles, in which time takes the slew for a whole lead, followed by one or
  // two dense gaps. The first write of the train ends that slew, and the next
  // ones end slews that the ports have only just been given while time is
  // still taking the first.
  function automatic slew_gap_e slew_band(slew_kind_e kind);
    int draw;
    draw = $urandom_range(99, 0);
    case (kind)
      SlewDense: return (draw < 80) ? SlewGapDense : (draw < 95) ? SlewGapMedium : SlewGapLong;
      SlewMedium: return (draw < 25) ? SlewGapDense : (draw < 90) ? SlewGapMedium : SlewGapLong;
      SlewMixed: return (draw < 45) ? SlewGapDense : (draw < 80) ? SlewGapMedium : SlewGapLong;
      default: begin
        if (slew_train_left > 0) begin
          slew_train_left--;
          return SlewGapDense;
        end
        slew_train_left = $urandom_range(2, 1);
        slew_train_first = 1;
        return (draw < 90) ? SlewGapMedium : SlewGapLong;
      end
    endcase
  endfunction

  // A stretch of writes with gaps from the three bands. Long gaps wait for
  // the slew to run to its end, so their offsets are kept to runs of at most
  // 10 us.
  task automatic slew_stretch(string tag, int index, int sign, bit against, slew_kind_e kind,
                              int writes);
    string     name;
    realtime   start_t;
    int        gap;
    int        in_lead_before;
    int        bands          [3];
    slew_gap_e band;
    name = $sformatf("%s stretch %0d", tag, index);
    start_t = $realtime;
    slew_stretch_worst_ns = 0.0;
    in_lead_before = slew_in_lead;
    bands = '{0, 0, 0};
    gap = 0;
    slew_train_left = 0;
    slew_train_first = 0;
    slew_burst_left = 0;
    for (int k = 0; k < writes; k++) begin
      int offset_ns;
      band = slew_band(kind);
      if ($urandom_range(99, 0) < SlewZeroPct) offset_ns = 0;
      else if (band == SlewGapLong)
        offset_ns = $urandom_range(slew_rate_now / 100 > 1 ? slew_rate_now / 100 : 1, 1);
      else offset_ns = $urandom_range(SlewOffsetMaxNs, 1);
      offset_ns *= slew_sign(sign, against, band);
      slew_write(gap, offset_ns);
      bands[band]++;
      slew_band_count[band]++;
      if (trace_stamps) $display("SLEWWRITE %0d %0d ns band %0d", core_cycle, offset_ns, band);

      // SLEW_RATE for the writes that follow
      if ($urandom_range(99, 0) < SlewRateWritePct) begin
        slew_rate_now = ($urandom_range(99, 0) < 70) ? 500 : $urandom_range(499, 100);
        if (slew_rate_now < 500) slew_low_rates++;
        slew_rate_writes++;
        write_reg(RegSlewRate, slew_rate_now);
      end

      case (band)
        SlewGapDense: gap = slew_dense_gap(kind);
        SlewGapMedium: begin
          if (kind == SlewTrains) gap = $urandom_range(SlewTrainMediumMax, SlewTrainMediumMin);
          else gap = $urandom_range(SlewMediumMax, SlewDenseMax);
          if ($urandom_range(2, 0) == 0) begin
            cycles(gap / 2 - 20);
            slew_time_check(name, 1'b0);
          end
        end
        default: begin
          longint run;
          run = slew_run_cycles(offset_ns, slew_writes[$].extra);
          slew_wait_idle(name, int'(run) + SlewReadyMax + SlewLead + SlewTail + 2 * SlewPollCycles);
          slew_time_check(name, 1'b0);
          gap = slew_cycles_since(slew_last_t) + SlewApbCycles + $urandom_range(50, 0);
        end
      endcase
    end

    // Zero write after the last slew, then every ended slew runs out
    if (band != SlewGapLong) begin
      slew_write(gap, 0);
      slew_wait_idle(name, SlewLead + SlewTail + SlewReadyMax + 2 * SlewPollCycles);
    end
    slew_time_check(name, 1'b1);
    begin
      bit [31:0] value;
      read_reg(RegStatus, value);
      check(!value[StatusPortUnlocked], $sformatf(
            "%s: a port lost lock (STATUS %08h)", name, value));
      if (value[StatusPortUnlocked]) clear_status(32'(1) << StatusPortUnlocked);
    end
    figure($sformatf("%s.stretch%0d", tag, index), $sformatf(
           "%.1f to %.1f us, %s %s, gaps %0d/%0d/%0d, %0d ended in a lead, time %.3f ns",
           start_t / 1000.0, $realtime / 1000.0, kind.name(), against ? "against" : "random",
           bands[0], bands[1], bands[2], slew_in_lead - in_lead_before, slew_stretch_worst_ns));
  endtask

  // Worst error of stamps marked locked, each port alone
  task automatic slew_port_figures(string tag);
    real worst   [MaxPorts];
    int  checked [MaxPorts];
    for (int p = 0; p < NumPorts; p++) begin
      worst[p]   = 0.0;
      checked[p] = 0;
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
      error_ns = tb_diff_ns(rec.time_value, tb_add(sb.events[i].true_time, offset));
      checked[rec.port]++;
      if (magnitude(error_ns) > magnitude(worst[rec.port])) worst[rec.port] = error_ns;
    end
    if (has_rx) begin
      int order[MaxPorts];
      for (int p = 0; p < NumPorts; p++) order[p] = 0;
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
        error_ns = tb_diff_ns(ptp.rx_frames[i].stamp, tb_add(ptp.rx_frames[i].line_time, offset));
        checked[p]++;
        if (magnitude(error_ns) > magnitude(worst[p])) worst[p] = error_ns;
      end
      for (int p = 0; p < NumPorts; p++)
        check(order[p] == slew_rx_locked[p].size(), $sformatf(
              "%s: %0d RX last beats on port %0d, the PTP model took %0d",
              tag, slew_rx_locked[p].size(), p, order[p]));
    end
    for (int p = 0; p < NumPorts; p++) begin
      check(checked[p] > 0, $sformatf("%s: no stamp of port %0d checked", tag, p));
      figure($sformatf("%s.port%0d_stamps_checked", tag, p), $sformatf("%0d", checked[p]));
      figure($sformatf("%s.port%0d_worst_stamp_error_ns", tag, p), $sformatf("%.3f", worst[p]));
      figure($sformatf("%s.port%0d_worst_phase_error_ns", tag, p), $sformatf(
             "%.3f", slew_worst_phase_ns[p]));
    end
  endtask

  // Addend base and FREQ_ADJ at their bounds in the direction given, port
  // oscillators 100 ppm the other way (two of them drifting inside that),
  // TX at line rate on every port and RX where the build has it. Then random
  // SLEW_OFFSET writes in stretches, each closed when every slew has run out.
  task automatic test_slew_random(string tag, int sign, int stretches, int least_in_lead);
    bit [31:0] word;
    full_load();
    if (has_rx) set_rx_ptp(4, 0, 1);
    set_port_clock(0, -sign * 100.0, 0.0);
    set_port_clock(1, -sign * 100.0, 0.0);
    set_port_clock(2, -sign * 97.0, -sign * 0.02);
    set_port_clock(3, -sign * 99.5, -sign * 0.01);
    bring_up(60.0, 40.0, 16);
    clear_status(32'(1) << StatusPortUnlocked);
    trim_worst_anchor_ns = 0.0;
    set_rate_bounds(tag, sign, word);
    wait_ns(1000.0);
    follow_servo_word(word);
    wait_ns(FreqEdgeSettleNs);

    traffic('1, has_rx);
    wait_ns(5000.0);
    check_time_read();
    slew_rate_now = 500;
    write_reg(RegSlewRate, slew_rate_now);
    slew_writes.delete();
    slew_last_t = $realtime;
    slew_model_active = 0;
    slew_model_clear_cycle = core_cycle;
    slew_watch = 1;
    slew_polling = 1;
    fork
      slew_poll_locks(tag);
    join_none

    for (int s = 0; s < stretches; s++) begin
      slew_kind_e kind;
      bit         against;
      int         writes;
      slew_plan(s, kind, against, writes);
      slew_stretch(tag, s, sign, against, kind, writes);
    end
    slew_polling = 0;
    wait_ns(SlewLockPollNs + 1000.0);
    slew_watch = 0;

    check(slew_in_lead >= least_in_lead, $sformatf(
          "%s: %0d slews ended inside one lead, the test needs %0d", tag, slew_in_lead,
          least_in_lead));
    check(slew_band_count[SlewGapLong] > 0 && slew_zero_writes > 0 && slew_low_rates > 0,
          $sformatf("%s: %0d long gaps, %0d zero writes, %0d rates under 500", tag,
                    slew_band_count[SlewGapLong], slew_zero_writes, slew_low_rates));
    figure($sformatf("%s.slew_writes", tag), $sformatf("%0d", slew_writes.size()));
    figure($sformatf("%s.dense_medium_long_gaps", tag), $sformatf(
           "%0d %0d %0d", slew_band_count[0], slew_band_count[1], slew_band_count[2]));
    figure($sformatf("%s.zero_writes", tag), $sformatf("%0d", slew_zero_writes));
    figure($sformatf("%s.rate_writes", tag), $sformatf("%0d", slew_rate_writes));
    figure($sformatf("%s.slews_ended_in_one_lead", tag), $sformatf("%0d", slew_in_lead));
    figure($sformatf("%s.most_slews_ended_in_one_lead", tag), $sformatf("%0d", slew_most_in_lead));
    figure($sformatf("%s.idle_checks", tag), $sformatf("%0d", slew_idle_checks));
    figure($sformatf("%s.worst_idle_offset_cycles", tag), $sformatf("%0d", slew_worst_idle_cycles));
    figure($sformatf("%s.worst_time_read_ns", tag), $sformatf("%.3f", worst_time_read_ns));
    for (int p = 0; p < NumPorts; p++)
      figure($sformatf("%s.port%0d_unlocked_reads", tag, p), $sformatf(
             "%0d", slew_unlocked_reads[p]));

    drain();
    check_edge_end(tag);
    if (has_rx) report_rx(tag);
    slew_port_figures(tag);
  endtask

  initial begin
    wait (test_started);
    case (test_name)
      "slew_random_up": test_slew_random("slew_random_up", 1, 12, 150);
      "slew_random_down": test_slew_random("slew_random_down", -1, 12, 150);
      "slew_random_minimal": test_slew_random("slew_random_minimal", 1, 12, 150);
      default: ;
    endcase
    if (slew_random_test(test_name)) test_finished = 1;
  end
