  // ---------------------------------------------------------------------------
  // Tick-to-trade latency histograms
  // ---------------------------------------------------------------------------

  localparam int unsigned RegHistCtrl = 'h600;
  localparam int unsigned RegHistCmd = 'h604;
  localparam int unsigned RegHistStatus = 'h608;
  localparam int unsigned RegHistIntEn = 'h60C;
  localparam int unsigned RegHistAddr = 'h610;
  localparam int unsigned RegHistData = 'h614;
  localparam int unsigned RegHistBase0 = 'h620;
  localparam int unsigned RegHistShift0 = 'h624;

  localparam bit [31:0] HistSwapRefused = 32'h001;
  localparam bit [31:0] HistSwapDone = 32'h002;
  localparam bit [31:0] HistClearDone = 32'h004;
  localparam bit [31:0] HistActive = 32'h100;
  localparam bit [31:0] HistClearing = 32'h200;
  localparam bit [31:0] HistReady = 32'h400;
  localparam bit [31:0] HistInit = 32'h800;

  // The histogram registers of the extended build, for the register model
  function automatic void hist_registers();
    regs.by_addr[RegBuild].reset_value = 32'hF04;
    regs.by_addr[RegBuild].mirror = 32'hF04;
    regs.add("HIST_CTRL", RegHistCtrl, 0, 32'h1);
    regs.add("HIST_CMD", RegHistCmd, 0, 0, 0, 1);
    regs.add("HIST_STATUS", RegHistStatus, 32'hA00, 0, '1, 1, SpecNone, -1, 32'h7);
    regs.add("HIST_INT_EN", RegHistIntEn, 0, 32'h7);
    regs.add("HIST_ADDR", RegHistAddr, 0, 32'h11FF, 32'h11FF, 1);
    regs.add("HIST_DATA", RegHistData, 0, 0, '1, 1);
    for (int p = 0; p < MaxPorts; p++) begin
      regs.add($sformatf("HIST_BASE%0d", p), RegHistBase0 + 8 * p, 0, 32'h0FFF_FFFF);
      regs.add($sformatf("HIST_SHIFT%0d", p), RegHistShift0 + 8 * p, 0, 32'h1F);
    end
  endfunction

  localparam int HistBins = 64;
  localparam int HistMiddleBins = 62;
  localparam int HistWords = 74;
  localparam int HistLatencyWidth = 28;
  localparam longint HistSaturation = (64'sd1 << HistLatencyWidth) - 1;
  localparam longint SixteenthsPerSec = 64'sd16_000_000_000;
  localparam longint HistWindow = 4 * SixteenthsPerSec;

  // A sample is chosen for a bank at most this long after its SOF edge
  localparam real HistBankDelayNs = 40.0;

  // Word indices of a port in a bank
  localparam int HistBinned = 64;
  localparam int HistMin = 65;
  localparam int HistMax = 66;
  localparam int HistSumLo = 67;
  localparam int HistSumHi = 68;
  localparam int HistCauseFirst = 69;
  localparam int HistLost = 73;

  // Causes of a sample that is not binned, in the order they are tested
  typedef enum int {
    CauseEpoch,
    CausePortUnlocked,
    CauseTriggerUnlocked,
    CauseLate
  } tb_hist_cause_e;
  localparam int HistCauses = 4;

  // Outcome of a sample: a bin, or one of the causes after the bins
  localparam int OutcomeCause = HistBins;
  localparam int Outcomes = HistBins + HistCauses;

  // The latest SOF stamp of a port's RX frames, as the order engine may use it
  typedef struct {
    bit           seen;
    elt_trigger_t trigger;
    longint       serial;
    bit           in_flight;
    bit           time_valid;
    tb_time_t     line_time;
    int           epoch;
    realtime      sof_t;
    bit           port_locked;
  } tb_hist_rx_t;

  // How the next order of a port picks its trigger
  typedef struct {
    bit     target;
    longint value;
    int     epoch_add;
    bit     unlocked;
    int     source;
  } tb_hist_plan_t;

  // One TX SOF that carried a trigger
  typedef struct {
    int           port;
    int unsigned  frame_id;
    elt_trigger_t trigger;
    int           source;
    tb_hist_rx_t  rx;
    longint       shift;
    bit           altered;
    realtime      t;
    bit           early;
    bit           time_valid;
    tb_time_t     line_time;
    int           epoch;
    tb_capture_e  capture;
    bit           model_locked;
    longint       base;
    int           width_log2;
    bit           targeted;
    longint       estimate;
    bit           two_step;
    bit           near_step;
  } tb_hist_sample_t;

  // One port's words of a bank
  typedef struct {
    longint bin_counts[HistBins];
    longint count;
    longint causes[HistCauses];
    longint minimum;
    longint maximum;
    longint sum;
    longint lost;
    bit     no_bins;
  } tb_hist_bank_t;

  // Expected counts of one port: exact for settled samples, and the spread
  // of the samples that may go more than one way
  typedef struct {
    longint low[Outcomes];
    longint high[Outcomes];
    longint total_low;
    longint total_high;
    longint min_low;
    longint min_high;
    longint max_low;
    longint max_high;
    longint sum_low;
    longint sum_high;
    longint settled;
    longint unsettled;
  } tb_hist_expect_t;

  class elt_hist_model;
    // Trigger stimulus
    bit                 on;
    int                 trigger_pct;
    bit           [3:0] source_mask;
    bit                 in_flight_only;
    bit                 junk_untriggered;
    longint             target_low;
    longint             target_high;
    tb_hist_plan_t      plans           [MaxPorts] [$];

    // Binning settings as the host programmed them
    longint             base            [MaxPorts];
    int                 width_log2      [MaxPorts];

    // RX side
    tb_hist_rx_t        rx              [MaxPorts];
    bit                 rx_in_frame     [MaxPorts];
    int                 rx_beat_index   [MaxPorts];
    bit                 rx_sof_seen     [MaxPorts];
    elt_rx_stamp_t      rx_sof_stamp    [MaxPorts];
    int                 sideband_checked;

    // Orders, and where the last bank read ended in each port's samples
    tb_hist_sample_t    chosen[longint];
    tb_hist_sample_t    samples         [MaxPorts] [$];
    int                 next_first      [MaxPorts];
    int                 early_orders;
    int                 early_binned;
    int                 orders;
    int                 accuracy_checked;
    real                worst_accuracy_ns;
    int                 unsettled_seen;
    int                 outcome_seen    [Outcomes];

    // How much later than the bench's guess the SOFs of targeted orders came
    real                target_bias     [MaxPorts];
    int                 target_samples  [MaxPorts];

    function new();
      on = 0;
      trigger_pct = 0;
      source_mask = 4'hF;
      in_flight_only = 0;
      junk_untriggered = 0;
      target_low = 0;
      target_high = -1;
      sideband_checked = 0;
      for (int p = 0; p < MaxPorts; p++) begin
        rx[p].seen = 0;
        rx[p].serial = 0;
        rx[p].in_flight = 0;
        rx_in_frame[p] = 0;
        rx_beat_index[p] = 0;
        rx_sof_seen[p] = 0;
      end
      clear();
    endfunction

    // Forget every sample and setting, as a core reset does
    function void clear();
      chosen.delete();
      for (int p = 0; p < MaxPorts; p++) begin
        samples[p].delete();
        plans[p].delete();
        base[p] = 0;
        width_log2[p] = 0;
        next_first[p] = -1;
        target_bias[p] = 0.0;
        target_samples[p] = 0;
      end
      early_orders = 0;
      early_binned = 0;
      orders = 0;
      accuracy_checked = 0;
      worst_accuracy_ns = 0.0;
      unsettled_seen = 0;
      foreach (outcome_seen[o]) outcome_seen[o] = 0;
    endfunction

    function longint frame_key(int port, int unsigned frame_id);
      return (longint'(port) << 32) | longint'(frame_id);
    endfunction

    // -------------------------------------------------------------------------
    // RX sideband
    // -------------------------------------------------------------------------

    function void rx_reset(int port);
      rx_in_frame[port] = 0;
      rx_beat_index[port] = 0;
      rx_sof_seen[port] = 0;
      rx[port].in_flight = 0;
    endfunction

    // Every rx_client beat: the SOF line time, the early stamp and its checks
    function void rx_beat(int port, elt_axis_rx_client_t beat, realtime t);
      tb_time_t ideal;
      if (!rx_in_frame[port]) begin
        rx[port].serial++;
        rx[port].seen = 0;
        rx[port].in_flight = !beat.tlast;
        rx[port].sof_t = t;
        rx[port].time_valid = phc.ideal_at(t, ideal);
        rx[port].line_time = tb_add_nf(ideal, -longint'(ptp.ingress_ns(port) * NfPerNsReal));
        rx[port].epoch = phc.epoch;
        rx[port].port_locked = port_locked[port];
        rx_beat_index[port] = 0;
        rx_sof_seen[port] = 0;
        check(!beat.stamp.sof_valid, $sformatf(
              "RX port %0d: sof_valid on the first beat of a frame", port));
      end else begin
        rx_beat_index[port]++;
        if (beat.stamp.sof_valid) begin
          if (!rx_sof_seen[port]) begin
            check(rx_beat_index[port] == 1, $sformatf(
                  "RX port %0d: sof_valid first seen on beat %0d", port, rx_beat_index[port]));
            rx_sof_seen[port] = 1;
            rx_sof_stamp[port] = beat.stamp;
            rx[port].seen = 1;
            rx[port].trigger.valid = 1'b1;
            rx[port].trigger.locked = beat.stamp.locked;
            rx[port].trigger.epoch = beat.stamp.epoch;
            rx[port].trigger.sec = beat.stamp.sec[TriggerSecWidth-1:0];
            rx[port].trigger.ns = beat.stamp.ns;
            rx[port].trigger.subns = beat.stamp.subns;
          end else begin
            check(same_stamp(beat.stamp, rx_sof_stamp[port]), $sformatf(
                  "RX port %0d: SOF stamp changed within a frame on beat %0d",
                  port,
                  rx_beat_index[port]
                  ));
          end
        end else begin
          check(!rx_sof_seen[port], $sformatf(
                "RX port %0d: sof_valid dropped on beat %0d", port, rx_beat_index[port]));
        end
      end
      if (beat.tlast) begin
        if (rx_beat_index[port] > 0) begin
          check(beat.stamp.valid == rx_sof_seen[port], $sformatf(
                "RX port %0d: last-beat valid %0b but sof_valid %0b in the frame",
                port,
                beat.stamp.valid,
                rx_sof_seen[port]
                ));
          if (beat.stamp.valid && rx_sof_seen[port]) begin
            sideband_checked++;
            check(same_stamp(beat.stamp, rx_sof_stamp[port]), $sformatf(
                  "RX port %0d: early SOF stamp %0d.%09d differs from the last-beat stamp %0d.%09d",
                  port,
                  rx_sof_stamp[port].sec,
                  rx_sof_stamp[port].ns,
                  beat.stamp.sec,
                  beat.stamp.ns
                  ));
          end
        end
        rx[port].in_flight = 0;
        rx_in_frame[port] = 0;
      end else begin
        rx_in_frame[port] = 1;
      end
    endfunction

    function bit same_stamp(elt_rx_stamp_t a, elt_rx_stamp_t b);
      return a.locked == b.locked && a.epoch == b.epoch && a.sec == b.sec && a.ns == b.ns &&
          a.subns == b.subns;
    endfunction

    // -------------------------------------------------------------------------
    // Orders
    // -------------------------------------------------------------------------

    function automatic longint pick_long(longint low, longint high);
      longint span;
      if (high <= low) return low;
      span = high - low + 1;
      return low + longint'({$urandom, $urandom} % span);
    endfunction

    // Sixteenths of a trigger within its four-second window
    function automatic longint trigger_sixteenths(elt_trigger_t trigger);
      return longint'(trigger.sec) * SixteenthsPerSec + longint'(trigger.ns) * 16 +
          longint'(trigger.subns);
    endfunction

    // The same stamp made older by shift sixteenths (younger if negative)
    function automatic elt_trigger_t shift_trigger(elt_trigger_t trigger, longint shift);
      longint value;
      elt_trigger_t result;
      value = (trigger_sixteenths(trigger) - shift) % HistWindow;
      if (value < 0) value += HistWindow;
      result = trigger;
      result.sec = TriggerSecWidth'(value / SixteenthsPerSec);
      result.ns = NsWidth'((value % SixteenthsPerSec) / 16);
      result.subns = SubNsWidth'(value % 16);
      return result;
    endfunction

    // Trigger of a new frame, chosen as the order engine builds it. A target
    // latency is met only to within the bench's estimate of the SOF time.
    function void choose(int port, int unsigned frame_id, output elt_trigger_t trigger);
      tb_hist_sample_t sample;
      tb_hist_plan_t   plan;
      int              candidates[$];
      int              source;
      bit              planned;
      trigger = '0;
      planned = plans[port].size() > 0;
      if (planned) begin
        plan = plans[port][0];
      end else begin
        if (trigger_pct <= 0 || int'($urandom % 100) >= trigger_pct) begin
          // Fields beside a clear valid bit must be ignored
          if (junk_untriggered) begin
            trigger = {$urandom, $urandom};
            trigger.valid = 1'b0;
          end
          return;
        end
        plan.target = target_high >= target_low;
        plan.value = plan.target ? pick_long(target_low, target_high) : 0;
        plan.epoch_add = 0;
        plan.unlocked = 0;
        plan.source = -1;
      end
      for (int q = 0; q < MaxPorts; q++) begin
        if (rx[q].seen && (plan.source < 0 ? source_mask[q] : plan.source == q) &&
            (!in_flight_only || rx[q].in_flight))
          candidates.push_back(q);
      end
      if (candidates.size() == 0) return;
      if (planned) void'(plans[port].pop_front());
      source = candidates[$urandom%candidates.size()];
      sample.port = port;
      sample.frame_id = frame_id;
      sample.source = source;
      sample.rx = rx[source];
      sample.shift = plan.value;
      sample.targeted = plan.target;
      sample.estimate = 0;
      if (plan.target) begin
        tb_time_t ideal;
        void'(phc.ideal_at($realtime, ideal));
        ideal = tb_add_nf(ideal, longint'(sb.egress_ns(port) * NfPerNsReal));
        sample.estimate = longint'((tb_diff_ns(ideal, rx[source].line_time) + target_bias[port]) *
                                   16.0);
        sample.shift = plan.value - sample.estimate;
      end
      trigger = shift_trigger(rx[source].trigger, sample.shift);
      trigger.epoch = EpochWidth'(int'(trigger.epoch) + plan.epoch_add);
      if (plan.unlocked) trigger.locked = 1'b0;
      sample.altered = plan.epoch_add != 0 || plan.unlocked;
      sample.trigger = trigger;
      chosen[frame_key(port, frame_id)] = sample;
    endfunction

    // First beat of a frame taken by the MAC
    function void accepted(int port, elt_tx_user_t user, realtime t);
      longint          k;
      tb_hist_sample_t sample;
      tb_time_t        ideal;
      k = frame_key(port, user.frame_id);
      if (!chosen.exists(k)) begin
        check(!user.trigger.valid, $sformatf(
              "port %0d frame %08h sent a trigger the model did not choose", port, user.frame_id));
        return;
      end
      sample = chosen[k];
      chosen.delete(k);
      check(user.trigger == sample.trigger, $sformatf(
            "port %0d frame %08h left with a trigger other than the one chosen", port, user.frame_id
            ));
      sample.t = t;
      sample.two_step = user.two_step;
      sample.near_step = phc.near_step(t);
      sample.early = sample.rx.serial == rx[sample.source].serial && rx[sample.source].in_flight;
      sample.time_valid = phc.ideal_at(t, ideal);
      sample.line_time = tb_add_nf(ideal, longint'(sb.egress_ns(port) * NfPerNsReal));
      sample.epoch = phc.epoch;
      sample.capture = sb.capture_state(port, t);
      sample.model_locked = port_locked[port];
      sample.base = base[port];
      sample.width_log2 = width_log2[port];
      if (sample.targeted && sample.time_valid && sample.rx.time_valid &&
          sample.epoch == sample.rx.epoch) begin
        real late_ns;
        late_ns = tb_diff_ns(sample.line_time, sample.rx.line_time) - real'(sample.estimate) / 16.0;
        target_samples[port]++;
        target_bias[port] += late_ns / real'(target_samples[port] < 64 ? target_samples[port] : 64);
      end
      if (sample.capture == CaptureOff) return;
      orders++;
      if (sample.early) early_orders++;
      samples[port].push_back(sample);
    endfunction

    // -------------------------------------------------------------------------
    // Binning
    // -------------------------------------------------------------------------

    // SOF stamp minus trigger in sixteenths: seconds modulo four, a signed
    // nanosecond difference, a clamp, and -1 for any negative latency
    function automatic longint stamp_latency(tb_time_t sof, elt_trigger_t trigger);
      int     seconds;
      longint difference;
      longint latency;
      seconds = int'((((sof.sec - longint'(trigger.sec)) % 4) + 4) % 4);
      difference = 16 * ((sof.nf >>> 32) - longint'(trigger.ns)) +
          (((sof.nf >>> 28) & 15) - longint'(trigger.subns));
      case (seconds)
        0: latency = difference;
        1: latency = difference + SixteenthsPerSec;
        2: latency = HistSaturation;
        default: latency = -1;
      endcase
      if (latency < 0) return -1;
      return latency > HistSaturation ? HistSaturation : latency;
    endfunction

    // The signed difference before the clamp, for seconds 0, 1 and 3
    function bit raw_at(int port, int index, output longint raw);
      longint   k;
      tb_time_t sof;
      int       seconds;
      elt_trigger_t trigger;
      raw = 0;
      trigger = samples[port][index].trigger;
      k = ptp.frame_key(port, samples[port][index].frame_id);
      if (!ptp.sof_log_time.exists(k)) return 0;
      sof = ptp.sof_log_time[k];
      seconds = int'((((sof.sec - longint'(trigger.sec)) % 4) + 4) % 4);
      if (seconds == 2) return 0;
      raw = 16 * ((sof.nf >>> 32) - longint'(trigger.ns)) +
          (((sof.nf >>> 28) & 15) - longint'(trigger.subns));
      if (seconds == 1) raw += SixteenthsPerSec;
      if (seconds == 3) raw -= SixteenthsPerSec;
      return 1;
    endfunction

    function automatic int bin_of(longint latency, longint bin_base, int shift);
      longint offset;
      if (latency == HistSaturation) return HistBins - 1;
      if (latency < bin_base) return 0;
      offset = (latency - bin_base) >>> shift;
      if (offset >= HistMiddleBins) return HistBins - 1;
      return 1 + int'(offset);
    endfunction

    // Outcome of a sample from its SOF record, and its latency
    function automatic int outcome_of(tb_hist_sample_t sample, tb_time_t sof, int sof_epoch4,
                                      bit sof_unlocked, output longint latency);
      latency = stamp_latency(sof, sample.trigger);
      if (sof_epoch4 != int'(sample.trigger.epoch)) return OutcomeCause + CauseEpoch;
      if (sof_unlocked) return OutcomeCause + CausePortUnlocked;
      if (!sample.trigger.locked) return OutcomeCause + CauseTriggerUnlocked;
      if (latency < 0) return OutcomeCause + CauseLate;
      return bin_of(latency, sample.base, sample.width_log2);
    endfunction

    // The latency from the stamps against the one from the true line times
    function void check_accuracy(tb_hist_sample_t sample, longint latency, int sof_epoch);
      real true_ns;
      real seen_ns;
      real error_ns;
      if (sample.altered || !sample.time_valid || !sample.rx.time_valid) return;
      if (sample.epoch != sample.rx.epoch || sof_epoch != sample.epoch) return;
      if (!sample.model_locked || !sample.rx.port_locked) return;
      if (latency < 0 || latency >= HistSaturation) return;
      true_ns = tb_diff_ns(sample.line_time, sample.rx.line_time);
      seen_ns = real'(latency - sample.shift) / 16.0;
      error_ns = seen_ns - true_ns;
      accuracy_checked++;
      if ((error_ns < 0 ? -error_ns : error_ns) > worst_accuracy_ns)
        worst_accuracy_ns = error_ns < 0 ? -error_ns : error_ns;
      check(error_ns <= 3.0 + 0.125 && error_ns >= -3.0 - 0.125, $sformatf(
            "port %0d frame %08h: latency %.4f ns from the stamps, %.4f ns from the line times",
            sample.port,
            sample.frame_id,
            seen_ns,
            true_ns
            ));
    endfunction

    // Outcome of sample i of a port, -1 while its SOF stamp is unknown. A
    // two-step capture has no lock flag or epoch of its own, so the bench's
    // view of the port stands in, away from steps.
    function int outcome_at(int port, int index, output longint latency);
      longint k;
      tb_hist_sample_t s;
      latency = 0;
      s = samples[port][index];
      k = ptp.frame_key(port, s.frame_id);
      if (ptp.sof_log_time.exists(k))
        return outcome_of(s, ptp.sof_log_time[k], ptp.sof_log_epoch[k] % 16,
                          ptp.sof_log_unlocked[k], latency);
      if (s.two_step && ptp.capture_time.exists(k) && !s.near_step && s.model_locked)
        return outcome_of(s, ptp.capture_time[k], s.epoch % 16, 0, latency);
      return -1;
    endfunction

    // The latency of a SOF outside the log, from the true line times, is
    // known to the stamp budget of both ends
    localparam longint UnloggedSpread = 56;

    function automatic longint clamp(longint latency);
      if (latency < 0) return 0;
      return latency > HistSaturation ? HistSaturation : latency;
    endfunction

    // One more way an unsettled sample may go
    function automatic void allow(ref tb_hist_expect_t e, input int outcome, input longint latency);
      e.high[outcome]++;
      if (outcome < HistBins) begin
        e.sum_high += latency;
        e.min_low  = 0;
        e.max_high = HistSaturation;
      end
    endfunction

    // Expected counts of one port over samples [first, last)
    function void expect_range(int port, int first, int last, bit count_figures,
                               output tb_hist_expect_t e);
      for (int o = 0; o < Outcomes; o++) begin
        e.low[o]  = 0;
        e.high[o] = 0;
      end
      e.total_low = 0;
      e.total_high = 0;
      e.min_low = HistSaturation + 1;
      e.min_high = HistSaturation + 1;
      e.max_low = -1;
      e.max_high = -1;
      e.sum_low = 0;
      e.sum_high = 0;
      e.settled = 0;
      e.unsettled = 0;
      for (int i = first; i < last && i < samples[port].size(); i++) begin
        tb_hist_sample_t s;
        longint          k;
        longint          latency;
        longint          alternative_latency;
        int              outcome;
        int              alternative;
        s = samples[port][i];
        k = ptp.frame_key(port, s.frame_id);
        outcome = outcome_at(port, i, latency);

        // The log also marks a record unlocked when it is released while
        // its port is unlocked, so a SOF taken just before a port reset
        // may still be binned
        alternative = -1;
        if (outcome == OutcomeCause + CausePortUnlocked && s.model_locked &&
            ptp.sof_log_time.exists(k))
          alternative = outcome_of(s, ptp.sof_log_time[k], ptp.sof_log_epoch[k] % 16, 0,
                                   alternative_latency);
        if (trace_stamps && count_figures)
          $display("HISTSAMPLE %0d %0d %.2f %08h outcome %0d latency %0d capture %0d locked %0d trigger %0b/%0d/%0d.%0d src %0d",
                   port, i, s.t, s.frame_id, outcome, latency, s.capture, s.model_locked,
                   s.trigger.locked, s.trigger.epoch, s.trigger.sec, s.trigger.ns, s.source);
        if (outcome >= 0 && s.capture == CaptureOn && alternative < 0) begin
          if (count_figures) begin
            if (outcome < HistBins)
              check_accuracy(s, latency, ptp.sof_log_epoch.exists(k) ? ptp.sof_log_epoch[k] : s.epoch);
            outcome_seen[outcome]++;
            if (s.early && outcome < HistBins) early_binned++;
          end
          e.settled++;
          e.total_low++;
          e.total_high++;
          e.low[outcome]++;
          e.high[outcome]++;
          if (outcome < HistBins) begin
            e.sum_low += latency;
            e.sum_high += latency;
            if (latency < e.min_low) e.min_low = latency;
            if (latency < e.min_high) e.min_high = latency;
            if (latency > e.max_low) e.max_low = latency;
            if (latency > e.max_high) e.max_high = latency;
          end
        end else begin
          // A SOF outside the log is from a port that is not acquired, so
          // not locked, and its epoch is unknown, unless it was taken just
          // before a port reset. One near an enable change may not have been
          // stamped at all.
          e.unsettled++;
          if (count_figures) unsettled_seen++;
          if (s.capture == CaptureOn) e.total_low++;
          e.total_high++;
          if (alternative >= 0) allow(e, alternative, alternative_latency);
          if (outcome >= 0) begin
            allow(e, outcome, latency);
          end else begin
            e.high[OutcomeCause+CauseEpoch]++;
            e.high[OutcomeCause+CausePortUnlocked]++;
            if (!s.trigger.locked) e.high[OutcomeCause+CauseTriggerUnlocked]++;
            if (s.model_locked && s.trigger.locked && s.time_valid && s.rx.time_valid &&
                s.epoch == s.rx.epoch) begin
              longint estimate;
              int     low_bin;
              int     high_bin;
              estimate = longint'(tb_diff_ns(s.line_time, s.rx.line_time) * 16.0) + s.shift;
              if (estimate - UnloggedSpread < 0) e.high[OutcomeCause+CauseLate]++;
              low_bin  = bin_of(clamp(estimate - UnloggedSpread), s.base, s.width_log2);
              high_bin = bin_of(clamp(estimate + UnloggedSpread), s.base, s.width_log2);
              for (int b = low_bin; b <= high_bin; b++) e.high[b]++;
              e.sum_high += clamp(estimate + UnloggedSpread);
              e.min_low = 0;
              e.max_high = HistSaturation;
            end
          end
        end
      end
    endfunction

    // One word against the model's range, reported unless quiet
    function bit in_range(string tag, int port, string name, longint value, longint low,
                        longint high, bit quiet);
      bit ok;
      ok = value >= low && value <= high;
      if (!quiet) check(ok, $sformatf(
            "%s port %0d: %s %0d, the model has %0d%s",
            tag,
            port,
            name,
            value,
            low,
            spread(
                low, high
            )
            ));
      return ok;
    endfunction

    // One port's words of a bank against the expected spread. Quiet, it
    // only says whether they match.
    function bit compare(string tag, int port, tb_hist_bank_t seen, tb_hist_expect_t e,
                         bit quiet = 0);
      longint binned;
      longint total;
      longint low;
      longint high;
      bit     ok;
      ok = 1;
      binned = 0;
      for (int b = 0; b < HistBins; b++) binned += seen.bin_counts[b];
      if (seen.no_bins) binned = seen.count;
      total = seen.count;
      for (int c = 0; c < HistCauses; c++) total += seen.causes[c];
      low  = 0;
      high = 0;
      for (int b = 0; b < HistBins; b++) begin
        low += e.low[b];
        high += e.high[b];
      end
      if (seen.no_bins) ok &= in_range(tag, port, "BINNED", seen.count, low, high, quiet);
      else begin
        ok &= seen.count == binned;
        if (!quiet) check(seen.count == binned, $sformatf(
              "%s port %0d: BINNED %0d, the bins hold %0d", tag, port, seen.count, binned));
      end
      ok &= in_range(tag, port, "samples counted", total, e.total_low, e.total_high, quiet);
      for (int o = seen.no_bins ? HistBins : 0; o < Outcomes; o++) begin
        ok &= in_range(tag, port, outcome_name(o), o < HistBins ? seen.bin_counts[o] :
                     seen.causes[o-HistBins], e.low[o], e.high[o], quiet);
      end
      ok &= in_range(tag, port, "SUM", seen.sum, e.sum_low, e.sum_high, quiet);
      if (binned > 0) begin
        ok &= in_range(tag, port, "MIN", seen.minimum, e.min_low, e.min_high, quiet);
        ok &= in_range(tag, port, "MAX", seen.maximum, e.max_low, e.max_high, quiet);
      end else begin
        ok &= in_range(tag, port, "MIN with nothing binned", seen.minimum, 0, 0, quiet);
        ok &= in_range(tag, port, "MAX with nothing binned", seen.maximum, 0, 0, quiet);
      end
      ok &= in_range(tag, port, "LOST", seen.lost, 0, 0, quiet);
      return ok;
    endfunction

    function string spread(longint low, longint high);
      return high != low ? $sformatf(" to %0d", high) : "";
    endfunction

    function string outcome_name(int outcome);
      if (outcome == 0) return "underflow bin";
      if (outcome == HistBins - 1) return "overflow bin";
      if (outcome < HistBins) return $sformatf("bin %0d", outcome);
      case (outcome - OutcomeCause)
        CauseEpoch: return "EPOCH_MISMATCH";
        CausePortUnlocked: return "PORT_UNLOCKED";
        CauseTriggerUnlocked: return "TRIGGER_UNLOCKED";
        default: return "TRIGGER_LATE";
      endcase
    endfunction

    // Samples of a port whose SOF edge came before t
    function int samples_before(int port, realtime t);
      int n;
      n = 0;
      while (n < samples[port].size() && samples[port][n].t < t) n++;
      return n;
    endfunction

    // A bank read after a swap holds the samples between two boundaries
    // (swaps, or the enable), each known to the length of its APB write plus
    // the bank delay. The split is placed where the bank's count puts it,
    // stretched over samples taken near a PORT_CTRL write that may not exist,
    // and the first placement that matches is kept, so that the next bank
    // continues from there.
    function void check_interval(string tag, int port, tb_hist_bank_t seen, realtime open_from,
                                 realtime open_to, realtime close_from, realtime close_to);
      longint          total;
      int              first_low;
      int              first_high;
      int              last_low;
      int              last_high;
      int              chosen_first;
      int              chosen_last;
      tb_hist_expect_t e;
      total = seen.count;
      for (int c = 0; c < HistCauses; c++) total += seen.causes[c];
      if (next_first[port] >= 0) begin
        first_low  = next_first[port];
        first_high = next_first[port];
      end else begin
        first_low  = samples_before(port, open_from - HistBankDelayNs);
        first_high = samples_before(port, open_to + 0.001);
      end
      last_low = samples_before(port, close_from - HistBankDelayNs);
      last_high = samples_before(port, close_to + 0.001);
      chosen_first = -1;
      chosen_last = -1;
      for (int first = first_low; first <= first_high && chosen_first < 0; first++) begin
        int absent;
        absent = 0;
        for (int last = first; last <= last_high && chosen_first < 0; last++) begin
          if (last > first && samples[port][last-1].capture == CaptureEither) absent++;
          if (last < last_low || last - first < total || last - first > total + absent) continue;
          expect_range(port, first, last, 0, e);
          if (compare(tag, port, seen, e, 1)) begin
            chosen_first = first;
            chosen_last  = last;
          end
        end
      end
      if (chosen_first < 0) begin
        chosen_first = first_low;
        chosen_last  = chosen_first + int'(total);
        if (chosen_last < last_low) chosen_last = last_low;
        if (chosen_last > last_high) chosen_last = last_high;
        check(0, $sformatf(
              "%s port %0d: no split of the model's samples %0d..%0d to %0d..%0d matches the bank's %0d samples",
              tag,
              port,
              first_low,
              first_high,
              last_low,
              last_high,
              total
              ));
      end
      expect_range(port, chosen_first, chosen_last, 1, e);
      void'(compare(tag, port, seen, e, 0));
      next_first[port] = chosen_last;
    endfunction
  endclass

  elt_hist_model hist = new();
