// Servo, reference input and periodic output tests of the top-level bench

  import elt_servo_model_pkg::*;

  localparam int unsigned RegServoKp = 'h404;
  localparam int unsigned RegServoKi = 'h408;
  localparam int unsigned RegServoStepTh = 'h40C;
  localparam int unsigned RegServoClamp = 'h410;
  localparam int unsigned RegServoState = 'h418;
  localparam int unsigned RegServoFreq = 'h41C;
  localparam int unsigned RegServoLockTh = 'h420;
  localparam int unsigned RegServoLockCount = 'h424;
  localparam int unsigned RegServoLastOffset = 'h428;
  localparam int unsigned RegRefPeriod = 'h504;
  localparam int unsigned RegRefWindow = 'h508;
  localparam int unsigned RegRefMinWidth = 'h50C;
  localparam int unsigned RegRefOffset = 'h510;
  localparam int unsigned RegRefDiscardLimit = 'h514;
  localparam int unsigned RegOutStartNs = 'h520;
  localparam int unsigned RegOutPeriod = 'h524;
  localparam int unsigned RegOutWidth = 'h528;
  localparam int StatusRefGlitch = 10;
  localparam int StatusRefMissing = 11;
  localparam int StatusServoState = 12;
  localparam int StatusPortUnlocked = 9;

  // Defaults of the specification for the 100 us reference
  localparam int ServoKpDefault = 'h30_0000;
  localparam int ServoKiDefault = 'h80_0000;
  localparam int ServoStepThDefault = 50;
  localparam int ServoClampDefault = 6_553_600;
  localparam int ServoLockThDefault = 2048;
  localparam int ServoLockCountDefault = 8;
  localparam int RefWindowDefault = 100;
  localparam int RefMinWidthDefault = 100;
  localparam int RefDiscardDefault = 4;

  // At 10 us: kp = 0.15 and ki = 0.0099, near the largest the registers hold
  localparam int FastKp = 15_728_640;
  localparam int FastKi = 16_609_443;

  // Targets of the requirements
  localparam int LockSamplesTarget = 32;
  localparam real HeldOffsetTarget = 4.0;

  // The capture is quantized to one core cycle (+/-1.39 ns); the rest covers
  // the rate between the edge and the time read
  localparam real CaptureTolerance = 1.6;

  // A step rests on one sample: capture quantization, rounding to the ns and
  // four times the reference jitter
  localparam real StepTolerance = 1.39 + 0.5 + 4.0;

  // Observation of every reference pulse, 1 us after its edge: the sample
  // has been taken and its word applied, and a step it asks for is pending
  localparam real ObserveDelayNs = 1000.0;

  bit                 servo_watch;
  real                servo_period_ns;
  int                 servo_pulses;
  int                 servo_taken;
  int                 servo_lock_pulse;
  int                 servo_lock_samples;
  real                servo_worst_held;
  real                servo_worst_capture;
  real                servo_worst_lsb;
  int                 servo_words_checked;
  int                 servo_captures_checked;
  int                 servo_held_checked;
  int                 servo_addends_checked;
  bit          [31:0] servo_last_seen_offset;
  bit          [31:0] servo_last_seen_freq;
  bit          [ 1:0] servo_last_seen_state;
  bit          [ 3:0] servo_last_seen_epoch;
  real                servo_last_true;
  bit                 servo_hold_check;
  bit                 servo_accuracy_checks;
  bit                 servo_read_setup_edge;

  function automatic real wrap_period(real value, real period);
    return value - period * $floor(value / period + 0.5);
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // PHC through the read shadow, with the core edge it belongs to
  task automatic servo_phc_read(output real phc_ns, output realtime at);
    bit [31:0] ns_word;
    bit [31:0] sec_low;
    bit [31:0] frac;
    read_reg(RegTimeNs, ns_word);
    at = phc.edge_time;
    if (servo_read_setup_edge) at = phc.prev_edge_time;
    read_reg(RegTimeSecLo, sec_low);
    read_reg(RegTimeFrac, frac);
    phc_ns = real'(sec_low) * 1.0e9 + real'(ns_word[29:0]) + real'(frac) / 4294967296.0;
  endtask

  // PHC rate against true time, from the core oscillator and the word in force
  function automatic real phc_rate(int word);
    return (1.0 + u_core_osc.ppm * 1.0e-6) * (1.0 + real'(word) / 65536.0 * 1.0e-6);
  endfunction

  // Offset of the PHC from the reference's true edges at a real time
  task automatic servo_true_offset(output real offset_ns);
    real       phc_ns;
    realtime   at;
    bit [31:0] word;
    read_reg(RegServoFreq, word);
    servo_phc_read(phc_ns, at);
    offset_ns = wrap_period(phc_ns - (at - u_ref.nearest_nominal(at)) * phc_rate(int'(word)),
                            servo_period_ns);
  endtask

  function automatic elt_servo_cfg_t servo_cfg_from_regs();
    elt_servo_cfg_t value;
    bit [31:0] ctrl;
    ctrl = regs.mirror_of(RegServoCtrl);
    value.enable = ctrl[0];
    value.host_source = ctrl[1];
    value.kp = GainWidth'(regs.mirror_of(RegServoKp));
    value.ki = GainWidth'(regs.mirror_of(RegServoKi));
    value.step_threshold = NsWidth'(regs.mirror_of(RegServoStepTh));
    value.clamp = ClampWidth'(regs.mirror_of(RegServoClamp));
    value.lock_threshold = ServoLockThresholdWidth'(regs.mirror_of(RegServoLockTh));
    value.lock_count = ServoLockCountWidth'(regs.mirror_of(RegServoLockCount));
    return value;
  endfunction

  task automatic servo_program(bit enable, bit host, int kp = ServoKpDefault,
                               int ki = ServoKiDefault, int step_th = ServoStepThDefault,
                               int clamp = ServoClampDefault);
    write_reg(RegServoKp, kp);
    write_reg(RegServoKi, ki);
    write_reg(RegServoStepTh, step_th);
    write_reg(RegServoClamp, clamp);
    write_reg(RegServoLockTh, ServoLockThDefault);
    write_reg(RegServoLockCount, ServoLockCountDefault);
    write_reg(RegServoCtrl, {30'h0, host, enable});
    servo_model.host_freq(int'(regs.mirror_of(RegFreqAdj)));
    servo_model.configure(servo_cfg_from_regs());
    servo_pulses = 0;
    servo_taken = 0;
    servo_lock_pulse = -1;
  endtask

  task automatic ref_program(real period_ns, bit output_on = 0);
    servo_period_ns = period_ns;
    write_reg(RegRefPeriod, $rtoi(period_ns));
    write_reg(RegRefWindow, RefWindowDefault);
    write_reg(RegRefMinWidth, RefMinWidthDefault);
    write_reg(RegRefDiscardLimit, RefDiscardDefault);
    write_reg(RegRefCtrl, {30'h0, output_on, 1'b1});
  endtask

  // Start-up without ports: core at +50 ppm, reference at a chosen initial
  // offset from the PHC, in phase with true time
  task automatic servo_bring_up(real core_ppm, real initial_offset_ns, real period_ns = 100_000.0);
    real phc_ns;
    realtime at;
    for (int p = 0; p < NumPorts; p++) run_port_clock(p, 0);
    u_core_osc.set_ppm(core_ppm);
    reset_all();
    servo_model.reset();
    servo_period_ns = period_ns;
    u_ref.set_period(period_ns);
    u_ref.jitter_rms_ns = 1.0;
    u_ref.width_ns = 1000.0;

    // Put the reference edges initial_offset_ns before the PHC's expected edges
    servo_phc_read(phc_ns, at);
    u_ref.offset_ns = wrap_period(at - phc_ns + initial_offset_ns, period_ns);
    if (u_ref.offset_ns < 0.0) u_ref.offset_ns += period_ns;
    u_ref.enable = 1;
    servo_worst_held = 0.0;
    servo_worst_capture = 0.0;
    servo_worst_lsb = 0.0;
    servo_lock_samples = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Pulse monitor: true offset, capture, arithmetic and state against the model
  // ---------------------------------------------------------------------------

  task automatic servo_observe(realtime actual, real nominal);
    bit [31:0] state_word;
    bit [31:0] freq_word;
    bit [31:0] offset_word;
    bit [31:0] phc_status;
    bit [31:0] ref_word;
    int        whole_ns;
    real       phc_ns;
    realtime   at;
    real       rate;
    real       true_offset;
    real       expected;
    real       seen;
    bit        taken;
    read_reg(RegServoState, state_word);
    read_reg(RegServoFreq, freq_word);
    read_reg(RegServoLastOffset, offset_word);
    read_reg(RegRefOffset, ref_word);
    read_reg(RegPhcStatus, phc_status);
    servo_check_addend(freq_word);
    servo_phc_read(phc_ns, at);
    rate = phc_rate(int'(freq_word));
    true_offset = wrap_period(phc_ns - (at - nominal) * rate, servo_period_ns);
    expected = wrap_period(phc_ns - (at - actual) * rate, servo_period_ns);
    servo_pulses++;
    servo_last_true = true_offset;
    if (trace_stamps)
      $display("SERVO pulse %0d state %0d freq %0d last %.3f true %.3f capture %.3f", servo_pulses,
               state_word[1:0], int'(freq_word), real'(int'(offset_word)) / 256.0, true_offset,
               expected);

    // A sample was taken when the servo shows a new offset or word
    taken = offset_word != servo_last_seen_offset || freq_word != servo_last_seen_freq;
    if (taken && state_word[1:0] != ServoHoldover) begin
      servo_taken++;
      whole_ns = int'(offset_word) >>> 8;
      check(int'(ref_word) == whole_ns, $sformatf(
            "REF_OFFSET %0d ns with SERVO_LAST_OFFSET %0d", int'(ref_word), int'(offset_word)));
      seen = real'(int'(offset_word)) / 256.0;
      if (phc_status[3:0] == servo_last_seen_epoch && magnitude(expected) < 0.4 * servo_period_ns)
      begin
        servo_captures_checked++;
        if (magnitude(seen - expected) > servo_worst_capture)
          servo_worst_capture = magnitude(seen - expected);
        if (servo_accuracy_checks)
          check(magnitude(seen - expected) <= CaptureTolerance, $sformatf(
              "reference offset %.3f ns, the edge was %.3f ns from its expected edge", seen,
              expected));
      end
      servo_model_step(longint'(int'(offset_word)), freq_word);
    end

    // Holdover entered or left, as the reference unit decides
    if (state_word[1:0] == ServoHoldover && servo_model.state == ServoLocked) begin
      servo_model.reference_lost(1);
      servo_check_word("holdover entry", freq_word);
    end
    if (state_word[1:0] == ServoAcquire && servo_model.state == ServoHoldover)
      servo_model.reference_lost(0);
    check(state_word[1:0] == servo_model.state, $sformatf(
          "pulse %0d: SERVO_STATE %0d, model %s", servo_pulses, state_word[1:0],
          servo_model.state.name()));

    // Lock and held offset
    if (servo_lock_pulse < 0 && state_word[1:0] == ServoLocked) begin
      servo_lock_pulse = servo_pulses;
      if (servo_lock_samples < 0) servo_lock_samples = servo_pulses;
    end else if (servo_hold_check && servo_lock_pulse >= 0 && state_word[1:0] == ServoLocked) begin
      servo_held_checked++;
      if (magnitude(true_offset) > servo_worst_held) servo_worst_held = magnitude(true_offset);
      if (servo_accuracy_checks)
        check(magnitude(true_offset) < HeldOffsetTarget, $sformatf(
              "pulse %0d: locked with the PHC %.3f ns from true time", servo_pulses, true_offset));
    end
    servo_last_seen_offset = offset_word;
    servo_last_seen_freq   = freq_word;
    servo_last_seen_state  = state_word[1:0];
    servo_last_seen_epoch  = phc_status[3:0];
  endtask

  task automatic servo_check_word(string what, bit [31:0] word);
    real error;
    error = servo_model.addend_error(longint'(CoreAddendNominal), int'(word));
    servo_words_checked++;
    if (error > servo_worst_lsb) servo_worst_lsb = error;
    check(error <= 1.0, $sformatf(
          "%s: SERVO_FREQ %0d is %.3f addend LSB from the model's %.3f", what, int'(word), error,
          servo_model.freq));
  endtask

  // The PHC's addend in force follows the servo's word by the rate rule
  task automatic servo_check_addend(bit [31:0] word);
    bit [31:0] frac;
    bit [31:0] whole;
    real       error;
    read_reg(RegAddendCurFrac, frac);
    read_reg(RegAddendCurInt, whole);
    error = real'({whole[7:0], frac}) -
        elt_servo_model::addend_exact(longint'(CoreAddendNominal), real'(int'(word)));
    servo_addends_checked++;
    check(magnitude(error) <= 1.0, $sformatf(
          "addend %02h_%08h is %.3f LSB from the rate rule for SERVO_FREQ %0d", whole[7:0], frac,
          error, int'(word)));
  endtask

  task automatic servo_model_step(longint offset, bit [31:0] word);
    servo_result_e result;
    result = servo_model.sample(offset, servo_model.host_source, 0);
    if (result == ServoUpdated) servo_check_word($sformatf("pulse %0d", servo_pulses), word);
  endtask

  initial begin
    servo_watch = 0;
    servo_hold_check = 1;
    servo_accuracy_checks = 1;
    servo_read_setup_edge = $test$plusargs("phc_read_setup_edge");
    forever begin
      @(posedge ref_in);
      #0.001;
      if (servo_watch && rst_n && u_ref.actual_edges.size() > 0 &&
          u_ref.actual_edges[$] > $realtime - 0.01) begin
        realtime actual;
        real nominal;
        actual  = u_ref.actual_edges[$];
        nominal = u_ref.nominal_edges[$];
        wait_ns(ObserveDelayNs);
        if (servo_watch && rst_n) servo_observe(actual, nominal);
      end
    end
  end

  task automatic wait_pulses(int count);
    int target;
    realtime limit;
    target = servo_pulses + count;
    limit  = $realtime + (count + 2) * servo_period_ns + 1.0e5;
    while (servo_pulses < target && $realtime < limit) wait_ns(1000.0);
  endtask

  task automatic wait_servo_locked(int max_pulses);
    while (servo_lock_pulse < 0 && servo_pulses < max_pulses) wait_pulses(1);
  endtask

  task automatic servo_report(string tag);
    figure($sformatf("%s.lock_samples", tag), $sformatf("%0d", servo_lock_samples));
    figure($sformatf("%s.worst_held_offset_ns", tag), $sformatf("%.3f", servo_worst_held));
    figure($sformatf("%s.held_samples", tag), $sformatf("%0d", servo_held_checked));
    figure($sformatf("%s.worst_capture_error_ns", tag), $sformatf("%.3f", servo_worst_capture));
    figure($sformatf("%s.worst_addend_error_lsb", tag), $sformatf("%.3f", servo_worst_lsb));
    figure($sformatf("%s.samples_taken", tag), $sformatf("%0d", servo_taken));
    figure($sformatf("%s.words_checked", tag), $sformatf("%0d", servo_words_checked));
    figure($sformatf("%s.addends_checked", tag), $sformatf("%0d", servo_addends_checked));
    check(servo_words_checked > 0, $sformatf("%s: no servo word was checked", tag));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // The requirement's case: 100 us reference, core 50 ppm fast, 1 ns jitter
  task automatic servo_lock_case(string tag, real initial_offset_ns);
    servo_bring_up(50.0, initial_offset_ns);
    ref_program(100_000.0);
    servo_program(1, 0);
    servo_watch = 1;
    wait_servo_locked(80);
    check(servo_lock_samples > 0 && servo_lock_samples <= LockSamplesTarget, $sformatf(
          "%s: locked after %0d samples from a %.0f ns offset, target %0d", tag,
          servo_lock_samples, initial_offset_ns, LockSamplesTarget));
    wait_pulses(30);
    servo_watch = 0;
    servo_report(tag);
  endtask

  task automatic test_servo_lock();
    servo_lock_case("servo_lock", 60.0);
  endtask

  task automatic test_servo_lock_phase();
    servo_lock_case("servo_lock_phase", 500.0);
  endtask

  // A 37 us offset takes the step path, then the loop locks
  task automatic test_servo_step();
    bit [31:0] value;
    real offset;
    servo_bring_up(50.0, 37_000.0);
    ref_program(100_000.0);
    servo_program(1, 0);
    servo_watch = 1;
    wait_pulses(1);
    check(servo_model.steps == 1, $sformatf("%0d steps in the model after the first pulse",
                                            servo_model.steps));
    read_reg(RegPhcStatus, value);
    check(value[4] || value[3:0] == 1, $sformatf("PHC_STATUS %08h: no step after a 37 us offset",
                                                 value));
    wait_ns(3000.0);
    read_reg(RegPhcStatus, value);
    check(value[3:0] == 1 && !value[4], $sformatf("PHC_STATUS %08h after the servo step", value));
    servo_true_offset(offset);
    figure("servo_step.offset_after_step_ns", $sformatf("%.3f", offset));
    check(magnitude(offset) < StepTolerance, $sformatf("PHC %.3f ns from true time after the step",
                                                       offset));
    wait_servo_locked(60);
    check(servo_lock_samples > 0 && servo_lock_samples <= LockSamplesTarget, $sformatf(
          "servo_step: locked after %0d samples, target %0d", servo_lock_samples,
          LockSamplesTarget));
    wait_pulses(10);
    servo_watch = 0;
    read_reg(RegStatus, value);
    check(value[StatusServoState] && value[StatusStepDone], $sformatf(
          "STATUS %08h after a servo step and lock", value));
    servo_report("servo_step");
  endtask

  // Host-fed offsets: the bench plays a PTP stack that measures the PHC
  // against true time with 1 ns of noise, once every 100 us
  task automatic test_servo_host();
    real offset;
    real noisy;
    int  samples;
    int  lock_at;
    bit [31:0] state_word;
    bit [31:0] freq_word;
    servo_bring_up(50.0, 60.0);
    u_ref.enable = 0;
    write_reg(RegRefCtrl, 0);
    servo_program(1, 1);
    lock_at = -1;
    servo_worst_held = 0.0;
    for (samples = 1; samples <= 70; samples++) begin
      servo_true_offset(offset);
      noisy = offset + u_ref.normal();
      write_reg(RegServoOffset, $rtoi($floor(noisy * 256.0)));
      void'(servo_model.sample(longint'($rtoi($floor(noisy * 256.0))), 1, 0));
      wait_ns(1000.0);
      read_reg(RegServoFreq, freq_word);
      read_reg(RegServoState, state_word);
      servo_check_word($sformatf("host sample %0d", samples), freq_word);
      servo_check_addend(freq_word);
      check(state_word[1:0] == servo_model.state, $sformatf(
            "host sample %0d: SERVO_STATE %0d, model %s", samples, state_word[1:0],
            servo_model.state.name()));
      if (lock_at < 0 && state_word[1:0] == ServoLocked) lock_at = samples;
      else if (lock_at > 0 && magnitude(offset) > servo_worst_held)
        servo_worst_held = magnitude(offset);
      wait_ns(99_000.0);
    end
    servo_lock_samples = lock_at;
    check(lock_at > 0 && lock_at <= LockSamplesTarget, $sformatf(
          "servo_host: locked after %0d host samples", lock_at));

    // FREQ_ADJ is stored while the servo runs and applied when it stops
    write_reg(RegFreqAdj, 32'h0001_0000);
    wait_ns(1000.0);
    read_reg(RegServoFreq, state_word);
    check(state_word == freq_word, $sformatf("FREQ_ADJ write moved SERVO_FREQ to %0d while locked",
                                             int'(state_word)));
    servo_check_addend(freq_word);
    servo_model.host_freq(32'h0001_0000);
    write_reg(RegServoCtrl, 32'h2);
    servo_model.configure(servo_cfg_from_regs());
    wait_ns(1000.0);
    read_reg(RegServoState, state_word);
    check(state_word[1:0] == ServoFreeRun, $sformatf("SERVO_STATE %0d after disable",
                                                     state_word[1:0]));
    read_reg(RegServoFreq, freq_word);
    check(freq_word == 32'h0001_0000, $sformatf("SERVO_FREQ %08h after disable, FREQ_ADJ 00010000",
                                                freq_word));
    servo_check_addend(32'h0001_0000);
    check(servo_worst_held < HeldOffsetTarget, $sformatf(
          "servo_host: locked offset reached %.3f ns", servo_worst_held));
    servo_report("servo_host");
  endtask

  // Reference lost: holdover on the average word, then back to lock
  task automatic test_servo_holdover();
    bit [31:0] value;
    bit [31:0] held_word;
    real drift_start;
    real drift_end;
    int  pulses_before;
    realtime lost_at;
    servo_accuracy_checks = 0;
    servo_bring_up(50.0, 60.0);
    ref_program(100_000.0);
    servo_program(1, 0);
    servo_watch = 1;
    wait_servo_locked(60);
    wait_pulses(12);
    clear_status(32'h1FFF);

    // Loss: holdover after the fourth missing pulse
    u_ref.enable = 0;
    lost_at = $realtime;
    servo_watch = 0;
    do begin
      wait_ns(5000.0);
      read_reg(RegServoState, value);
    end while (value[1:0] != ServoHoldover && $realtime < lost_at + 1.0e6);
    figure("servo_holdover.loss_to_holdover_us", $sformatf("%.1f", ($realtime - lost_at) / 1000.0));
    check(value[1:0] == ServoHoldover, "no holdover after the reference was lost");
    check($realtime - lost_at > (RefDiscardDefault + 0.5) * servo_period_ns &&
          $realtime - lost_at < (RefDiscardDefault + 1.5) * servo_period_ns, $sformatf(
          "holdover %.1f us after the last pulse, limit %0d discards",
          ($realtime - lost_at) / 1000.0, RefDiscardDefault));
    read_reg(RegStatus, value);
    check(value[StatusRefMissing] && value[StatusServoState], $sformatf(
          "STATUS %08h after the reference was lost", value));
    servo_model.reference_lost(1);
    read_reg(RegServoFreq, held_word);
    servo_check_word("holdover", held_word);

    // The word is held while the reference is away
    servo_true_offset(drift_start);
    wait_ns(800_000.0);
    read_reg(RegServoFreq, value);
    check(value == held_word, $sformatf("SERVO_FREQ moved from %0d to %0d in holdover",
                                        int'(held_word), int'(value)));
    read_reg(RegServoState, value);
    check(value[1:0] == ServoHoldover, $sformatf("SERVO_STATE %0d during the loss", value[1:0]));
    servo_true_offset(drift_end);
    figure("servo_holdover.drift_ns_per_ms", $sformatf("%.3f", (drift_end - drift_start) / 0.8));

    // Return: acquire and lock again
    servo_last_seen_state = ServoHoldover;
    servo_lock_pulse = -1;
    pulses_before = servo_pulses;
    servo_watch = 1;
    u_ref.enable = 1;
    wait_servo_locked(servo_pulses + 60);
    figure("servo_holdover.relock_samples", $sformatf("%0d", servo_pulses - pulses_before));
    check(servo_lock_pulse > 0, "no lock after the reference returned");
    wait_pulses(10);
    servo_watch = 0;
    servo_report("servo_holdover");
  endtask

  // A host step during holdover moves the PHC 10 us away from the reference:
  // the pulses come back at the right spacing outside the window, the servo
  // returns to acquire and steps back
  task automatic test_servo_return();
    bit [31:0] value;
    realtime   limit;
    real       offset;
    int        steps_before;
    servo_accuracy_checks = 0;
    servo_bring_up(50.0, 60.0);
    ref_program(100_000.0);
    servo_program(1, 0);
    servo_watch = 1;
    wait_servo_locked(60);
    wait_pulses(5);
    servo_watch = 0;
    u_ref.enable = 0;
    limit = $realtime + 1.0e6;
    do begin
      wait_ns(5000.0);
      read_reg(RegServoState, value);
    end while (value[1:0] != ServoHoldover && $realtime < limit);
    check(value[1:0] == ServoHoldover, "no holdover after the reference was lost");
    servo_model.reference_lost(1);
    step_request(0, 32'd10_000);
    wait_ns(5000.0);
    servo_true_offset(offset);
    figure("servo_return.offset_after_host_step_ns", $sformatf("%.1f", offset));
    check(offset > 9_990.0 && offset < 10_010.0, $sformatf(
          "PHC %.1f ns from true time after a 10 us host step", offset));

    // Return at the old phase
    clear_status(32'h1FFF);
    steps_before = servo_model.steps;
    servo_last_seen_state = ServoHoldover;
    servo_lock_pulse = -1;
    servo_watch = 1;
    u_ref.enable = 1;
    wait_servo_locked(servo_pulses + 60);
    check(servo_model.steps == steps_before + 1, $sformatf(
          "%0d servo steps after the moved reference returned, expected one",
          servo_model.steps - steps_before));
    check(servo_lock_pulse > 0, "no lock after the moved reference returned");
    wait_pulses(3);
    servo_watch = 0;
    servo_true_offset(offset);
    figure("servo_return.offset_after_relock_ns", $sformatf("%.3f", offset));
    check(magnitude(offset) < HeldOffsetTarget + 2.8, $sformatf(
          "PHC %.3f ns from true time after the return", offset));
    read_reg(RegStatus, value);
    check(value[StatusServoState] && value[StatusStepDone], $sformatf(
          "STATUS %08h after the return", value));
    servo_report("servo_return");
  endtask

  // The shortest period, with gains scaled for it, from a 7 us offset
  task automatic test_servo_fast();
    servo_accuracy_checks = 0;
    servo_bring_up(50.0, 7_000.0, 10_000.0);
    ref_program(10_000.0);
    servo_program(1, 0, FastKp, FastKi);
    servo_watch = 1;
    wait_servo_locked(200);
    check(servo_lock_pulse > 0, "no lock with a 10 us reference");
    wait_pulses(50);
    servo_watch = 0;
    servo_report("servo_fast");
  endtask

  // Every state and move at the shortest period, where a pulse is only 10 us
  // of simulation. Host changes are made just after the pulse monitor has
  // checked a pulse, so that the model sees every sample the servo takes.
  task automatic servo_quiet_point();
    wait_pulses(1);
    servo_watch = 0;
  endtask

  task automatic servo_expect_state(elt_servo_state_e state, string what);
    bit [31:0] value;
    read_reg(RegServoState, value);
    check(value[1:0] == state && servo_model.state == state, $sformatf(
          "%s: SERVO_STATE %0d, model %s, expected %s", what, value[1:0],
          servo_model.state.name(), state.name()));
  endtask

  task automatic servo_disable(string what);
    bit [31:0] word;
    write_reg(RegServoCtrl, 0);
    servo_model.configure(servo_cfg_from_regs());
    servo_expect_state(ServoFreeRun, what);
    read_reg(RegServoFreq, word);
    check(word == regs.mirror_of(RegFreqAdj), $sformatf(
          "%s: SERVO_FREQ %08h, FREQ_ADJ %08h", what, word, regs.mirror_of(RegFreqAdj)));
  endtask

  task automatic servo_relock(string what);
    servo_program(1, 0, FastKp, FastKi);
    servo_watch = 1;
    wait_servo_locked(200);
    check(servo_lock_pulse > 0, $sformatf("%s: no lock within 200 pulses", what));
  endtask

  task automatic servo_lose_reference(string what);
    bit [31:0] value;
    realtime   lost_at;
    servo_quiet_point();
    u_ref.enable = 0;
    lost_at = $realtime;
    do begin
      wait_ns(2000.0);
      read_reg(RegServoState, value);
    end while (value[1:0] == ServoLocked && $realtime < lost_at + 10.0 * servo_period_ns);
    check(value[1:0] == ServoHoldover, $sformatf("%s: SERVO_STATE %0d after the reference was lost",
                                                 what, value[1:0]));
    servo_model.reference_lost(1);
    read_reg(RegServoFreq, value);
    servo_check_word(what, value);
  endtask

  task automatic test_servo_moves();
    int steps_before;
    servo_accuracy_checks = 0;
    servo_bring_up(50.0, 60.0, 10_000.0);
    ref_program(10_000.0);

    // Acquire, disabled before lock
    servo_program(1, 0, FastKp, FastKi);
    servo_watch = 1;
    wait_pulses(2);
    servo_quiet_point();
    servo_expect_state(ServoAcquire, "two pulses after enable");
    servo_disable("disabled in acquire");

    // Locked, disabled
    servo_relock("first lock");
    servo_quiet_point();
    servo_disable("disabled while locked");

    // Locked, then the reference phase moves past the step threshold. The
    // source has placed its next edge already, so the move shows a pulse later.
    servo_relock("lock after disable");
    servo_quiet_point();
    steps_before = servo_model.steps;
    u_ref.offset_ns += 80.0;
    servo_watch = 1;
    wait_pulses(3);
    check(servo_model.steps == steps_before + 1, $sformatf(
          "%0d servo steps after an 80 ns move of the reference, expected one",
          servo_model.steps - steps_before));
    servo_lock_pulse = -1;
    wait_servo_locked(servo_pulses + 200);
    check(servo_lock_pulse > 0, "no lock after the reference moved");

    // Reference lost while locked, then back
    servo_lose_reference("holdover");
    servo_last_seen_state = ServoHoldover;
    servo_lock_pulse = -1;
    servo_watch = 1;
    u_ref.enable = 1;
    wait_servo_locked(servo_pulses + 200);
    check(servo_lock_pulse > 0, "no lock after the reference returned");

    // Lost again, disabled in holdover
    servo_lose_reference("second holdover");
    servo_disable("disabled in holdover");
    servo_report("servo_moves");
    figure("servo_moves.state_changes", $sformatf("%0d", servo_model.state_changes));
  endtask

  // Glitches and missing pulses while locked, then a run that reaches the limit
  task automatic test_servo_glitch();
    bit [31:0] value;
    servo_accuracy_checks = 0;
    servo_bring_up(50.0, 60.0);
    ref_program(100_000.0);
    servo_program(1, 0);
    servo_watch = 1;
    wait_servo_locked(60);
    wait_pulses(10);
    clear_status(32'h1FFF);

    // A short pulse 20 us after an edge
    u_ref.glitch(20_000.0, 30.0);
    wait_pulses(1);
    wait_ns(30_000.0);
    read_reg(RegStatus, value);
    check(value[StatusRefGlitch] && !value[StatusRefMissing], $sformatf(
          "STATUS %08h after a short pulse", value));
    clear_status(32'h1FFF);
    wait_pulses(1);

    // A missing pulse
    u_ref.skip(1);
    wait_ns(servo_period_ns * 2.2);
    read_reg(RegStatus, value);
    check(value[StatusRefMissing], $sformatf("STATUS %08h after a missing pulse", value));
    read_reg(RegServoState, value);
    check(value[1:0] == ServoLocked, $sformatf("SERVO_STATE %0d after one missing pulse",
                                               value[1:0]));
    clear_status(32'h1FFF);
    wait_pulses(2);

    // An edge 500 ns early: a glitch, and its expected edge is missing
    u_ref.shift_next(-500.0);
    wait_ns(servo_period_ns * 2.2);
    read_reg(RegStatus, value);
    check(value[StatusRefGlitch] && value[StatusRefMissing], $sformatf(
          "STATUS %08h after an early pulse", value));
    clear_status(32'h1FFF);
    wait_pulses(2);

    // An edge 500 ns late is ignored, and its expected edge is missing
    u_ref.shift_next(500.0);
    wait_ns(servo_period_ns * 2.2);
    read_reg(RegStatus, value);
    check(!value[StatusRefGlitch] && value[StatusRefMissing], $sformatf(
          "STATUS %08h after a late pulse", value));
    clear_status(32'h1FFF);
    wait_pulses(2);

    // A pulse a little under the minimum width is a glitch. Whether its
    // expected edge is also missing is left open by the specification.
    u_ref.width_ns = 0.9 * RefMinWidthDefault;
    wait_pulses(1);
    u_ref.width_ns = 1000.0;
    wait_ns(servo_period_ns * 1.5);
    read_reg(RegStatus, value);
    check(value[StatusRefGlitch], $sformatf(
          "STATUS %08h after a %.0f ns pulse", value, 0.9 * RefMinWidthDefault));
    clear_status(32'h1FFF);
    wait_pulses(2);

    // Three missing pulses stay under the limit of four
    u_ref.skip(RefDiscardDefault - 1);
    wait_ns(servo_period_ns * (RefDiscardDefault + 1.5));
    read_reg(RegServoState, value);
    check(value[1:0] == ServoLocked, $sformatf(
          "SERVO_STATE %0d after %0d discards, limit %0d", value[1:0], RefDiscardDefault - 1,
          RefDiscardDefault));
    wait_pulses(2);

    // Four in a row reach it
    servo_watch = 0;
    u_ref.skip(RefDiscardDefault);
    wait_ns(servo_period_ns * (RefDiscardDefault + 1.5));
    read_reg(RegServoState, value);
    check(value[1:0] == ServoHoldover, $sformatf(
          "SERVO_STATE %0d after %0d discards in a row", value[1:0], RefDiscardDefault));
    figure("servo_glitch.glitches_sent", $sformatf("%0d", u_ref.glitches));
    figure("servo_glitch.pulses_skipped", $sformatf("%0d", u_ref.skipped));
    servo_report("servo_glitch");
  endtask

  // Period change from 100 us to 50 us while locked
  task automatic test_servo_period();
    bit [31:0] value;
    bit [31:0] word;
    servo_bring_up(50.0, 60.0);
    ref_program(100_000.0);
    servo_program(1, 0);
    servo_watch = 1;
    wait_servo_locked(60);
    wait_pulses(10);
    @(posedge ref_in);
    wait_ns(5000.0);
    u_ref.set_period(50_000.0);
    servo_period_ns = 50_000.0;
    write_reg(RegRefPeriod, 50_000);
    wait_pulses(4);
    read_reg(RegServoState, value);
    check(value[1:0] == ServoLocked, $sformatf("SERVO_STATE %0d after the period change",
                                               value[1:0]));
    read_reg(RegStatus, value);
    check(!value[StatusRefGlitch] && !value[StatusRefMissing], $sformatf(
          "STATUS %08h after the period change", value));
    wait_pulses(30);

    // With the input disabled the servo keeps its state and word
    clear_status(32'h1FFF);
    read_reg(RegServoFreq, word);
    write_reg(RegRefCtrl, 0);
    wait_ns(6.0 * servo_period_ns);
    read_reg(RegServoState, value);
    check(value[1:0] == ServoLocked, $sformatf("SERVO_STATE %0d with the reference disabled",
                                               value[1:0]));
    read_reg(RegServoFreq, value);
    check(value == word, "SERVO_FREQ moved with the reference disabled");
    read_reg(RegStatus, value);
    check(!value[StatusRefMissing] && !value[StatusRefGlitch], $sformatf(
          "STATUS %08h with the reference disabled", value));
    write_reg(RegRefCtrl, 1);
    wait_pulses(10);
    read_reg(RegServoState, value);
    check(value[1:0] == ServoLocked, $sformatf("SERVO_STATE %0d after the reference is enabled",
                                               value[1:0]));
    servo_watch = 0;
    servo_report("servo_period");
  endtask

  // Periodic output against the PHC and against true time
  task automatic test_ref_output();
    real     rises        [$];
    real     falls        [$];
    real     phc_ns;
    realtime at;
    real     phc_offset;
    real     worst_phase;
    real     past_min;
    real     past_max;
    real     worst_width;
    real     worst_period;
    real     start_ns;
    real     period_ns;
    real     width_ns;
    bit      [31:0] word;
    servo_bring_up(50.0, 60.0);
    ref_program(100_000.0);
    servo_program(1, 0);
    servo_watch = 1;
    wait_servo_locked(60);
    wait_pulses(4);
    servo_hold_check = 0;
    start_ns  = 250.0;
    period_ns = 10_000.0;
    width_ns  = 1_000.0;
    write_reg(RegOutStartNs, $rtoi(start_ns));
    write_reg(RegOutPeriod, $rtoi(period_ns));
    write_reg(RegOutWidth, $rtoi(width_ns));
    write_reg(RegRefCtrl, 32'h3);

    // OUT_START_NS is taken at a second boundary, so step the PHC to 300 us
    // before one, by whole reference periods to keep the servo's phase
    @(posedge ref_in);
    wait_ns(5000.0);
    servo_phc_read(phc_ns, at);
    step_request(0, 32'($rtoi($floor((1.0e9 - 300_000.0 - (phc_ns - 1.0e9 * $floor(phc_ns / 1.0e9)))
                                     / servo_period_ns) * servo_period_ns)));
    wait_ns(3000.0);
    servo_last_seen_epoch = servo_last_seen_epoch + 1;
    wait_ns(300_000.0);
    fork
      begin
        realtime limit;
        limit = $realtime + 30 * period_ns;
        while (rises.size() < 24 && $realtime < limit) begin
          @(pps_out or posedge clk);
          if (pps_out === 1'b1 && (rises.size() == falls.size())) rises.push_back($realtime);
          if (pps_out === 1'b0 && (rises.size() > falls.size())) falls.push_back($realtime);
        end
      end
      begin
        wait_ns(5.0 * period_ns);
        read_reg(RegServoFreq, word);
        servo_phc_read(phc_ns, at);
        phc_offset = phc_ns - at;
      end
    join
    check(rises.size() >= 20, $sformatf("%0d rises of pps_out in 30 periods", rises.size()));
    worst_phase = 0.0;
    past_min = 1.0e9;
    past_max = -1.0e9;
    worst_width = 0.0;
    worst_period = 0.0;
    for (int i = 1; i < rises.size() && i < falls.size(); i++) begin
      real phc_at_rise;
      real into_period;
      real true_phase;
      // The PHC at the rise must be at or past the rise time, by under a cycle
      phc_at_rise = phc_offset + rises[i] + (rises[i] - at) * (phc_rate(int'(word)) - 1.0);
      into_period = phc_at_rise - start_ns -
          period_ns * $floor((phc_at_rise - start_ns) / period_ns);
      if (into_period > period_ns / 2.0) into_period -= period_ns;
      if (into_period < past_min) past_min = into_period;
      if (into_period > past_max) past_max = into_period;
      check(into_period >= -0.3 && into_period < 3.1, $sformatf(
            "pps_out rose with the PHC %.3f ns past its rise time", into_period));
      true_phase = wrap_period(rises[i] - u_ref.offset_ns - start_ns, period_ns);
      if (magnitude(true_phase) > worst_phase) worst_phase = magnitude(true_phase);
      check(true_phase > -HeldOffsetTarget && true_phase < HeldOffsetTarget + 2.8, $sformatf(
            "pps_out rose %.3f ns from its time in true time", true_phase));
      if (magnitude(falls[i] - rises[i] - width_ns) > worst_width)
        worst_width = magnitude(falls[i] - rises[i] - width_ns);
      check(magnitude(falls[i] - rises[i] - width_ns) < 2.9, $sformatf(
            "pps_out high for %.3f ns, width %.0f", falls[i] - rises[i], width_ns));
      if (magnitude(rises[i] - rises[i-1] - period_ns) > worst_period)
        worst_period = magnitude(rises[i] - rises[i-1] - period_ns);
      check(magnitude(rises[i] - rises[i-1] - period_ns) < 2.9, $sformatf(
            "pps_out period %.3f ns, programmed %.0f", rises[i] - rises[i-1], period_ns));
    end

    // A width past the period keeps the output high
    write_reg(RegOutWidth, $rtoi(1.2 * period_ns));
    wait_ns(2.0 * period_ns);
    begin
      int low_cycles;
      low_cycles = 0;
      repeat ($rtoi(3.0 * period_ns / 2.7777)) begin
        @(posedge clk);
        if (pps_out !== 1'b1) low_cycles++;
      end
      check(low_cycles == 0, $sformatf(
            "pps_out low for %0d cycles with OUT_WIDTH past OUT_PERIOD", low_cycles));
    end
    servo_watch = 0;
    figure("ref_output.pulses", $sformatf("%0d", rises.size()));
    figure("ref_output.phc_past_rise_time_ns", $sformatf("%.3f to %.3f", past_min, past_max));
    figure("ref_output.worst_phase_to_true_ns", $sformatf("%.3f", worst_phase));
    figure("ref_output.worst_width_error_ns", $sformatf("%.3f", worst_width));
    figure("ref_output.worst_period_error_ns", $sformatf("%.3f", worst_period));
    servo_report("ref_output");
  endtask

  // Core reset while locked, with an APB read in the first cycle after it
  task automatic test_servo_core_reset();
    bit   [31:0] value;
    bit          err;
    logic [31:0] data;
    servo_accuracy_checks = 0;
    servo_bring_up(50.0, 60.0);
    ref_program(100_000.0);
    servo_program(1, 0);
    servo_watch = 1;
    wait_servo_locked(60);
    wait_pulses(3);
    servo_watch = 0;
    wait_ns(40_000.0);
    @(posedge clk);
    rst_n = 1'b0;
    cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    regs.reset_mirror();
    phc.reset();
    servo_model.reset();
    @(posedge clk);
    u_apb.transfer(1'b0, ApbAddrWidth'(RegServoState), 32'h0, 4'h0, data, err, 1'b1);
    check(data == 0 && !err, $sformatf("SERVO_STATE read %08h in the first cycle after reset",
                                       data));
    foreach (regs.list[i]) begin
      if (regs.list[i].addr >= 'h400 && regs.list[i].addr < 'h600 &&
          regs.list[i].volatile_mask != 32'hFFFF_FFFF)
        read_reg(regs.list[i].addr, value);
    end
    read_reg(RegServoFreq, value);
    check(value == 0, $sformatf("SERVO_FREQ %08h after the core reset", value));
    read_reg(RegServoLastOffset, value);
    check(value == 0, $sformatf("SERVO_LAST_OFFSET %08h after the core reset", value));
    read_reg(RegAddendCurFrac, value);
    check(value == 32'hC71C_71C7, $sformatf("ADDEND_CUR_FRAC %08h after the core reset", value));

    // Lock again from the reset PHC
    servo_last_seen_state = ServoFreeRun;
    ref_program(100_000.0);
    servo_program(1, 0);
    servo_worst_held = 0.0;
    servo_watch = 1;
    wait_servo_locked(80);
    check(servo_lock_pulse > 0, "no lock after the core reset");
    wait_pulses(5);
    servo_watch = 0;
    servo_report("servo_core_reset");
  endtask

  // Minimal build: the servo's registers read 0 and ignore writes, and its
  // offset writes leave the PHC alone; the reference unit is still there
  task automatic test_servo_minimal();
    bit [31:0] value;
    bit [31:0] addend_before;
    int unsigned servo_addresses[$];
    servo_addresses = '{RegServoCtrl, RegServoKp, RegServoKi, RegServoStepTh, RegServoClamp,
                        RegServoOffset, RegServoState, RegServoFreq, RegServoLockTh,
                        RegServoLockCount, RegServoLastOffset};
    for (int p = 0; p < NumPorts; p++) run_port_clock(p, 0);
    reset_all();
    ref_program(10_000.0);
    u_ref.set_period(10_000.0);
    u_ref.enable = 1;
    read_reg(RegAddendCurFrac, addend_before);
    foreach (servo_addresses[i]) write_reg(servo_addresses[i], 32'hFFFF_FFFF);
    write_reg(RegServoCtrl, 32'h1);
    for (int i = 0; i < 5; i++) begin
      write_reg(RegServoOffset, 32'h0100_0000);
      wait_ns(1000.0);
    end
    foreach (servo_addresses[i]) begin
      read_reg(servo_addresses[i], value);
      check(value == 0, $sformatf("servo register %03h reads %08h in the minimal build",
                                  servo_addresses[i], value));
    end
    read_reg(RegAddendCurFrac, value);
    check(value == addend_before, $sformatf("servo offsets moved the addend to %08h", value));
    wait_ns(50_000.0);
    read_reg(RegRefOffset, value);
    figure("servo_minimal.ref_offset_ns", $sformatf("%0d", int'(value)));
    check(value != 0, "REF_OFFSET still 0 with pulses arriving in the minimal build");
    figure("servo_minimal.registers_checked", $sformatf("%0d", servo_addresses.size()));
  endtask

  // Largest SERVO_CLAMP the register block keeps, 900 ppm
  localparam int ServoClampBound = 58_982_400;

  // With no proportional term, ki = 2^20 and a host offset of 1,228,800
  // (4.8 us), each sample moves the integrator by 300 ppm
  localparam int TrimEdgeKi = 1 << 20;
  localparam int TrimEdgeOffset = 1_228_800;

  // The PHC model takes the servo's word and ramps to it, then is moved onto
  // the design's PHC to take out the time it ran on the old word
  real trim_worst_anchor_ns;

  task automatic follow_servo_word(bit [31:0] word);
    tb_time_t seen;
    tb_time_t expected;
    bit       valid;
    real      difference;
    if (phc.freq_adj != int'(word)) phc.load_word(int'(word));
    while (phc.ramping()) wait_ns(100.0);
    read_time(seen, expected, valid);
    difference = tb_diff_ns(seen, expected);
    if (magnitude(difference) > trim_worst_anchor_ns) trim_worst_anchor_ns = magnitude(difference);
    check(valid && magnitude(difference) < 0.5, $sformatf(
          "PHC %.3f ns from the model after the frequency word became %0d", difference, int'(word)));
    phc.calibrate(tb_sub(seen, expected));
  endtask

  // Servo word at the clamp's bound and a slew at its ceiling in the same
  // direction, with ports 100 ppm either side of the time clock. Every port
  // must stay locked and every stamp within 1.5 ns.
  task automatic test_trim_edge(string tag, int sign);
    bit [31:0] word;
    bit [31:0] value;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      set_port_clock(p, (p % 2 == 0) ? 100.0 : -100.0, 0.0);
      ready_low_pct[p] = 30;
      gap_min[p] = 0;
      gap_max[p] = 10;
    end
    bring_up(90.0, 50.0);
    clear_status(32'(1) << StatusPortUnlocked);
    trim_worst_anchor_ns = 0.0;

    // Every bit of the clamp written, and no step threshold
    servo_program(1, 1, 0, TrimEdgeKi, 0, 32'h03FF_FFFF);
    read_reg(RegServoClamp, value);
    check(value == ServoClampBound, $sformatf("SERVO_CLAMP all ones reads %0d", value));

    // Four samples: 300, 600 and 900 ppm, then held at the clamp
    for (int count = 1; count <= 4; count++) begin
      write_reg(RegServoOffset, 32'(-sign * TrimEdgeOffset));
      void'(servo_model.sample(longint'(-sign * TrimEdgeOffset), 1, 0));
      wait_ns(1000.0);
      read_reg(RegServoFreq, word);
      servo_check_word($sformatf("%s sample %0d", tag, count), word);
      follow_servo_word(word);
      servo_check_addend(word);
      wait_ns(5000.0);
    end
    check(int'(word) == sign * ServoClampBound, $sformatf(
          "%s: SERVO_FREQ %0d, expected the clamp's bound %0d", tag, int'(word),
          sign * ServoClampBound));

    slew_at_ceiling(tag, sign, 5000.0);
    read_reg(RegServoFreq, word);
    check(int'(word) == sign * ServoClampBound, $sformatf(
          "%s: SERVO_FREQ %0d at the end", tag, int'(word)));
    check_edge_end(tag);
  endtask

  // Slew at its ceiling on top, under traffic. All ones in SLEW_RATE is kept
  // as 500 ppm, and 20 ns at 500 ppm lasts 40 us.
  task automatic slew_at_ceiling(string tag, int sign, real settle_ns);
    bit [31:0] value;
    traffic('1, has_rx);
    wait_ns(settle_ns);
    check_time_read();
    write_reg(RegSlewRate, 32'h3FF);
    write_reg(RegSlewOffset, 32'(sign * 20));
    for (int i = 0; i < 5; i++) begin
      wait_ns(9000.0);
      check_time_read();
    end
    read_reg(RegPhcStatus, value);
    check(!value[5], $sformatf("%s: slew still active after 45 us", tag));
    wait_ns(5000.0);
    drain();
  endtask

  // Nothing unlocked on the way
  task automatic check_edge_end(string tag);
    bit [31:0] value;
    read_reg(RegStatus, value);
    check(!value[StatusPortUnlocked], $sformatf("%s: a port lost lock (STATUS %08h)", tag, value));
    for (int p = 0; p < NumPorts; p++) begin
      read_reg(port_reg(p, PortStatus), value);
      check(value[1], $sformatf("%s: port %0d not locked at the end", tag, p));
    end
    check(sb.unlocked_records == 0, $sformatf(
          "%s: %0d records flagged unlocked", tag, sb.unlocked_records));
    check(sb.accuracy_checked > 0 && magnitude(sb.worst_error_ns) <= 1.5, $sformatf(
          "%s: %0d stamps checked, worst %.3f ns", tag, sb.accuracy_checked, sb.worst_error_ns));
    closing_checks(1, tag);
    report_figures(tag);
    figure($sformatf("%s.worst_model_anchor_ns", tag), $sformatf("%.3f", trim_worst_anchor_ns));
  endtask

  // Host word and addend base at their bounds and a slew at its ceiling in
  // the same direction, with ports 100 ppm either side and two of them
  // drifting. The base's 10 ppm is carried by the port loops alone.
  localparam int FreqAdjBound = 58_982_400;
  localparam bit [31:0] AddendBaseIntBound = 32'h2;

  // The edge tests start traffic 25 us after the rate writes, and
  // freq_step_slew at once, with the slew written while the PHC still ramps
  // to the new word.
  localparam real FreqEdgeSettleNs = 25_000.0;

  // Addend base written past its bound, then the host word with every bit
  // set, in the direction given. Both must read back at their bounds.
  task automatic set_rate_bounds(string tag, int sign, output bit [31:0] word);
    bit [31:0] value;
    write_reg(RegAddendFrac, sign > 0 ? 32'hFFFF_FFFF : 32'h0000_0000);
    write_reg(RegAddendInt, sign > 0 ? 32'hFF : 32'h0);
    read_reg(RegAddendInt, value);
    check(value == AddendBaseIntBound, $sformatf("%s: ADDEND_INT reads %0d", tag, value));
    wait_ns(1000.0);
    follow_servo_word(32'h0);
    write_reg(RegFreqAdj, sign > 0 ? 32'h7FFF_FFFF : 32'h8000_0000);
    read_reg(RegFreqAdj, word);
    check(int'(word) == sign * FreqAdjBound, $sformatf("%s: FREQ_ADJ reads %0d", tag, int'(word)));
  endtask

  task automatic test_freq_edge(string tag, int sign, real settle_ns);
    bit [31:0] word;
    speculative_pct = 100;
    for (int p = 0; p < NumPorts; p++) begin
      set_port_clock(p, (p % 2 == 0) ? 100.0 : -100.0, (p < 2) ? 0.0 : ((p % 2 == 0) ? 0.3 : -0.3));
      ready_low_pct[p] = 30;
      gap_min[p] = 0;
      gap_max[p] = 10;
    end
    bring_up(90.0, 50.0);
    clear_status(32'(1) << StatusPortUnlocked);
    trim_worst_anchor_ns = 0.0;

    set_rate_bounds(tag, sign, word);
    if (settle_ns > 0.0) begin
      wait_ns(1000.0);
      follow_servo_word(word);
      wait_ns(settle_ns);
    end

    slew_at_ceiling(tag, sign, 5000.0);
    check_edge_end(tag);
  endtask

  function automatic bit servo_test_known(string name);
    return name inside {"servo_lock", "servo_lock_phase", "servo_step", "servo_host",
                        "servo_holdover", "servo_return", "servo_glitch", "servo_period",
                        "ref_output", "servo_core_reset", "servo_minimal", "servo_fast",
                        "trim_edge_up", "trim_edge_down", "freq_edge_up", "freq_edge_down",
                        "freq_step_slew", "servo_moves"};
  endfunction

  initial begin
    wait (test_started);
    case (test_name)
      "servo_lock": test_servo_lock();
      "servo_lock_phase": test_servo_lock_phase();
      "servo_step": test_servo_step();
      "servo_host": test_servo_host();
      "servo_holdover": test_servo_holdover();
      "servo_return": test_servo_return();
      "servo_glitch": test_servo_glitch();
      "servo_period": test_servo_period();
      "ref_output": test_ref_output();
      "servo_core_reset": test_servo_core_reset();
      "servo_minimal": test_servo_minimal();
      "servo_fast": test_servo_fast();
      "trim_edge_up": test_trim_edge("trim_edge_up", 1);
      "trim_edge_down": test_trim_edge("trim_edge_down", -1);
      "freq_edge_up": test_freq_edge("freq_edge_up", 1, FreqEdgeSettleNs);
      "freq_edge_down": test_freq_edge("freq_edge_down", -1, FreqEdgeSettleNs);
      "freq_step_slew": test_freq_edge("freq_step_slew", -1, 0.0);
      "servo_moves": test_servo_moves();
      default: ;
    endcase
    if (servo_test_known(test_name)) test_finished = 1;
  end
