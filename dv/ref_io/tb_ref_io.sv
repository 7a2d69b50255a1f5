// Reference unit and servo in a closed loop with the PHC
module tb_ref_io;
  import elt_pkg::*;
  timeunit 1ns; timeprecision 1fs;

  localparam real CoreHalfNs = 1.388_888_889;
  localparam real PeriodNs = 100_000.0;
  localparam real JitterNs = 1.0;
  localparam real LockedLimitNs = 4.0;
  localparam real HoldoverLimitNs = 20.0;
  localparam int LockSamples = 32;
  localparam int DiscardLimit = 4;
  localparam real OutStartNs = 250.0;
  localparam real OutPeriodNs = 500_000.0;
  localparam real OutWidthNs = 1_000.0;

  // Register values of the specification's 100 us example
  localparam logic [GainWidth-1:0] Kp = 24'h300000;
  localparam logic [GainWidth-1:0] Ki = 24'h800000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CoreHalfNs) clk = ~clk;
  end

  // PHC
  elt_time_t                       phc_time;
  elt_time_t                       phc_time_next;
  logic          [ EpochWidth-1:0] epoch;
  logic          [   SecWidth-1:0] prev_sec_offset;
  logic          [AddendWidth-1:0] addend_current;
  logic          [  FreqWidth-1:0] freq_adj;
  logic                            freq_load;
  elt_step_t                       servo_step;
  logic                            servo_step_load;
  logic          [   SecWidth-1:0] set_sec;
  logic          [    NsWidth-1:0] set_ns;
  logic                            set_load;
  logic                            step_pending;
  logic                            step_refused;
  logic                            servo_step_refused;
  logic                            step_done;
  logic                            slew_active;
  logic                            rate_busy;
  logic signed   [  RateWidth-1:0] rate_offset;
  logic                            rate_change;
  elt_step_cmd_t                   step_cmd;
  logic                            step_cmd_valid;

  elt_phc u_phc (
    .clk               (clk),
    .rst_n             (rst_n),
    .addend_base       (CoreAddendNominal),
    .freq_adj          (freq_adj),
    .freq_load         (freq_load),
    .step_value        ('0),
    .step_load         (1'b0),
    .set_sec           (set_sec),
    .set_ns            (set_ns),
    .set_load          (set_load),
    .servo_step        (servo_step),
    .servo_step_load   (servo_step_load),
    .slew_offset       ('0),
    .slew_rate         (10'd100),
    .slew_load         (1'b0),
    .time_now          (phc_time),
    .time_next         (phc_time_next),
    .epoch             (epoch),
    .prev_sec_offset   (prev_sec_offset),
    .addend_current    (addend_current),
    .step_pending      (step_pending),
    .step_refused      (step_refused),
    .servo_step_refused(servo_step_refused),
    .step_done         (step_done),
    .slew_active       (slew_active),
    .rate_busy         (rate_busy),
    .rate_offset       (rate_offset),
    .rate_change       (rate_change),
    .step_cmd          (step_cmd),
    .step_cmd_valid    (step_cmd_valid),
    .step_echo         ('0),
    .port_included     ('0)
  );

  // Reference unit and servo
  logic              ref_in;
  logic              pps_out;
  elt_ref_cfg_t      ref_cfg;
  elt_servo_cfg_t    servo_cfg;
  elt_ref_sample_t   sample;
  elt_ref_status_t   ref_status;
  elt_servo_status_t servo_status;
  logic              state_change;

  elt_ref_io u_ref_io (
    .clk          (clk),
    .rst_n        (rst_n),
    .ref_in       (ref_in),
    .pps_out      (pps_out),
    .cfg          (ref_cfg),
    .phc_time     (phc_time),
    .phc_time_next(phc_time_next),
    .phc_epoch    (epoch),
    .servo_state  (servo_status.state),
    .sample       (sample),
    .status       (ref_status)
  );

  elt_servo u_servo (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (servo_cfg),
    .host_offset     ('0),
    .host_offset_load(1'b0),
    .ref_sample      (sample),
    .ref_lost        (ref_status.lost),
    .host_freq       ('0),
    .host_freq_load  (1'b0),
    .freq_adj        (freq_adj),
    .freq_load       (freq_load),
    .rate_busy       (rate_busy),
    .step_value      (servo_step),
    .step_load       (servo_step_load),
    .step_pending    (step_pending),
    .step_refused    (servo_step_refused),
    .step_done       (step_done),
    .status          (servo_status),
    .state_change    (state_change)
  );

  // Results
  int passes;
  int fails;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      $error("%s", what);
    end
  endtask

  // PHC nanoseconds at a real time, from the last clock edge and the addend in force
  realtime last_edge;

  always @(posedge clk) begin
    last_edge = $realtime;
  end

  // The PHC value held in a cycle is the time of the edge that ends it
  function automatic real phc_ns_at(realtime at);
    real ns;
    ns = real'(phc_time.ns) + real'(phc_time.frac) / 4294967296.0;
    return ns + ((at - last_edge) / (2.0 * CoreHalfNs) - 1.0) *
        (real'(addend_current) / 4294967296.0);
  endfunction

  // Offset of a value in ns against a grid, wrapped to the nearest point
  function automatic real wrap(real value, real grid);
    return value - grid * $floor(value / grid + 0.5);
  endfunction

  function automatic real normal();
    real sum;
    sum = 0.0;
    for (int i = 0; i < 12; i++) begin
      sum += real'($urandom) / 4294967296.0;
    end
    return sum - 6.0;
  endfunction

  // Event counters
  int samples;
  int glitches;
  int missing;
  int steps;

  always @(posedge clk) begin
    if (rst_n) begin
      samples += sample.valid;
      glitches += ref_status.glitch;
      missing += ref_status.missing;
      steps += servo_step_load;
    end
  end

  // Periodic output: every rise at the first edge whose PHC time is at or past a rise
  // time, judged on the value the PHC held in the cycle that edge ended
  int                    rises;
  int                    rise_errors;
  logic                  pps_last;
  logic [   NsWidth-1:0] ns_last;
  logic [   NsWidth-1:0] ns_before;
  logic [EpochWidth-1:0] epoch_last;

  always @(posedge clk) begin
    if (rst_n && pps_out && !pps_last && epoch == epoch_last) begin
      real due;
      due = OutStartNs + OutPeriodNs * $floor((real'(ns_last) - OutStartNs) / OutPeriodNs);
      rises++;
      if (!(real'(ns_last) >= due && (real'(ns_before) < due || ns_before > ns_last))) begin
        rise_errors++;
      end
    end
    pps_last   <= pps_out;
    ns_last    <= phc_time.ns;
    ns_before  <= ns_last;
    epoch_last <= epoch;
  end

  // Reference source: edges every period of reference time, with jitter
  real ppm;
  real period_real;
  real phase;
  real scale;
  real grid;
  int  edge_count;

  task automatic pulse_width(input real offset_ns, input real width_ns, output real true_offset);
    real jitter;
    realtime at;
    jitter = JitterNs * normal();
    phase += grid * scale;
    at = phase + offset_ns + jitter;
    if (at > $realtime) begin
      #(at - $realtime);
    end
    ref_in = 1'b1;
    true_offset = wrap(phc_ns_at($realtime) - jitter, grid);
    edge_count++;
    #(width_ns);
    ref_in = 1'b0;
  endtask

  task automatic pulse(input real offset_ns, output real true_offset);
    pulse_width(offset_ns, OutWidthNs, true_offset);
  endtask

  // A lone short pulse at a reference time
  task automatic short_pulse(input real at, input real width_ns);
    #(at - $realtime);
    ref_in = 1'b1;
    #(width_ns);
    ref_in = 1'b0;
  endtask

  // Short pulses while locked. One at an expected edge is a glitch, and the
  // edge it fails to serve is also missing. One between edges is only a
  // glitch. Two discards stay under the limit, so the servo stays locked.
  task automatic test_short_pulse();
    real true_offset;
    real widths[3] = '{6.0, 40.0, 90.0};
    int  glitches_before;
    int  missing_before;
    int  samples_before;
    lock_and_hold("acquire", 10, 0.0);
    foreach (widths[w]) begin
      glitches_before = glitches;
      missing_before = missing;
      samples_before = samples;
      phase += grid * scale;
      short_pulse(phase, widths[w]);
      pulse(0.0, true_offset);
      #(1_000.0);
      check(glitches - glitches_before == 1 && missing - missing_before == 1, $sformatf(
            "%.0f ns pulse at an edge: %0d glitches and %0d missing, expected one each",
            widths[w], glitches - glitches_before, missing - missing_before));
      check(samples - samples_before == 1, $sformatf(
            "%.0f ns pulse at an edge: %0d samples, expected only the next pulse's",
            widths[w], samples - samples_before));
      check(servo_status.state == ServoLocked, "short pulse at an edge: still locked");
      for (int k = 0; k < 3; k++) begin
        pulse(0.0, true_offset);
      end

      glitches_before = glitches;
      missing_before = missing;
      samples_before = samples;
      short_pulse(phase + grid * scale * 0.4, widths[w]);
      pulse(0.0, true_offset);
      #(1_000.0);
      check(glitches - glitches_before == 1 && missing == missing_before, $sformatf(
            "%.0f ns pulse between edges: %0d glitches and %0d missing, expected one glitch",
            widths[w], glitches - glitches_before, missing - missing_before));
      check(samples - samples_before == 1, "short pulse between edges: one sample");
      for (int k = 0; k < 3; k++) begin
        pulse(0.0, true_offset);
      end
    end
    check(servo_status.state == ServoLocked, "short pulses: still locked");
  endtask

  // A period that divides the second without being a power of ten, held
  // across a second boundary with no discard. The lock threshold is scaled
  // with the gains, because the offsets of a settling loop scale with the
  // period. Left at 8 ns, every offset of the 50 ppm pull-in at 64 us stays
  // under it, and the servo could lock at the ninth sample with the PHC still
  // 4.5 ns off.
  task automatic test_period();
    real  true_offset;
    real  worst;
    int   glitches_before;
    int   missing_before;
    logic first_sec;
    grid = 64_000.0;
    ref_cfg.period = NsWidth'(int'(grid));
    servo_cfg.kp = GainWidth'(longint'(0.3 * 1048576.0 * 1.0e6 / grid));
    servo_cfg.ki = GainWidth'(longint'(0.05 * 16777216.0 * 1.0e6 / grid));
    servo_cfg.lock_threshold = ServoLockThresholdWidth'(int'(8.0 * 256.0 * grid / PeriodNs));
    lock_and_hold("acquire at 64 us", 10, 0.0);
    glitches_before = glitches;
    missing_before = missing;
    first_sec = phc_time.sec[0];
    worst = 0.0;
    for (int k = 0; k < 80; k++) begin
      pulse(0.0, true_offset);
      if (true_offset > worst || -true_offset > worst) begin
        worst = (true_offset > 0.0) ? true_offset : -true_offset;
      end
    end
    check(phc_time.sec[0] != first_sec, "64 us period: crossed a second boundary");
    check(glitches == glitches_before && missing == missing_before, $sformatf(
          "64 us period: %0d glitches and %0d missing across the second",
          glitches - glitches_before, missing - missing_before));
    check(worst < LockedLimitNs, $sformatf("64 us period: offset %.3f ns", worst));
    check(servo_status.state == ServoLocked, "64 us period: still locked");
  endtask

  task automatic skip();
    phase += grid * scale;
    #(phase - $realtime);
  endtask

  // Runs pulses until the servo locks, then checks the offset for a while
  task automatic lock_and_hold(input string what, input int hold, input real offset_ns);
    int  first;
    int  locked_at;
    real true_offset;
    real worst;
    first = samples;
    locked_at = -1;
    for (int k = 0; k < LockSamples + 8 && locked_at < 0; k++) begin
      pulse(offset_ns, true_offset);
      #(100.0);
      if (servo_status.state == ServoLocked) begin
        locked_at = samples - first;
      end
    end
    check(locked_at > 0 && locked_at <= LockSamples, $sformatf(
          "%s: locked after %0d samples", what, locked_at));
    worst = 0.0;
    for (int k = 0; k < hold; k++) begin
      pulse(offset_ns, true_offset);
      if (true_offset > worst || -true_offset > worst) begin
        worst = (true_offset > 0.0) ? true_offset : -true_offset;
      end
    end
    check(worst < LockedLimitNs, $sformatf("%s: offset %.3f ns while locked", what, worst));
    check(servo_status.state == ServoLocked, $sformatf("%s: still locked", what));
    $display("%s: locked after %0d samples, worst offset %.3f ns", what, locked_at, worst);
  endtask

  initial begin
    real   true_offset;
    real   worst;
    int    glitches_before;
    int    missing_before;
    int    steps_before;
    string test;

    if (!$value$plusargs("test=%s", test)) begin
      test = "loop";
    end
    if (!$value$plusargs("ppm=%f", ppm)) begin
      ppm = 50.0;
    end
    scale = 1.0 + ppm * 1e-6;
    grid = PeriodNs;
    ref_in = 1'b0;
    set_load = 1'b0;
    set_sec = 48'd12;
    set_ns = 30'd996_000_000;
    ref_cfg = '{
      ref_enable: 1'b1,
      out_enable: 1'b1,
      period: NsWidth'(int'(PeriodNs)),
      window: 100,
      min_width: 100,
      discard_limit: DiscardLimit,
      out_start: NsWidth'(int'(OutStartNs)),
      out_period: NsWidth'(int'(OutPeriodNs)),
      out_width: NsWidth'(int'(OutWidthNs))
    };
    servo_cfg = '{
      enable: 1'b0,
      host_source: 1'b0,
      kp: Kp,
      ki: Ki,
      step_threshold: 50,
      clamp: 6_553_600,
      lock_threshold: 2048,
      lock_count: 8
    };
    rst_n = 1'b0;
    #(20.0);
    rst_n = 1'b1;

    // Start 4 ms before a second boundary, which the loop then crosses locked
    @(posedge clk);
    set_load <= 1'b1;
    @(posedge clk);
    set_load <= 1'b0;
    #(10_000.0);
    servo_cfg.enable = 1'b1;
    phase = $realtime + 37_123.4;

    if (test == "short_pulse") begin
      test_short_pulse();
    end else if (test == "period") begin
      test_period();
    end else begin
      loop_sequence();
    end

    $display("%0d samples, %0d glitches, %0d missing, %0d steps", samples, glitches, missing,
             steps);
    $display("%0d passed, %0d failed", passes, fails);
    if (fails != 0) begin
      $fatal(1, "reference and servo loop test failed");
    end
    $finish;
  end

  task automatic loop_sequence();
    real true_offset;
    real worst;
    int  glitches_before;
    int  missing_before;
    int  steps_before;

    // Acquisition from an arbitrary phase and a frequency error
    lock_and_hold("acquire", 60, 0.0);
    check(steps >= 1, "acquisition stepped");

    // Period change while locked
    glitches_before = glitches;
    missing_before = missing;
    grid = PeriodNs / 2.0;
    ref_cfg.period = NsWidth'(int'(grid));
    worst = 0.0;
    for (int k = 0; k < 40; k++) begin
      pulse(0.0, true_offset);
      if (k > 0 && (true_offset > worst || -true_offset > worst)) begin
        worst = (true_offset > 0.0) ? true_offset : -true_offset;
      end
    end
    check(servo_status.state == ServoLocked, "period change: still locked");
    check(glitches == glitches_before && missing == missing_before, "period change: no discards");
    check(worst < LockedLimitNs, $sformatf("period change: offset %.3f ns", worst));
    grid = PeriodNs;
    ref_cfg.period = NsWidth'(int'(grid));
    lock_and_hold("period back", 20, 0.0);

    // Reference lost for ten periods: holdover on the average, then back
    missing_before = missing;
    for (int k = 0; k < 10; k++) begin
      skip();
    end
    check(missing - missing_before >= DiscardLimit, "gap: missing pulses reported");
    check(servo_status.state == ServoHoldover, "gap: holdover");
    pulse(0.0, true_offset);
    check(true_offset < HoldoverLimitNs && -true_offset < HoldoverLimitNs, $sformatf(
          "gap: offset %.3f ns after holdover", true_offset));
    for (int k = 0; k < DiscardLimit + 1; k++) begin
      pulse(0.0, true_offset);
    end
    check(!ref_status.lost, "gap: reference returned");
    lock_and_hold("after gap", 20, 0.0);

    // Reference moved by 5 us: discarded, lost, back at the right spacing, stepped
    steps_before = steps;
    for (int k = 0; k < DiscardLimit + 2; k++) begin
      pulse(5_000.0, true_offset);
    end
    check(servo_status.state != ServoLocked, "moved: left lock");
    lock_and_hold("moved", 20, 5_000.0);
    check(steps > steps_before, "moved: stepped");

    // Periodic output
    check(rises > 10, $sformatf("output: %0d rises", rises));
    check(rise_errors == 0, $sformatf("output: %0d rises off their cycle", rise_errors));
  endtask

  initial begin
    #200ms;
    $fatal(1, "reference and servo loop test timed out");
  end

endmodule
