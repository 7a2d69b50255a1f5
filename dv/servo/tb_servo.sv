`timescale 1ns / 1fs
// Servo unit testbench: random offset sequences checked update by update
module tb_servo;
  import elt_pkg::*;
  import elt_servo_model_pkg::*;

  localparam elt_cfg_t Cfg = DefaultCfg;
  localparam real CorePeriod = 1000.0 / 360.0;
  localparam longint Base = longint'(CoreAddendNominal);
  localparam int StepLeadCycles = 720;
  localparam int UpdateCycles = 100;
  localparam int StepCycles = 10;
  localparam int WordCycles = 16;
  localparam int SampleGapMin = 120;
  localparam longint unsigned CycleBudget = 20_000_000;

  // A reference offset is taken to the nearest edge, so it stays below 0.5 s
  localparam longint ReachMax = 64'sd127_999_999_999;

  // Defaults of the specification for a 100 us reference
  localparam int DefaultKp = 'h30_0000;
  localparam int DefaultKi = 'h80_0000;
  localparam int DefaultStepTh = 1000;
  localparam int DefaultClamp = 6_553_600;
  localparam int DefaultLockTh = 2048;
  localparam int DefaultLockCount = 8;

  // DUT signals
  logic                                    clk;
  logic                                    rst_n;
  elt_servo_cfg_t                          cfg;
  logic              [HostOffsetWidth-1:0] host_offset;
  logic                                    host_offset_load;
  elt_ref_sample_t                         ref_sample;
  logic                                    ref_lost;
  logic              [      FreqWidth-1:0] host_freq;
  logic                                    host_freq_load;
  logic              [      FreqWidth-1:0] freq_adj;
  logic                                    freq_load;
  logic                                    rate_busy;
  elt_step_t                               step_value;
  logic                                    step_load;
  logic                                    step_pending;
  logic                                    step_refused;
  logic                                    step_done;
  elt_servo_status_t                       status;
  logic                                    state_change;

  elt_servo #(
      .Cfg(Cfg)
  ) u_servo (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .host_offset     (host_offset),
      .host_offset_load(host_offset_load),
      .ref_sample      (ref_sample),
      .ref_lost        (ref_lost),
      .host_freq       (host_freq),
      .host_freq_load  (host_freq_load),
      .freq_adj        (freq_adj),
      .freq_load       (freq_load),
      .rate_busy       (rate_busy),
      .step_value      (step_value),
      .step_load       (step_load),
      .step_pending    (step_pending),
      .step_refused    (step_refused),
      .step_done       (step_done),
      .status          (status),
      .state_change    (state_change)
  );

  initial begin
    clk = 1'b0;
    forever begin
      #(CorePeriod / 2.0);
      clk = ~clk;
    end
  end

  // Results
  int              passed;
  int              failed;
  longint unsigned cycle;
  real             worst_error;
  int              words_checked;
  int              steps_checked;
  int              ignored_checked;
  int              clamped_updates;
  int              lock_samples;
  int              pairs_sent;
  int              holdovers;
  real             worst_held_ns;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("%t ERROR %s", $realtime, what);
    end
  endtask

  elt_servo_model model;

  // ---------------------------------------------------------------------------
  // PHC side: rate unit busy time, step scheduler with refusals
  // ---------------------------------------------------------------------------

  bit refuse_next;
  int refusals;

  initial begin
    rate_busy = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && freq_load) begin
        rate_busy <= 1'b1;
        repeat ($urandom_range(99, 20)) @(posedge clk);
        rate_busy <= 1'b0;
      end
    end
  end

  initial begin
    step_pending = 1'b0;
    step_refused = 1'b0;
    step_done = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && step_load && !step_pending) begin
        if (refuse_next) begin
          refuse_next = 0;
          refusals++;
          step_refused <= 1'b1;
          @(posedge clk);
          step_refused <= 1'b0;
        end else begin
          @(posedge clk);
          step_pending <= 1'b1;
          repeat (StepLeadCycles) @(posedge clk);
          step_pending <= 1'b0;
          step_done <= 1'b1;
          @(posedge clk);
          step_done <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  int        word_loads         [$];
  elt_step_t step_loads         [$];
  longint    word_cycles        [$];
  longint    step_cycles        [$];
  longint    sample_cycle;
  int        worst_word_latency;
  int        worst_step_latency;
  int        state_pulses;

  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleBudget) $fatal(1, "tb_servo: still running after %0d cycles", CycleBudget);
    if (rst_n) begin
      if (freq_load) begin
        word_loads.push_back(int'(freq_adj));
        word_cycles.push_back(cycle);
      end
      if (step_load) begin
        step_loads.push_back(step_value);
        step_cycles.push_back(cycle);
      end
      if (state_change) state_pulses++;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  function automatic elt_servo_cfg_t make_cfg(bit enable, bit host, int kp, int ki, int step_th,
                                              int clamp, int lock_th, int lock_count);
    elt_servo_cfg_t value;
    value.enable = enable;
    value.host_source = host;
    value.kp = GainWidth'(kp);
    value.ki = GainWidth'(ki);
    value.step_threshold = NsWidth'(step_th);
    value.clamp = ClampWidth'(clamp);
    value.lock_threshold = ServoLockThresholdWidth'(lock_th);
    value.lock_count = ServoLockCountWidth'(lock_count);
    return value;
  endfunction

  function automatic elt_servo_cfg_t default_cfg(bit enable, bit host);
    return make_cfg(
        enable,
        host,
        DefaultKp,
        DefaultKi,
        DefaultStepTh,
        DefaultClamp,
        DefaultLockTh,
        DefaultLockCount
    );
  endfunction

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic clear_seen();
    word_loads.delete();
    step_loads.delete();
    word_cycles.delete();
    step_cycles.delete();
  endtask

  // Word in force against the model after any change
  task automatic check_word(string what, int word);
    real error;
    error = model.addend_error(Base, word);
    words_checked++;
    if (error > worst_error) worst_error = error;
    check(error <= 1.0, $sformatf(
          "%s: word %0d is %.3f addend LSB from the model (%.3f)", what, word, error, model.freq));
    check(status.freq == FreqWidth'(word), $sformatf(
          "%s: SERVO_FREQ %0d, last word loaded %0d", what, int'(status.freq), word));
  endtask

  task automatic check_state(string what);
    check(status.state == model.state, $sformatf(
          "%s: state %s, model %s", what, status.state.name(), model.state.name()));
  endtask

  // One settings change, with the word it must load when it leaves a state
  task automatic apply_cfg(elt_servo_cfg_t value);
    elt_servo_state_e previous;
    int loads;
    previous = model.state;
    clear_seen();
    @(negedge clk);
    cfg = value;
    model.configure(value);
    cycles(WordCycles);
    loads = word_loads.size();
    if (previous != ServoFreeRun && model.state == ServoFreeRun) begin
      check(loads == 1, $sformatf("disable loaded %0d words, expected the host word", loads));
      if (loads > 0)
        check(word_loads[$] == model.host_word, $sformatf(
              "disable loaded %0d, host word %0d", word_loads[$], model.host_word));
    end else begin
      check(loads == 0, $sformatf("settings change from %s loaded %0d words", previous.name(), loads
            ));
    end
    check(step_loads.size() == 0, "settings change requested a step");
    check_state("settings");
  endtask

  task automatic write_host_freq(int word);
    int loads;
    clear_seen();
    @(negedge clk);
    host_freq = word;
    host_freq_load = 1'b1;
    model.host_freq(word);
    @(negedge clk);
    host_freq_load = 1'b0;
    cycles(WordCycles);
    loads = word_loads.size();
    if (model.state == ServoFreeRun) begin
      check(loads == 1 && word_loads[$] == word, $sformatf(
            "FREQ_ADJ %0d in free-run: %0d loads", word, loads));
    end else begin
      check(loads == 0, $sformatf("FREQ_ADJ %0d applied in %s", word, model.state.name()));
    end
  endtask

  task automatic set_lost(bit lost);
    elt_servo_state_e previous;
    clear_seen();
    previous = model.state;
    @(negedge clk);
    ref_lost = lost;
    model.reference_lost(lost);
    cycles(WordCycles);
    if (model.state == ServoHoldover && previous != ServoHoldover) begin
      holdovers++;
      check(word_loads.size() == 1, $sformatf(
            "holdover entry loaded %0d words, expected the average", word_loads.size()));
      if (word_loads.size() > 0) check_word("holdover entry", word_loads[$]);
    end else begin
      check(word_loads.size() == 0, $sformatf(
            "reference %s in %s loaded a word", lost ? "lost" : "back", previous.name()));
    end
    check_state(lost ? "reference lost" : "reference back");
  endtask

  // One sample and its outcome: an update, a step, or nothing
  task automatic send(longint offset, bit from_host, output servo_result_e result);
    bit busy;
    elt_step_t expected_step;
    longint saturated;
    logic [31:0] held_offset;
    clear_seen();
    @(negedge clk);
    busy = step_pending;
    held_offset = status.last_offset;
    sample_cycle = cycle + 1;
    if (from_host) begin
      host_offset = HostOffsetWidth'(offset);
      host_offset_load = 1'b1;
      offset = longint'(signed'(HostOffsetWidth'(offset)));
    end else begin
      ref_sample.valid  = 1'b1;
      ref_sample.offset = OffsetWidth'(offset);
    end
    result = model.sample(offset, from_host, busy);
    @(negedge clk);
    host_offset_load = 1'b0;
    ref_sample.valid = 1'b0;
    cycles(UpdateCycles + 4);
    saturated = offset > OffsetMax ? OffsetMax : (offset < OffsetMin ? OffsetMin : offset);
    case (result)
      ServoUpdated: begin
        check(word_loads.size() == 1, $sformatf(
              "sample %0d: %0d words loaded, expected one", offset, word_loads.size()));
        check(step_loads.size() == 0, $sformatf("sample %0d: step requested on an update", offset));
        if (word_loads.size() > 0) begin
          check_word($sformatf("sample %0d", offset), word_loads[$]);
          latency_check("word", int'(word_cycles[0] - sample_cycle), UpdateCycles);
        end
        if (model.freq * InternalPerLsb >= model.clamp ||
            model.freq * InternalPerLsb <= -model.clamp)
          clamped_updates++;
      end
      ServoStepped: begin
        expected_step.sec = SecWidth'(model.step_sec);
        expected_step.ns  = NsWidth'(model.step_ns);
        check(step_loads.size() == 1 && word_loads.size() == 0, $sformatf(
              "sample %0d: %0d steps and %0d words, expected one step",
              offset,
              step_loads.size(),
              word_loads.size()
              ));
        if (step_loads.size() > 0)
          latency_check("step", int'(step_cycles[0] - sample_cycle), StepCycles);
        if (step_loads.size() > 0)
          check(step_loads[0] == expected_step, $sformatf(
                "sample %0d: step %0d s %0d ns, expected %0d s %0d ns",
                offset,
                longint'(signed'(step_loads[0].sec)),
                step_loads[0].ns,
                model.step_sec,
                model.step_ns
                ));
        steps_checked++;
      end
      default: begin
        check(word_loads.size() == 0 && step_loads.size() == 0, $sformatf(
              "ignored sample %0d (%s, host %0b, step pending %0b) gave %0d words and %0d steps",
              offset,
              model.state.name(),
              from_host,
              busy,
              word_loads.size(),
              step_loads.size()
              ));
        ignored_checked++;
      end
    endcase
    if (result != ServoIgnored)
      check(status.last_offset == 32'(saturated), $sformatf(
            "SERVO_LAST_OFFSET %0d after sample %0d", int'(status.last_offset), offset));
    else
      check(status.last_offset == held_offset, $sformatf(
            "SERVO_LAST_OFFSET %0d after ignored sample %0d, was %0d",
            int'(status.last_offset),
            offset,
            int'(held_offset)
            ));
    check_state($sformatf("after sample %0d", offset));
  endtask

  // Latency from the cycle that takes the sample to the cycle of the load
  task automatic latency_check(string what, int latency, int limit);
    if (what == "word" && latency > worst_word_latency) worst_word_latency = latency;
    if (what == "step" && latency > worst_step_latency) worst_step_latency = latency;
    check(latency <= limit + 1, $sformatf(
          "%s request %0d cycles after the sample, limit %0d", what, latency, limit));
  endtask

  // A second sample while the first is being processed is ignored
  task automatic send_pair(longint first, longint second, bit from_host);
    servo_result_e result;
    int spacing;
    spacing = $urandom_range(6, 2);
    clear_seen();
    @(negedge clk);
    drive_sample(first, from_host);
    result = model.sample(first, from_host, step_pending);
    @(negedge clk);
    release_sample();
    repeat (spacing - 1) @(negedge clk);
    drive_sample(second, from_host);
    @(negedge clk);
    release_sample();
    cycles(UpdateCycles + 4);
    check(word_loads.size() + step_loads.size() == (result == ServoIgnored ? 0 : 1), $sformatf(
          "samples %0d and %0d, %0d cycles apart: %0d words and %0d steps",
          first,
          second,
          spacing,
          word_loads.size(),
          step_loads.size()
          ));
    if (result == ServoUpdated && word_loads.size() > 0)
      check_word("first of a pair", word_loads[$]);
    pairs_sent++;
    wait_step_idle();
  endtask

  task automatic drive_sample(longint offset, bit from_host);
    if (from_host) begin
      host_offset = HostOffsetWidth'(offset);
      host_offset_load = 1'b1;
    end else begin
      ref_sample.valid  = 1'b1;
      ref_sample.offset = OffsetWidth'(offset);
    end
  endtask

  task automatic release_sample();
    host_offset_load = 1'b0;
    ref_sample.valid = 1'b0;
  endtask

  task automatic gap();
    cycles($urandom_range(SampleGapMin * 2, SampleGapMin) - UpdateCycles);
  endtask

  task automatic wait_step_idle();
    while (step_pending) @(posedge clk);
    cycles(4);
  endtask

  // ---------------------------------------------------------------------------
  // Offset generators
  // ---------------------------------------------------------------------------

  function automatic longint random_offset();
    int pick;
    pick = $urandom_range(99);
    if (pick < 45) return longint'($urandom_range(8192)) - 4096;
    if (pick < 70) return longint'($urandom_range(1_000_000)) - 500_000;
    if (pick < 85) return longint'($urandom_range(40_000_000)) - 20_000_000;
    if (pick < 95) return (longint'($urandom) << 5) - (64'sd1 << 36);
    return (pick & 1) ? ReachMax : -ReachMax;
  endfunction

  function automatic real normal();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom) / 4294967296.0;
    return sum - 6.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  bit check_last_offset;

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    state_pulses = 0;
    cycles(2);
    check(status.state == ServoFreeRun && status.freq == 0, $sformatf(
          "after reset: state %s, freq %0d", status.state.name(), int'(status.freq)));
    if (check_last_offset)
      check(status.last_offset == 0, $sformatf(
            "SERVO_LAST_OFFSET %0d after reset, reset value 0", int'(status.last_offset)));
    check(!freq_load && !step_load, "load after reset");
  endtask

  // Random settings and samples, with source, enable and FREQ_ADJ changes
  task automatic test_random(int rounds);
    servo_result_e result;
    for (int round = 0; round < rounds; round++) begin
      elt_servo_cfg_t value;
      bit host;
      host = ($urandom_range(3) == 0);
      value = make_cfg(
          1'b1,
          host,
          $urandom_range(
              24'hFF_FFFF
          ),
          $urandom_range(
              24'hFF_FFFF
          ),
          ($urandom_range(
              3
          ) == 0) ? 0 : $urandom_range(
              100_000, 1
          ),
          $urandom_range(
              26'h3FF_FFFF, 1
          ),
          $urandom_range(
              16'hFFFF
          ),
          $urandom_range(
              20)
      );
      if ($urandom_range(1)) write_host_freq(int'($urandom_range(32'h7F_FFFF)) - 32'h40_0000);
      if ($urandom_range(1)) begin
        apply_cfg(make_cfg(0, host, 0, 0, 0, 0, 0, 0));
      end
      apply_cfg(value);
      for (int i = 0; i < 40; i++) begin
        bit from_host;
        from_host = ($urandom_range(9) == 0) ? !host : host;
        send(random_offset(), from_host, result);
        if (result == ServoStepped && $urandom_range(3) == 0) begin
          cycles(40);
          send(random_offset(), host, result);
        end
        wait_step_idle();
        if ($urandom_range(29) == 0) write_host_freq(int'($urandom) >>> 8);
        if ($urandom_range(14) == 0 && model.state == ServoLocked) begin
          set_lost(1);
          send(random_offset(), from_host, result);
          gap();
          set_lost(0);
        end
        gap();
        if ($urandom_range(9) == 0) begin
          send_pair(longint'($urandom_range(8000)) - 4000, random_offset(), host);
          gap();
        end
      end
    end
  endtask

  // Clamp and anti-windup: long runs of one sign into a small clamp
  task automatic test_clamp(int rounds);
    servo_result_e result;
    for (int round = 0; round < rounds; round++) begin
      int clamp;
      longint level;
      clamp = $urandom_range(200_000, 1_000);
      apply_cfg(make_cfg(0, 0, 0, 0, 0, 0, 0, 0));
      apply_cfg(make_cfg(
                1,
                0,
                $urandom_range(
                    24'h30_0000, 24'h1000
                ),
                $urandom_range(
                    24'hFF_FFFF, 24'h1_0000
                ),
                0,
                clamp,
                512,
                4
                ));
      level = longint'($urandom_range(400_000, 20_000));
      for (int phase = 0; phase < 4; phase++) begin
        for (int i = 0; i < 25; i++) begin
          longint noise;
          noise = longint'($urandom_range(4000)) - 2000;
          send((phase[0] ? -level : level) + noise, 0, result);
          gap();
        end
        for (int i = 0; i < 10; i++) begin
          send(longint'($urandom_range(600)) - 300, 0, result);
          gap();
        end
      end
    end
  endtask

  // Steps: threshold edges, refusals and samples during a pending step
  task automatic test_step(int rounds);
    servo_result_e result;
    for (int round = 0; round < rounds; round++) begin
      int threshold;
      threshold = $urandom_range(20_000, 1);
      apply_cfg(make_cfg(0, 0, 0, 0, 0, 0, 0, 0));
      apply_cfg(make_cfg(1, round[0], DefaultKp, DefaultKi, threshold, DefaultClamp, 4096, 2));
      for (int i = 0; i < 12; i++) begin
        longint boundary;
        boundary = longint'(threshold) * 256 + longint'($urandom_range(2)) - 1;
        if ($urandom_range(1)) boundary = -boundary;
        refuse_next = ($urandom_range(3) == 0);
        send(boundary, round[0], result);
        if (result == ServoStepped && step_pending) begin
          cycles($urandom_range(500, 20));
          send(random_offset(), round[0], result);
        end
        wait_step_idle();
        send(longint'($urandom_range(1000)) - 500, round[0], result);
        gap();
        send(longint'($urandom_range(2000)) - 1000, round[0], result);
        gap();
      end
      refuse_next = 0;
    end
  endtask

  // Closed loop on a PHC 50 ppm fast, 100 us samples with 1 ns jitter and
  // the capture quantization, specification defaults
  task automatic closed_loop(int samples, real phase_ns, real error_ppm, bit host, bit measure);
    servo_result_e result;
    real period_ns;
    real measured;
    real true_offset;
    period_ns   = 100_000.0;
    true_offset = phase_ns;
    for (int k = 0; k < samples; k++) begin
      longint offset;
      measured = true_offset + normal() + (real'($urandom_range(1000)) / 1000.0 - 0.5) * 2.78;
      offset   = longint'($floor(measured * 256.0));
      send(offset, host, result);
      if (result == ServoStepped) begin
        true_offset += real'(model.step_sec) * 1.0e9 + real'(model.step_ns);
        wait_step_idle();
      end
      if (measure && lock_samples < 0 && status.state == ServoLocked) lock_samples = k + 1;
      if (measure && lock_samples >= 0 && k >= lock_samples) begin
        real magnitude;
        magnitude = true_offset < 0.0 ? -true_offset : true_offset;
        if (magnitude > worst_held_ns) worst_held_ns = magnitude;
      end
      true_offset += period_ns * (error_ppm + real'(int'(status.freq)) / 65536.0) * 1.0e-6;
      gap();
    end
  endtask

  task automatic test_loop();
    apply_cfg(default_cfg(1, 0));
    lock_samples  = -1;
    worst_held_ns = 0.0;
    closed_loop(100, 37_000.0, 50.0, 0, 1);
    check(lock_samples > 0 && lock_samples <= 32, $sformatf(
          "locked after %0d samples, target 32", lock_samples));
    check(worst_held_ns < 4.0, $sformatf("held offset reached %.3f ns", worst_held_ns));
    $display("tb_servo: closed loop locked after %0d samples, worst held offset %.3f ns",
             lock_samples, worst_held_ns);
  endtask

  // Holdover: lock, lose the reference, samples ignored, return; host source
  task automatic test_holdover(int rounds);
    servo_result_e result;
    for (int round = 0; round < rounds; round++) begin
      apply_cfg(make_cfg(0, 0, 0, 0, 0, 0, 0, 0));
      write_host_freq(int'($urandom_range(2_000_000)) - 1_000_000);
      apply_cfg(default_cfg(1, 0));
      set_lost(0);
      closed_loop(40 + $urandom_range(20), real'($urandom_range(100)) - 50.0, real'($urandom_range(
                  100)) - 50.0, 0, 0);
      set_lost(1);
      for (int i = 0; i < 3; i++) begin
        send(longint'($urandom_range(4000)) - 2000, 0, result);
        gap();
      end
      write_host_freq(12345);
      case ($urandom_range(
          2
      ))
        0: set_lost(0);
        1: begin
          apply_cfg(default_cfg(1, 1));
          set_lost(0);
        end
        default: apply_cfg(make_cfg(0, 0, 0, 0, 0, 0, 0, 0));
      endcase
      for (int i = 0; i < 5; i++) begin
        send(longint'($urandom_range(4000)) - 2000, model.host_source, result);
        gap();
      end
    end
  endtask

  // Ignored samples leave SERVO_LAST_OFFSET alone: in free-run, while a
  // sample is being processed, while a step is pending and in holdover
  task automatic test_ignored();
    servo_result_e result;
    int ignored_before;
    logic [31:0] held_offset;
    ignored_before = ignored_checked;
    apply_cfg(make_cfg(0, 0, 0, 0, 0, 0, 0, 0));
    send(12_345, 0, result);
    check(result == ServoIgnored && status.last_offset == 0, "free-run sample changed the offset");
    send(-23_456, 1, result);

    apply_cfg(default_cfg(1, 0));
    send(2_000, 0, result);
    check(status.last_offset == 2_000, "first sample in acquire");
    gap();

    // The second of a pair arrives while the first is processed
    @(negedge clk);
    drive_sample(3_000, 0);
    void'(model.sample(3_000, 0, step_pending));
    @(negedge clk);
    release_sample();
    cycles(3);
    drive_sample(-7_000, 0);
    @(negedge clk);
    release_sample();
    cycles(UpdateCycles + 4);
    check(status.last_offset == 3_000, $sformatf(
          "SERVO_LAST_OFFSET %0d after a sample during an update, expected 3000",
          int'(status.last_offset)));
    gap();

    // A step and a sample while it is pending
    send(1_000_000, 0, result);
    check(result == ServoStepped && step_pending, "large offset stepped");
    held_offset = status.last_offset;
    send(4_444, 0, result);
    check(result == ServoIgnored && status.last_offset == held_offset,
          "sample during a pending step changed the offset");
    wait_step_idle();

    // Holdover
    set_lost(0);
    closed_loop(40, 0.0, 20.0, 0, 0);
    check(model.state == ServoLocked, "locked before holdover");
    held_offset = status.last_offset;
    set_lost(1);
    send(5_555, 0, result);
    check(result == ServoIgnored && status.last_offset == held_offset,
          "sample in holdover changed the offset");
    check(ignored_checked - ignored_before >= 4, $sformatf(
          "%0d ignored samples checked", ignored_checked - ignored_before));
  endtask

  // Reset in mid-operation, from a random state and with a sample in flight
  task automatic test_reset();
    servo_result_e result;
    apply_cfg(default_cfg(1, 0));
    for (int i = 0; i < 5; i++) begin
      send(longint'($urandom_range(4000)) - 2000, 0, result);
      gap();
    end
    @(negedge clk);
    ref_sample.valid  = 1'b1;
    ref_sample.offset = OffsetWidth'(5000);
    @(negedge clk);
    ref_sample.valid = 1'b0;
    cycles(10);
    cfg = '0;
    reset_dut();
    apply_cfg(default_cfg(1, 0));
    send(-3000, 0, result);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    check_last_offset = (test == "reset");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new();
    passed = 0;
    failed = 0;
    worst_error = 0.0;
    lock_samples = -1;
    cfg = '0;
    host_offset = '0;
    host_offset_load = 1'b0;
    ref_sample = '0;
    ref_lost = 1'b0;
    host_freq = '0;
    host_freq_load = 1'b0;
    refuse_next = 0;

    // A short release before the first edge gives the random start state a
    // falling reset edge, as the level-sensitive reset would in silicon
    rst_n = 1'b0;
    #0.5;
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    cycles(3);
    reset_dut();
    $display("tb_servo: test %s", test);

    case (test)
      "random": test_random(60);
      "clamp": test_clamp(6);
      "step": test_step(8);
      "loop": test_loop();
      "holdover": test_holdover(6);
      "reset": test_reset();
      "ignored": test_ignored();
      default: check(0, $sformatf("unknown test %s", test));
    endcase

    check(words_checked + steps_checked > 0, "no update was checked");
    $display(
        "tb_servo: %0d words, %0d steps, %0d ignored samples, %0d clamped updates, %0d refusals",
        words_checked, steps_checked, ignored_checked, clamped_updates, refusals);
    $display("tb_servo: %0d state changes seen, %0d in the model", state_pulses,
             model.state_changes);
    check(state_pulses == model.state_changes, $sformatf(
          "%0d state_change pulses, the model changed state %0d times",
          state_pulses,
          model.state_changes
          ));
    $display("FIGURE servo.%s.worst_addend_error_lsb %.3f", test, worst_error);
    $display("FIGURE servo.%s.worst_word_latency_cycles %0d", test, worst_word_latency);
    $display("FIGURE servo.%s.worst_step_latency_cycles %0d", test, worst_step_latency);
    if (pairs_sent > 0) $display("FIGURE servo.%s.sample_pairs %0d", test, pairs_sent);
    if (holdovers > 0) $display("FIGURE servo.%s.holdovers %0d", test, holdovers);
    if (lock_samples > 0) $display("FIGURE servo.%s.lock_samples %0d", test, lock_samples);
    if (worst_held_ns > 0.0)
      $display("FIGURE servo.%s.worst_held_offset_ns %.3f", test, worst_held_ns);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_servo: test %s failed", test);
    $finish;
  end

endmodule
