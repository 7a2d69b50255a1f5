// Slew trains at the rate bounds, each slew ended in its lead

  localparam int TrainRounds = 60;
  localparam int TrainSlewNs = 300;
  localparam int TrainGapMin = 195;
  localparam int TrainGapMax = 250;
  localparam int TrainIdleMin = 360;
  localparam int TrainIdleMax = 600;
  localparam int TrainSettleCycles = 6000;
  localparam int TrainFirstRunCycles = 1000;
  localparam int TrainHoldCycles = 16;
  localparam real TrainTimeBoundNs = 0.5;

  // Core edges from t, called at an edge
  function automatic int edges_since(realtime t);
    return $rtoi(($realtime - t) / CorePeriodNs + 0.5);
  endfunction

  task automatic wait_edges_from(realtime t, int edges);
    while (edges_since(t) < edges) @(posedge clk);
  endtask

  // Every port's oscillator 100 ppm against the PHC rate, TX at line rate on
  // all four ports, addend base and FREQ_ADJ at their bounds and SLEW_RATE
  // 500. A slew of 300 ns in FREQ_ADJ's direction runs, then each round
  // writes -300 ns at E, which ends the running slew, and +300 ns at E + 195
  // to E + 250, while time still takes the slew ended at E and the ports have
  // the -300 ns extra. 360 to 600 cycles pass before the next round.
  task automatic test_slew_train(string tag, int sign);
    bit      [31:0] value;
    bit      [31:0] word;
    realtime        last_t;
    realtime        ended_t;
    int             last_wait;
    int             gap_low;
    int             gap_high;
    int             idle_low;
    int             idle_high;
    int             unnested;
    int             status_round;
    int             unlocked_rounds   [NumPorts];
    int             first_unlocked    [NumPorts];
    real            worst_time_ns;
    int             worst_time_round;
    int             first_time_round;

    full_load();
    for (int p = 0; p < NumPorts; p++) set_port_clock(p, -sign * 100.0, 0.0);
    bring_up(60.0, 40.0, 16);
    traffic('1, 0);
    wait_ns(5000.0);
    check_time_read();
    clear_status(32'(1) << StatusPortUnlocked);
    trim_worst_anchor_ns = 0.0;

    // Rate bounds and slew rate, then the ramp
    write_reg(RegAddendFrac, sign > 0 ? 32'hFFFF_FFFF : 32'h0000_0000);
    write_reg(RegAddendInt, 32'h2);
    write_reg(RegSlewRate, SlewReversalRate);
    write_reg(RegFreqAdj, sign > 0 ? 32'h7FFF_FFFF : 32'h8000_0000);
    last_t = $realtime;
    read_reg(RegAddendInt, value);
    check(value == AddendBaseIntBound, $sformatf("%s: ADDEND_INT reads %0d", tag, value));
    read_reg(RegFreqAdj, word);
    check(int'(word) == sign * FreqAdjBound, $sformatf("%s: FREQ_ADJ reads %0d", tag, int'(word)));
    follow_servo_word(word);
    wait_edges_from(last_t, TrainSettleCycles);

    // First slew, in FREQ_ADJ's direction
    write_reg(RegSlewOffset, 32'(sign * TrainSlewNs));
    last_t = $realtime;
    last_wait = TrainFirstRunCycles;

    gap_low = TrainGapMax;
    gap_high = TrainGapMin;
    idle_low = TrainIdleMax;
    idle_high = TrainIdleMin;
    unnested = 0;
    status_round = 0;
    worst_time_ns = 0.0;
    worst_time_round = 0;
    first_time_round = 0;
    foreach (unlocked_rounds[p]) begin
      unlocked_rounds[p] = 0;
      first_unlocked[p]  = 0;
    end

    for (int round = 1; round <= TrainRounds; round++) begin
      int       gap;
      int       idle;
      int       seen;
      tb_time_t time_seen;
      tb_time_t time_expected;
      bit       valid;
      real      difference;
      gap  = $urandom_range(TrainGapMax, TrainGapMin);
      idle = $urandom_range(TrainIdleMax, TrainIdleMin);

      // The host holds its pointer writes back while the two writes are timed
      wait_edges_from(last_t, last_wait - TrainHoldCycles);
      host_rdptr_hold = 1;
      wait_edges_from(last_t, last_wait);
      write_reg(RegSlewOffset, 32'(-sign * TrainSlewNs));
      ended_t = $realtime;
      if (round > 1) begin
        seen = edges_since(last_t) - SlewWriteCycles;
        if (seen < idle_low) idle_low = seen;
        if (seen > idle_high) idle_high = seen;
      end

      wait_edges_from(ended_t, gap - SlewWriteCycles);
      if (!(phc.slew_in_ports() && phc.ending_cycles() > SlewWriteCycles)) unnested++;
      write_reg(RegSlewOffset, 32'(sign * TrainSlewNs));
      last_t = $realtime;
      last_wait = idle;
      host_rdptr_hold = 0;
      seen = edges_since(ended_t);
      if (seen < gap_low) gap_low = seen;
      if (seen > gap_high) gap_high = seen;
      if (trace_stamps)
        $display("TRAIN round %0d: %0d ns at %t, %0d ns %0d cycles later", round,
                 -sign * TrainSlewNs, ended_t, sign * TrainSlewNs, seen);

      // Time against the model, and lock
      read_time(time_seen, time_expected, valid);
      difference = tb_diff_ns(time_seen, time_expected);
      if (valid && magnitude(difference) > magnitude(worst_time_ns)) begin
        worst_time_ns = difference;
        worst_time_round = round;
      end
      if (valid && magnitude(difference) >= TrainTimeBoundNs && first_time_round == 0)
        first_time_round = round;
      if (round % 10 == 0)
        figure($sformatf("%s.round%0d_time_from_model_ns", tag, round), $sformatf(
               "%.3f", difference));
      read_reg(RegStatus, value);
      if (value[StatusPortUnlocked] && status_round == 0) status_round = round;
      for (int p = 0; p < NumPorts; p++) begin
        read_reg(port_reg(p, PortStatus), value);
        if (!value[PortLockedBit]) begin
          unlocked_rounds[p]++;
          if (first_unlocked[p] == 0) first_unlocked[p] = round;
        end
      end
    end

    check(unnested == 0, $sformatf(
          "%s: in %0d rounds the model did not have time taking the ended slew and the ports the next one at the +%0d ns write",
          tag, unnested, TrainSlewNs));
    check(gap_low >= TrainGapMin && gap_high <= TrainGapMax, $sformatf(
          "%s: the second write of a round completed %0d to %0d cycles after the first", tag,
          gap_low, gap_high));
    check(idle_low >= TrainIdleMin && idle_high <= TrainIdleMax, $sformatf(
          "%s: %0d to %0d idle cycles between rounds", tag, idle_low, idle_high));
    check(first_time_round == 0, $sformatf(
          "%s: PHC %.3f ns from the model in round %0d, first past %.1f ns in round %0d", tag,
          worst_time_ns, worst_time_round, TrainTimeBoundNs, first_time_round));
    check(status_round == 0, $sformatf(
          "%s: STATUS.PORT_UNLOCKED set in round %0d", tag, status_round));
    for (int p = 0; p < NumPorts; p++)
      check(unlocked_rounds[p] == 0, $sformatf(
            "%s: port %0d read unlocked in %0d of %0d rounds, first in round %0d", tag, p,
            unlocked_rounds[p], TrainRounds, first_unlocked[p]));
    figure($sformatf("%s.port_unlocked_round", tag), $sformatf("%0d", status_round));
    for (int p = 0; p < NumPorts; p++)
      figure($sformatf("%s.port%0d_unlocked_rounds", tag, p), $sformatf(
             "%0d, first %0d", unlocked_rounds[p], first_unlocked[p]));
    figure($sformatf("%s.gap_cycles", tag), $sformatf("%0d to %0d", gap_low, gap_high));
    figure($sformatf("%s.idle_cycles", tag), $sformatf("%0d to %0d", idle_low, idle_high));
    figure($sformatf("%s.worst_round_time_ns", tag), $sformatf("%.3f", worst_time_ns));

    // A zero write ends the last slew, and the bit stays set until time has
    // taken all of it
    wait_edges_from(last_t, last_wait);
    write_reg(RegSlewOffset, 32'h0);
    cycles(100);
    read_reg(RegPhcStatus, value);
    check(value[SlewStatusBit] && phc.slew_active(), $sformatf(
          "%s: PHC_STATUS %08h 100 cycles after the zero write, model slew active %0b", tag, value,
          phc.slew_active()));
    cycles(900);
    read_reg(RegPhcStatus, value);
    check(!value[SlewStatusBit] && !phc.slew_active(), $sformatf(
          "%s: PHC_STATUS %08h 1,000 cycles after the zero write, model slew active %0b", tag,
          value, phc.slew_active()));
    check_time_read();
    wait_ns(5000.0);
    check_time_read();
    drain();
    check_edge_end(tag);
    figure($sformatf("%s.worst_time_read_ns", tag), $sformatf("%.3f", worst_time_read_ns));
  endtask
