  // Servo entry and thresholds, the reference in free-run, the periodic
  // output, STATUS causes and DMA interrupt moderation

  function automatic bit probe_req_test(string name);
    return name inside {"probe_servo_entry", "probe_ref_freerun", "probe_pps", "probe_status",
                        "probe_dma_irq"};
  endfunction

  localparam int StatusPortTimeout = 7;
  localparam int StatusPortLocked = 8;

  bit probe_active;

  // ---------------------------------------------------------------------------
  // Periodic output monitor
  // ---------------------------------------------------------------------------

  // The PHC time of a cycle belongs to the edge that ends it, and pps_out
  // shows its new level just after that edge. At a rising edge the model
  // still holds the PHC time of the edge before, so the monitor adds the
  // offset that a TIME_NS read gives: the read returns the PHC time of the
  // edge that ends its setup phase.
  bit     pps_level;
  real    pps_offset;
  real    pps_edge_real  [$];
  real    pps_edge_phc   [$];
  real    pps_rise_phc   [$];
  real    pps_fall_phc   [$];
  longint pps_rise_cycle [$];
  longint pps_fall_cycle [$];
  real    pps_rise_real  [$];
  real    pps_fall_real  [$];

  always @(posedge clk) begin
    real ending;
    ending = tb_diff_ns(phc.now, tb_make(0, 0, 0));
    pps_edge_real.push_back($realtime);
    pps_edge_phc.push_back(ending);
    if (pps_edge_real.size() > 16) begin
      void'(pps_edge_real.pop_front());
      void'(pps_edge_phc.pop_front());
    end
    ending += pps_offset;
    #0.1;
    if (probe_active && rst_n) begin
      if (pps_out === 1'b1 && !pps_level) begin
        pps_rise_phc.push_back(ending);
        pps_rise_cycle.push_back(core_cycle);
        pps_rise_real.push_back($realtime);
      end
      if (pps_out !== 1'b1 && pps_level) begin
        pps_fall_phc.push_back(ending);
        pps_fall_cycle.push_back(core_cycle);
        pps_fall_real.push_back($realtime);
      end
    end
    pps_level = (pps_out === 1'b1);
  end

  function automatic void pps_clear();
    pps_rise_phc.delete();
    pps_fall_phc.delete();
    pps_rise_cycle.delete();
    pps_fall_cycle.delete();
    pps_rise_real.delete();
    pps_fall_real.delete();
  endfunction

  // Rise time on the grid at or below a PHC time, with half a nanosecond of
  // model error allowed on either side
  function automatic real pps_grid(real phc_ns, real start_ns, real period_ns);
    real second;
    real into;
    second = 1.0e9 * $floor((phc_ns + 0.5) / 1.0e9);
    into = phc_ns + 0.5 - second - start_ns;
    if (period_ns == 0.0) return second + start_ns;
    return second + start_ns + period_ns * $floor(into / period_ns);
  endfunction

  // The edge whose cycle first reaches the time, within the model's 0.5 ns
  function automatic bit pps_on_time(real ending, real due);
    return ending >= due - 0.5 && ending < due + 2.78 + 0.5;
  endfunction

  task automatic pps_check_rise(string what, int index, real due);
    check(index < pps_rise_phc.size(), $sformatf("%s: no rise of pps_out", what));
    if (index >= pps_rise_phc.size()) return;
    check(pps_on_time(pps_rise_phc[index], due), $sformatf(
          "%s: pps_out rose in the cycle after PHC %.3f ns, rise time %.3f ns", what,
          pps_rise_phc[index], due));
  endtask

  task automatic pps_check_fall(string what, int index, real due);
    check(index < pps_fall_phc.size(), $sformatf("%s: no fall of pps_out", what));
    if (index >= pps_fall_phc.size()) return;
    check(pps_on_time(pps_fall_phc[index], due), $sformatf(
          "%s: pps_out fell in the cycle after PHC %.3f ns, fall time %.3f ns", what,
          pps_fall_phc[index], due));
  endtask

  function automatic real phc_now_ns();
    return tb_diff_ns(phc.now, tb_make(0, 0, 0)) + pps_offset;
  endfunction

  task automatic pps_anchor();
    real     phc_ns;
    realtime at;
    bit      found;
    servo_phc_read(phc_ns, at);
    found = 0;
    foreach (pps_edge_real[i]) begin
      if (pps_edge_real[i] > at - 0.01 && pps_edge_real[i] < at + 0.01) begin
        pps_offset = phc_ns - pps_edge_phc[i];
        found = 1;
      end
    end
    check(found, "no model value for the edge of the time read");
    figure("probe_pps.model_offset_ns", $sformatf("%.3f", pps_offset));
  endtask

  // Wait until the model PHC reaches a time, then a little more
  task automatic wait_phc(real phc_ns);
    while (phc_now_ns() < phc_ns) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Periodic output: grid, enable, writes and steps during a pulse, one rise a
  // second
  // ---------------------------------------------------------------------------

  localparam real PpsStart = 250.0;

  task automatic test_probe_pps();
    real due;
    real rise;
    real after_step;
    int  count;
    probe_active = 1;
    pps_offset = 0.0;
    for (int p = 0; p < NumPorts; p++) run_port_clock(p, 0);
    reset_all();
    write_reg(RegOutStartNs, $rtoi(PpsStart));
    write_reg(RegOutPeriod, 10_000);
    write_reg(RegOutWidth, 4_000);
    write_reg(RegRefCtrl, 32'h2);
    time_write(64'd1000, 32'd999_950_000);
    wait_step_done();
    calibrate_time();
    check_time_read();
    pps_anchor();

    // Grid of 10 us. After the time write the rise times are searched for one
    // period a cycle from the start of the second, which takes longer than
    // the 50 us left in it, so only the rises of the next second are owed.
    pps_clear();
    wait_phc(1001.0e9 + 55_000.0);
    count = 0;
    for (int i = 0; i < pps_rise_phc.size(); i++) begin
      due = pps_grid(pps_rise_phc[i], PpsStart, 10_000.0);
      pps_check_rise($sformatf("grid rise %0d", i), i, due);
      pps_check_fall($sformatf("grid fall %0d", i), i, due + 4_000.0);
      if (due >= 1001.0e9) begin
        check(due == 1001.0e9 + PpsStart + 10_000.0 * count, $sformatf(
              "grid: rise %0d of the second at PHC %.3f", count, pps_rise_phc[i]));
        count++;
      end
    end
    check(count == 6, $sformatf("grid: %0d rises in the first 55 us of a second", count));
    figure("probe_pps.grid_rises", $sformatf("%0d", pps_rise_phc.size()));

    // Output disabled during a pulse, then enabled 2 us into the next one:
    // the rest of that pulse is shown
    @(posedge pps_out);
    rise = pps_grid(phc_now_ns(), PpsStart, 10_000.0);
    write_reg(RegRefCtrl, 32'h0);
    cycles(4);
    check(pps_out === 1'b0, "pps_out still high after the output was disabled");
    pps_clear();
    wait_phc(rise + 12_000.0);
    check(pps_rise_phc.size() == 0, $sformatf("%0d rises while the output was disabled",
                                              pps_rise_phc.size()));
    write_reg(RegRefCtrl, 32'h2);
    cycles(4);
    check(pps_out === 1'b1, "pps_out low after the output was enabled inside a pulse");
    wait_phc(rise + 15_000.0);
    pps_check_fall("enabled inside a pulse", 0, rise + 14_000.0);

    // Width and period written 1 us into a pulse take effect at the next rise
    pps_clear();
    wait_phc(rise + 21_000.0);
    rise = rise + 20_000.0;
    write_reg(RegOutWidth, 1);
    write_reg(RegOutPeriod, 20_000);
    wait_phc(rise + 51_000.0);
    pps_check_fall("pulse in progress at the width write", 0, rise + 4_000.0);
    pps_check_rise("first rise after the writes", 1, rise + 10_000.0);
    pps_check_rise("second rise after the writes", 2, rise + 30_000.0);
    pps_check_rise("third rise after the writes", 3, rise + 50_000.0);
    for (int i = 1; i < 4 && i < pps_fall_cycle.size() && i < pps_rise_cycle.size(); i++) begin
      figure($sformatf("probe_pps.short_pulse_%0d_cycles", i), $sformatf(
             "%0d", pps_fall_cycle[i] - pps_rise_cycle[i]));
      check(pps_fall_cycle[i] - pps_rise_cycle[i] == 2, $sformatf(
            "OUT_WIDTH 1 gave a pulse of %0d cycles, expected the two-cycle minimum",
            pps_fall_cycle[i] - pps_rise_cycle[i]));
    end

    // A step 3 us into a 15 us pulse ends it, and the grid is found again
    write_reg(RegOutWidth, 15_000);
    wait_phc(rise + 71_000.0);
    rise = rise + 70_000.0;
    pps_clear();
    step_request(0, 32'd777);
    wait_step_done();
    check(phc.steps_applied > 0, "the model did not apply the step");
    pps_anchor();
    after_step = phc_now_ns();
    wait_phc(after_step + 45_000.0);
    check(pps_fall_real.size() > 0 && pps_fall_real[0] >= phc.step_applied_at - 3.0 &&
          pps_fall_real[0] < phc.step_applied_at + 30.0, $sformatf(
          "pps_out fell %.3f ns after the step applied",
          pps_fall_real.size() > 0 ? pps_fall_real[0] - phc.step_applied_at : -1.0));
    check(pps_rise_phc.size() >= 2, $sformatf("%0d rises in 45 us after the step",
                                              pps_rise_phc.size()));
    if (pps_rise_phc.size() >= 1) begin
      due = pps_grid(pps_rise_phc[0], PpsStart, 20_000.0);
      pps_check_rise("first rise after the step", 0, due);
      check(due - 20_000.0 < after_step, $sformatf(
            "first rise after the step at PHC %.3f, the PHC was at %.3f after the step",
            pps_rise_phc[0], after_step));
      pps_check_fall("first pulse after the step", 1, due + 15_000.0);
    end

    // One rise a second: period 0 is read at the next rise, then a time write
    // just before a second boundary finds the rise of the next second
    write_reg(RegOutPeriod, 0);
    write_reg(RegOutWidth, 3_000);
    wait_phc(phc_now_ns() + 25_000.0);
    time_write(64'd1500, 32'd999_970_000);
    wait_step_done();
    calibrate_time();
    pps_anchor();
    pps_clear();

    // OUT_START_NS is read at the second boundary, so a write just after it
    // moves the rise of the next second only
    wait_phc(1501.0e9 + 20.0);
    write_reg(RegOutStartNs, 5_000);
    check(phc_now_ns() < 1501.0e9 + PpsStart - 30.0, $sformatf(
          "OUT_START_NS written at PHC %.3f, too late for the test", phc_now_ns()));
    wait_phc(1501.0e9 + 40_000.0);
    count = pps_rise_phc.size();
    check(count == 1, $sformatf("%0d rises across a second with OUT_PERIOD 0", count));
    pps_check_rise("rise of the second", 0, 1501.0e9 + PpsStart);
    pps_check_fall("fall of the second", 0, 1501.0e9 + PpsStart + 3_000.0);
    check_time_read();
    probe_active = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Servo: entry from free-run, ignored samples and the state and step
  // thresholds, fed by the host
  // ---------------------------------------------------------------------------

  // 30 ppm
  localparam int ProbeHostWord = 1_966_080;

  bit [31:0] probe_word;

  task automatic probe_sample(string what, int offset, bit timed = 0);
    servo_result_e result;
    bit [31:0] value;
    if (timed) probe_timed_sample(offset);
    else write_reg(RegServoOffset, offset);
    result = servo_model.sample(longint'(offset), 1, 0);
    wait_ns(1000.0);
    read_reg(RegServoLastOffset, value);
    check(int'(value) == offset, $sformatf("%s: SERVO_LAST_OFFSET %0d after a sample of %0d", what,
                                           int'(value), offset));
    read_reg(RegServoFreq, probe_word);
    servo_check_word(what, probe_word);
    read_reg(RegServoState, value);
    check(value[1:0] == servo_model.state, $sformatf("%s: SERVO_STATE %0d, model %s", what,
                                                     value[1:0], servo_model.state.name()));
    if (result == ServoUpdated && phc.anchored) follow_servo_word(probe_word);
  endtask

  // An update's word reaches SERVO_FREQ within 100 core cycles of the sample
  // and the PHC's addend within 100 more. The polls add a read of two cycles.
  task automatic probe_timed_sample(int offset);
    bit [31:0] value;
    bit [31:0] start_word;
    bit [31:0] start_addend;
    longint    written;
    longint    word_cycles;
    longint    addend_cycles;
    read_reg(RegServoFreq, start_word);
    read_reg(RegAddendCurFrac, start_addend);
    write_reg(RegServoOffset, offset);
    written = core_cycle;
    word_cycles = -1;
    addend_cycles = -1;
    while (core_cycle - written < 400 && (word_cycles < 0 || addend_cycles < 0)) begin
      if (word_cycles < 0) begin
        read_reg(RegServoFreq, value);
        if (value != start_word) word_cycles = core_cycle - written;
      end
      if (addend_cycles < 0) begin
        read_reg(RegAddendCurFrac, value);
        if (value != start_addend) addend_cycles = core_cycle - written;
      end
    end
    figure("probe_servo_entry.word_cycles", $sformatf("%0d", word_cycles));
    figure("probe_servo_entry.addend_cycles", $sformatf("%0d", addend_cycles));
    check(word_cycles >= 0 && word_cycles <= 106, $sformatf(
          "SERVO_FREQ changed %0d cycles after the sample", word_cycles));
    check(addend_cycles >= 0 && addend_cycles <= 206, $sformatf(
          "ADDEND_CUR changed %0d cycles after the sample", addend_cycles));
  endtask

  // STATUS.SERVO_STATE set exactly when the state moved
  task automatic probe_state_bit(string what, bit moved);
    bit [31:0] value;
    read_reg(RegStatus, value);
    check(value[StatusServoState] == moved, $sformatf(
          "%s: STATUS.SERVO_STATE %0b, the state %s", what, value[StatusServoState],
          moved ? "changed" : "did not change"));
    clear_status(32'(1) << StatusServoState);
  endtask

  task automatic probe_epoch(output bit [3:0] epoch);
    bit [31:0] value;
    read_reg(RegPhcStatus, value);
    epoch = value[3:0];
  endtask

  // A servo step the model does not see: take the PHC's move from a time read
  task automatic probe_servo_step(string what, int offset, real expected_ns);
    tb_time_t  seen;
    tb_time_t  expected;
    bit        valid;
    bit [ 3:0] epoch_start;
    bit [ 3:0] after;
    bit [31:0] value;
    real       moved;
    longint    written;
    probe_epoch(epoch_start);
    write_reg(RegServoOffset, offset);
    written = core_cycle;
    do read_reg(RegPhcStatus, value); while (!value[4] && core_cycle - written < 100);
    figure($sformatf("probe_servo_entry.%s_request_cycles", what), $sformatf(
           "%0d", core_cycle - written));
    check(value[4] && core_cycle - written <= 20, $sformatf(
          "%s: step pending %0d cycles after the sample", what, core_cycle - written));
    check(servo_model.sample(longint'(offset), 1, 0) == ServoStepped, $sformatf(
          "%s: the model took no step", what));
    wait_ns(3000.0);
    probe_epoch(after);
    check(after == 4'(epoch_start + 1), $sformatf("%s: epoch %0d after a servo step from %0d", what,
                                             after, epoch_start));
    phc.epoch++;
    read_time(seen, expected, valid);
    moved = tb_diff_ns(seen, expected);
    figure($sformatf("probe_servo_entry.%s_ns", what), $sformatf("%.3f", moved));
    check(valid && moved > expected_ns - 0.6 && moved < expected_ns + 0.6, $sformatf(
          "%s: the servo step moved the PHC %.3f ns, expected %.1f", what, moved, expected_ns));
    phc.calibrate(tb_sub(seen, expected));
    read_reg(RegServoLastOffset, value);
    check(int'(value) == offset, $sformatf("%s: SERVO_LAST_OFFSET %0d after a step of %0d", what,
                                           int'(value), offset));
    read_reg(RegServoState, value);
    check(value[1:0] == ServoAcquire, $sformatf("%s: SERVO_STATE %0d after a step", what,
                                                value[1:0]));
    clear_status(32'h3);
  endtask

  task automatic test_probe_servo_entry();
    bit [31:0] value;
    bit [31:0] held;
    bit [ 3:0] epoch;
    bit [ 3:0] epoch_after;
    probe_active = 1;
    trim_worst_anchor_ns = 0.0;
    for (int p = 0; p < NumPorts; p++) run_port_clock(p, 0);
    u_core_osc.set_ppm(50.0);
    reset_all();
    servo_model.reset();
    time_write(64'd1000, 32'd0);
    wait_step_done();
    calibrate_time();
    write_reg(RegIntEn, 32'(1) << StatusServoState);

    // Enabled from free-run with the host's word: the word stays until the
    // first update, which starts from it
    write_reg(RegFreqAdj, ProbeHostWord);
    wait_ns(1000.0);
    check_time_read();
    clear_status(32'h1FFF);
    servo_program(1, 1);
    wait_ns(1000.0);
    servo_expect_state(ServoAcquire, "enabled");
    probe_state_bit("free-run to acquire", 1);
    read_reg(RegServoFreq, value);
    check(value == ProbeHostWord, $sformatf("SERVO_FREQ %0d on entry to acquire, FREQ_ADJ %0d",
                                            int'(value), ProbeHostWord));
    servo_check_addend(value);
    probe_sample("first update", 768, 1);

    // A sample while a host step is pending is ignored
    held = probe_word;
    step_request(0, 32'd100);
    cycles(20);
    write_reg(RegServoOffset, 5000);
    wait_ns(500.0);
    read_reg(RegServoLastOffset, value);
    check(value == 768, $sformatf("SERVO_LAST_OFFSET %0d after a sample during a pending step",
                                  int'(value)));
    read_reg(RegServoFreq, value);
    check(value == held, "SERVO_FREQ moved on a sample during a pending step");
    wait_step_done();
    check_time_read();

    // A lock count of 0 acts as 1: an offset over the threshold does not lock
    write_reg(RegServoLockCount, 0);
    servo_model.configure(servo_cfg_from_regs());
    probe_sample("over the lock threshold, count 0", 5120);
    probe_state_bit("over the lock threshold, count 0", 0);
    probe_sample("under the lock threshold, count 0", 512);
    servo_expect_state(ServoLocked, "one sample under the threshold with count 0");
    probe_state_bit("acquire to locked", 1);

    // Leaving lock needs more than four times the lock threshold
    probe_sample("at four thresholds", 4 * ServoLockThDefault);
    servo_expect_state(ServoLocked, "offset of four lock thresholds");
    probe_sample("at four thresholds, negative", -4 * ServoLockThDefault);
    servo_expect_state(ServoLocked, "offset of minus four lock thresholds");
    probe_state_bit("locked at four thresholds", 0);
    probe_epoch(epoch);
    probe_sample("past four thresholds", 4 * ServoLockThDefault + 1);
    servo_expect_state(ServoAcquire, "offset past four lock thresholds");
    probe_state_bit("locked to acquire", 1);

    // The step threshold: at it an update, past it a step
    probe_sample("at the step threshold", ServoStepThDefault * 256);
    probe_sample("at the step threshold, negative", -ServoStepThDefault * 256);
    wait_ns(3000.0);
    probe_epoch(epoch_after);
    check(epoch_after == epoch, $sformatf("epoch %0d after offsets at the step threshold, was %0d",
                                          epoch_after, epoch));
    probe_sample("under the lock threshold", 256);
    probe_state_bit("relocked", 1);
    probe_servo_step("step_past_threshold", -(ServoStepThDefault * 256 + 1), 50.0);
    probe_state_bit("locked to acquire by a step", 1);

    // Rounding to the nearest ns, a half away from zero
    probe_servo_step("step_half_positive", 256 * 1000 + 128, -1001.0);
    probe_servo_step("step_half_negative", -(256 * 1000 + 128), 1001.0);
    probe_servo_step("step_under_half", 256 * 1000 + 127, -1000.0);

    // A step threshold of 0 turns steps off, and the clamp stops the integrator
    write_reg(RegServoStepTh, 0);
    servo_model.configure(servo_cfg_from_regs());
    probe_epoch(epoch);
    probe_sample("10 us with steps off", 2_560_000);
    check(int'(probe_word) == -ServoClampDefault, $sformatf(
          "SERVO_FREQ %0d after a 10 us offset, clamp %0d", int'(probe_word), ServoClampDefault));
    probe_sample("zero after the clamp", 0);

    // An output just past the clamp also holds the integrator
    for (int sign = 1; sign >= -1; sign -= 2) begin
      real gain;
      int  offset;
      gain = servo_model.ki + 16.0 * servo_model.kp;
      offset = $rtoi($floor((servo_model.clamp + sign * servo_model.integral) / gain)) + 1;
      probe_sample($sformatf("just past the clamp, sign %0d", sign), sign * offset);
      check(int'(probe_word) == -sign * ServoClampDefault, $sformatf(
            "SERVO_FREQ %0d after an offset of %0d, clamp %0d", int'(probe_word), sign * offset,
            ServoClampDefault));
      probe_sample($sformatf("zero after just past the clamp, sign %0d", sign), 0);
    end
    wait_ns(3000.0);
    probe_epoch(epoch_after);
    check(epoch_after == epoch, "a step was taken with SERVO_STEP_TH 0");

    // Disabled: the host's word again
    clear_status(32'h1FFF);
    servo_disable("disabled");
    probe_state_bit("disabled", 1);
    wait_ns(1000.0);
    servo_check_addend(ProbeHostWord);
    figure("probe_servo_entry.worst_model_anchor_ns", $sformatf("%.3f", trim_worst_anchor_ns));
    figure("probe_servo_entry.words_checked", $sformatf("%0d", servo_words_checked));
    write_reg(RegIntEn, 0);
    probe_active = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Reference input in free-run: every valid pulse is taken and nothing is
  // discarded; then a discard limit of 0 and holdover left by the source
  // ---------------------------------------------------------------------------

  localparam real ProbeRefPeriod = 10_000.0;
  int  probe_ref_checked;
  real probe_ref_worst;

  // REF_OFFSET against the edge the source made, 1 us after it
  task automatic probe_ref_pulse(string what, output int shown);
    realtime   actual;
    real       phc_ns;
    realtime   at;
    real       expected;
    bit [31:0] value;
    @(posedge ref_in);
    #0.001;
    actual = u_ref.actual_edges[$];
    wait_ns(1000.0);
    read_reg(RegRefOffset, value);
    shown = int'(value);
    servo_phc_read(phc_ns, at);
    expected = wrap_period(phc_ns - (at - actual) * phc_rate(0), ProbeRefPeriod);
    probe_ref_checked++;
    if (magnitude(real'(shown) + 0.5 - expected) > probe_ref_worst)
      probe_ref_worst = magnitude(real'(shown) + 0.5 - expected);
    check(real'(shown) > expected - 1.0 - CaptureTolerance && real'(shown) <= expected +
          CaptureTolerance, $sformatf(
          "%s: REF_OFFSET %0d ns for an edge %.3f ns from its expected edge", what, shown,
          expected));
  endtask

  task automatic probe_no_discards(string what);
    bit [31:0] value;
    read_reg(RegStatus, value);
    check(!value[StatusRefGlitch] && !value[StatusRefMissing], $sformatf(
          "%s: STATUS %08h in free-run", what, value));
    read_reg(RegServoState, value);
    check(value[1:0] == ServoFreeRun, $sformatf("%s: SERVO_STATE %0d", what, value[1:0]));
  endtask

  task automatic test_probe_ref_freerun();
    int        shown;
    int        previous;
    bit [31:0] value;
    probe_active = 1;
    for (int p = 0; p < NumPorts; p++) run_port_clock(p, 0);
    u_core_osc.set_ppm(50.0);
    reset_all();
    servo_model.reset();
    servo_period_ns = ProbeRefPeriod;
    u_ref.set_period(ProbeRefPeriod);
    u_ref.jitter_rms_ns = 1.0;
    u_ref.width_ns = 1000.0;
    u_ref.offset_ns = 3_000.0;
    u_ref.enable = 1;
    ref_program(ProbeRefPeriod);
    clear_status(32'h1FFF);

    // Every valid pulse, wherever it falls
    for (int i = 0; i < 10; i++) probe_ref_pulse("free-run", shown);
    u_ref.shift_next(-500.0);
    probe_ref_pulse("500 ns early", shown);
    probe_ref_pulse("after the early pulse", shown);
    u_ref.shift_next(1_500.0);
    probe_ref_pulse("1.5 us late", shown);
    probe_ref_pulse("after the late pulse", previous);
    probe_no_discards("displaced pulses");

    // A short pulse near an expected edge and one between edges are ignored.
    // The source takes the width at the next edge and adds the glitch 5 us
    // after it, so the width is put back once both have passed.
    u_ref.width_ns = 0.9 * RefMinWidthDefault;
    u_ref.shift_next(-300.0);
    u_ref.glitch(5_000.0, 30.0);
    wait_ns(ProbeRefPeriod + 6_000.0);
    u_ref.width_ns = 1000.0;
    read_reg(RegRefOffset, value);
    check(magnitude(real'(int'(value) - previous)) < 4.0, $sformatf(
          "REF_OFFSET %0d after a short pulse 300 ns early, %0d before", int'(value), previous));
    probe_ref_pulse("after the short pulses", shown);
    probe_no_discards("short pulses");

    // Missing pulses past the discard limit
    u_ref.skip(RefDiscardDefault + 2);
    wait_ns((RefDiscardDefault + 3) * ProbeRefPeriod);
    probe_no_discards("missing pulses");
    for (int i = 0; i < 3; i++) probe_ref_pulse("after the missing pulses", shown);
    figure("probe_ref_freerun.offsets_checked", $sformatf("%0d", probe_ref_checked));
    figure("probe_ref_freerun.worst_offset_error_ns", $sformatf("%.3f", probe_ref_worst));
    if (minimal_build) begin
      write_reg(RegServoCtrl, 32'h1);
      write_reg(RegServoOffset, 32'h0001_0000);
      wait_ns(1000.0);
      probe_no_discards("servo enabled in the minimal build");
      read_reg(RegStatus, value);
      check(!value[StatusServoState], $sformatf("STATUS %08h in the minimal build", value));
      probe_active = 0;
      return;
    end

    // Locked with a discard limit of 0: missing pulses never lose the
    // reference. The pulse monitor stays on, so that the model sees every
    // sample around the gap.
    servo_accuracy_checks = 0;
    servo_worst_lsb = 0.0;
    servo_relock("lock at 10 us");
    write_reg(RegRefDiscardLimit, 0);
    clear_status(32'h1FFF);
    u_ref.skip(2 * RefDiscardDefault);
    wait_ns((2 * RefDiscardDefault + 2) * ProbeRefPeriod);
    read_reg(RegServoState, value);
    check(value[1:0] == ServoLocked, $sformatf(
          "SERVO_STATE %0d after %0d missing pulses with REF_DISCARD_LIMIT 0", value[1:0],
          2 * RefDiscardDefault));
    read_reg(RegStatus, value);
    check(value[StatusRefMissing], $sformatf("STATUS %08h after missing pulses while locked",
                                             value));
    wait_pulses(4);

    // Holdover, then the host source: back to acquire from the average
    write_reg(RegRefDiscardLimit, RefDiscardDefault);
    servo_lose_reference("holdover");
    clear_status(32'h1FFF);
    write_reg(RegServoCtrl, 32'h3);
    servo_model.configure(servo_cfg_from_regs());
    wait_ns(1000.0);
    servo_expect_state(ServoAcquire, "host source set in holdover");
    probe_state_bit("holdover to acquire by the source", 1);
    probe_sample("first host update after holdover", 256);
    figure("probe_ref_freerun.worst_addend_error_lsb", $sformatf("%.3f", servo_worst_lsb));
    probe_active = 0;
  endtask

  // ---------------------------------------------------------------------------
  // STATUS causes at the top: lock, two-step capture, gap, timeout
  // ---------------------------------------------------------------------------

  // irq with one enable follows its STATUS bit, and its W1C drops irq
  task automatic probe_irq_bit(string what, int bit_index);
    bit [31:0] value;
    write_reg(RegIntEn, 32'(1) << bit_index);
    cycles(3);
    read_reg(RegStatus, value);
    check(value[bit_index], $sformatf("%s: STATUS %08h without bit %0d", what, value, bit_index));
    cycles(2);
    check(irq === 1'b1, $sformatf("%s: irq low with STATUS bit %0d and its enable", what,
                                  bit_index));
    clear_status(32'(1) << bit_index);
    cycles(3);
    read_reg(RegStatus, value);
    if (!value[bit_index])
      check(irq === 1'b0, $sformatf("%s: irq high after the W1C of bit %0d", what, bit_index));
    write_reg(RegIntEn, 0);
  endtask

  task automatic test_probe_status();
    bit [31:0] value;
    probe_active = 1;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_max[p] = 4;
    end
    bring_up(60.0, 40.0, 12);

    // Four ports locked, nothing else raised
    read_reg(RegStatus, value);
    check(value[StatusPortLocked], $sformatf("STATUS %08h after four ports locked", value));
    check((value & 32'h1CFC) == 0, $sformatf("STATUS %08h after bring-up", value));
    probe_irq_bit("port locked", StatusPortLocked);

    // Two-step captures
    clear_status(32'h1FFF);
    two_step_pct = 10;
    two_step_service = 1;
    traffic('1, 1);
    wait_ns(5000.0);
    two_step_pct = 0;
    wait_ns(2000.0);
    check(two_step_reads > 0, "no two-step capture was read");
    probe_irq_bit("two-step capture", StatusTsReady);
    read_reg(RegStatus, value);
    check(!value[StatusGap], $sformatf("STATUS %08h shows a gap before any loss", value));

    // Ring full, then a gap record
    host_on = 0;
    wait_ns(30_000.0);
    host_on = 1;
    wait_ns(10_000.0);
    drain();
    check(sb.gap_records > 0, "no gap record after the ring was full");
    probe_irq_bit("gap record", StatusGap);
    read_reg(RegStatus, value);
    check(!value[StatusDmaIrq] && !value[StatusDmaError], $sformatf(
          "STATUS %08h with moderation off and no error", value));

    // A stopped port clock times out and loses lock, and locks again
    clear_status(32'h1FFF);
    run_port_clock(2, 0);
    wait_ns(3000.0);
    read_reg(RegStatus, value);
    check(value[StatusPortTimeout] && value[StatusPortUnlocked] && !value[StatusPortLocked],
          $sformatf("STATUS %08h with port 2 stopped", value));
    probe_irq_bit("port timeout", StatusPortTimeout);
    probe_irq_bit("port unlocked", StatusPortUnlocked);
    run_port_clock(2, 1);
    wait_locked(4'b0100, 300.0);
    probe_irq_bit("port locked again", StatusPortLocked);
    drain();
    closing_checks(0, "probe_status");
    report_figures("probe_status");
    probe_active = 0;
  endtask

  // ---------------------------------------------------------------------------
  // DMA interrupt moderation, AWCACHE, and the channel disabled under traffic
  // ---------------------------------------------------------------------------

  typedef enum int {
    ModOff,
    ModCount,
    ModTimer
  } probe_mod_e;

  probe_mod_e      probe_mod;
  int              probe_mod_value;
  bit              probe_mod_armed;
  longint unsigned probe_aw_queue      [$];
  bit       [31:0] probe_wb_values     [$];
  longint          probe_wb_cycles     [$];
  bit       [31:0] probe_wb_history    [$];
  bit       [31:0] probe_wb_issued;
  bit       [31:0] probe_wb_pointer;
  int              probe_wb_count;
  longint          probe_wb_first_cycle;
  bit       [31:0] probe_low_base;
  bit       [31:0] probe_high_base;
  longint          probe_due_cycle;
  int              probe_fires;
  int              irq_probe_bursts;
  longint          probe_worst_latency;
  longint          probe_timer_min;
  longint          probe_timer_max;
  bit              probe_irq_level;

  // A write-back is the beat with strobes on the four bytes at WB_ADDR, and
  // the bench's WB_ADDR is 16-byte aligned

  // Last answered write-back at or before a cycle, 0 when none is known
  function automatic bit [31:0] probe_answered_at(longint limit);
    for (int i = probe_wb_cycles.size() - 1; i >= 0; i--)
      if (probe_wb_cycles[i] <= limit) return probe_wb_history[i];
    return 0;
  endfunction

  // Moderation against the write-backs as the host memory answers them. The
  // DMA_IRQ bit is cleared as soon as irq shows it, so every interrupt is seen.
  // The cycle from a write-back's response to irq is not specified, so the
  // pointer an interrupt counted from lies between the pointer answered six
  // cycles before irq was seen and the newest one: the spacing is checked
  // from the first and the interrupt owed is judged from the second. A
  // write-back answered in the two cycles before irq was seen came after
  // STATUS was set, so the timer runs from it.
  always @(posedge clk) begin
    if (!rst_n) begin
      probe_aw_queue.delete();
      probe_wb_values.delete();
      probe_irq_level = 0;
    end else if (probe_active) begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        irq_probe_bursts++;
        probe_aw_queue.push_back(axi_req.aw.addr);
        check(axi_req.aw.cache == 4'b0010, $sformatf(
              "burst at %h with AWCACHE %04b", axi_req.aw.addr, axi_req.aw.cache));
      end
      if (axi_req.w_valid && axi_rsp.w_ready && axi_req.w.strb == 16'h000F) begin
        probe_wb_values.push_back(axi_req.w.data[31:0]);
        probe_wb_issued = axi_req.w.data[31:0];
      end
      if (axi_rsp.b_valid && axi_req.b_ready && probe_aw_queue.size() > 0) begin
        if (probe_aw_queue.pop_front() == ProbeWbBeat && probe_wb_values.size() > 0) begin
          bit [31:0] pointer;
          pointer = probe_wb_values.pop_front();
          if (axi_rsp.b_resp[1] == 1'b0) begin
            probe_wb_pointer = pointer;
            probe_wb_count++;
            probe_wb_cycles.push_back(core_cycle);
            probe_wb_history.push_back(pointer);
            if (probe_wb_cycles.size() > 64) begin
              void'(probe_wb_cycles.pop_front());
              void'(probe_wb_history.pop_front());
            end
            if (probe_mod == ModCount && probe_mod_armed && probe_due_cycle < 0 &&
                pointer - probe_high_base >= 32'(8 * probe_mod_value))
              probe_due_cycle = core_cycle;
            if (probe_mod == ModTimer && probe_mod_armed && probe_wb_first_cycle < 0)
              probe_wb_first_cycle = core_cycle;
          end
        end
      end

      // Interrupt seen
      if (irq === 1'b1 && !probe_irq_level && regs.mirror_of(RegIntEn) == 32'(1) << StatusDmaIrq)
      begin
        probe_fires++;
        if (probe_mod == ModOff) check(0, "DMA_IRQ with MOD_COUNT and MOD_TIMER 0");
        if (probe_mod == ModCount && probe_mod_armed) begin
          check(probe_wb_issued - probe_low_base >= 32'(8 * probe_mod_value), $sformatf(
                "DMA_IRQ with the write-back pointer at %08h, %0d bytes past %08h",
                probe_wb_issued, probe_wb_issued - probe_low_base, probe_low_base));
          if (probe_due_cycle >= 0 && core_cycle - probe_due_cycle > probe_worst_latency)
            probe_worst_latency = core_cycle - probe_due_cycle;
        end
        if (probe_mod == ModTimer && probe_mod_armed && probe_wb_first_cycle >= 0) begin
          longint waited;
          waited = core_cycle - probe_wb_first_cycle;
          check(waited >= probe_mod_value - 16 && waited <= probe_mod_value + 64, $sformatf(
                "DMA_IRQ %0d cycles after the first write-back not signalled, MOD_TIMER %0d",
                waited, probe_mod_value));
          if (waited < probe_timer_min) probe_timer_min = waited;
          if (waited > probe_timer_max) probe_timer_max = waited;
        end
        probe_low_base = probe_answered_at(core_cycle - 6);
        probe_high_base = probe_wb_pointer;
        probe_due_cycle = -1;
        probe_wb_first_cycle = -1;
        foreach (probe_wb_cycles[i])
          if (probe_wb_first_cycle < 0 && probe_wb_cycles[i] >= core_cycle - 2)
            probe_wb_first_cycle = probe_wb_cycles[i];
        probe_mod_armed = 1;
        fork
          clear_status(32'(1) << StatusDmaIrq);
        join_none
      end
      probe_irq_level = (irq === 1'b1);

      // Interrupt owed
      if (probe_mod == ModCount && probe_due_cycle >= 0 && core_cycle - probe_due_cycle > 64) begin
        check(0, $sformatf(
              "no DMA_IRQ 64 cycles after the written-back pointer reached %08h, %0d bytes past %08h",
              probe_wb_pointer, probe_wb_pointer - probe_high_base, probe_high_base));
        probe_due_cycle = -1;
      end
      if (probe_mod == ModTimer && probe_wb_first_cycle >= 0 &&
          core_cycle - probe_wb_first_cycle > probe_mod_value + 64) begin
        check(0, $sformatf("no DMA_IRQ %0d cycles after a write-back, MOD_TIMER %0d",
                           core_cycle - probe_wb_first_cycle, probe_mod_value));
        probe_wb_first_cycle = -1;
      end
    end
  end

  // New settings: the first interrupt after them only sets the baseline
  task automatic probe_moderation(probe_mod_e mode, int value);
    probe_mod = ModOff;
    probe_mod_armed = 0;
    probe_due_cycle = -1;
    probe_wb_first_cycle = -1;
    write_reg(RegIntEn, 0);
    write_reg(RegModCount, mode == ModCount ? value : 0);
    write_reg(RegModTimer, mode == ModTimer ? value : 0);
    cycles(4);
    clear_status(32'(1) << StatusDmaIrq);
    probe_mod_value = value;
    probe_mod = mode;
    probe_fires = 0;
    write_reg(RegIntEn, 32'(1) << StatusDmaIrq);
  endtask

  task automatic test_probe_dma_irq();
    bit [31:0] value;
    bit [31:0] memory_pointer;
    int        bursts;
    probe_active = 1;
    probe_mod = ModOff;
    probe_timer_min = 64'h7FFF_FFFF;
    probe_timer_max = 0;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      ready_low_pct[p] = 10;
      gap_min[p] = 20;
      gap_max[p] = 60;
    end
    bring_up(60.0, 40.0, 16);
    traffic('1, 1);

    // Both triggers off
    probe_moderation(ModOff, 0);
    wait_ns(10_000.0);
    read_reg(RegStatus, value);
    check(!value[StatusDmaIrq], $sformatf("STATUS %08h with moderation off", value));
    check(probe_wb_count > 2, $sformatf("%0d write-backs in 10 us", probe_wb_count));

    // By count: 32 qwords
    probe_moderation(ModCount, 32);
    wait_ns(30_000.0);
    check(probe_fires > 3, $sformatf("%0d interrupts by a count of 256 bytes", probe_fires));
    figure("probe_dma_irq.count_interrupts", $sformatf("%0d", probe_fires));
    figure("probe_dma_irq.count_worst_latency_cycles", $sformatf("%0d", probe_worst_latency));

    // By timer
    probe_moderation(ModTimer, 2000);
    wait_ns(30_000.0);
    check(probe_fires > 3, $sformatf("%0d interrupts by a timer of 2000 cycles", probe_fires));
    figure("probe_dma_irq.timer_interrupts", $sformatf("%0d", probe_fires));
    figure("probe_dma_irq.timer_cycles", $sformatf("%0d to %0d", probe_timer_min,
                                                    probe_timer_max));
    probe_moderation(ModOff, 0);
    u_mem.set_latency(40);

    // Channel disabled under traffic: issued bursts finish, then nothing
    write_reg(RegDmaCtrl, 0);
    wait_ns(300.0);
    bursts = irq_probe_bursts;
    memory_pointer = u_mem.read32(WbAddr);
    wait_ns(5000.0);
    check(irq_probe_bursts == bursts, $sformatf("%0d bursts issued with DMA_CTRL.enable 0",
                                            irq_probe_bursts - bursts));
    check(u_mem.read32(WbAddr) == memory_pointer, "the pointer in host memory moved while disabled");
    read_reg(RegRingWrptr, value);
    check(value - memory_pointer < 32'h8000_0000, $sformatf(
          "RING_WRPTR %08h behind the written-back pointer %08h", value, memory_pointer));
    write_reg(RegDmaCtrl, 1);
    wait_ns(10_000.0);
    drain();

    // Write-back to the last word of its beat: only the four bytes at WB_ADDR
    // may be written, which the memory's window checks. The host then takes the
    // pointer from there.
    host_on = 0;
    memory_pointer = u_mem.read32(WbAddr);
    u_mem.set_window(1, WbAddr + 12, WbAddr + 15);
    write_reg(RegWbAddrLo, WbAddr[31:0] + 12);
    traffic('1, 1);
    wait_ns(3000.0);
    traffic('0, 0);
    wait_ns(5000.0);
    read_reg(RegRingWrptr, value);
    check(u_mem.read32(WbAddr + 12) == value, $sformatf(
          "pointer %08h at WB_ADDR + 12, RING_WRPTR %08h", u_mem.read32(WbAddr + 12), value));
    check(u_mem.read32(WbAddr) == memory_pointer, "the old write-back word was written");
    check(value != memory_pointer, "no records written after the WB_ADDR change");
    for (int i = 0; i < 4; i++) u_mem.write8(WbAddr + i, u_mem.read8(WbAddr + 12 + i));
    host_on = 1;
    drain();
    closing_checks(1, "probe_dma_irq");
    report_figures("probe_dma_irq");
    figure("probe_dma_irq.bursts", $sformatf("%0d", irq_probe_bursts));
    probe_active = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    probe_active = 0;
    wait (test_started);
    if (test_name == "probe_pps") begin
      test_probe_pps();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_servo_entry") begin
      test_probe_servo_entry();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_ref_freerun") begin
      test_probe_ref_freerun();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_status") begin
      test_probe_status();
      test_finished = 1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "probe_dma_irq") begin
      test_probe_dma_irq();
      test_finished = 1;
    end
  end
