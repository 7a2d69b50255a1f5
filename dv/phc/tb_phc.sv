// PHC unit testbench with an exact integer model of time, steps and slews
module tb_phc;
  import elt_pkg::*;

  localparam int unsigned NumPorts = DefaultCfg.NumPorts;
  localparam int unsigned WideWidth = 128;

  typedef logic signed [WideWidth-1:0] wide_t;

  localparam wide_t NsPerSecWide = 1_000_000_000;
  localparam wide_t FracScale = wide_t'(1) << FracWidth;
  localparam wide_t SecScale = NsPerSecWide << FracWidth;
  localparam wide_t WrapSpan = SecScale << SecWidth;
  localparam wide_t RateDenominator = 64'd65_536_000_000;
  localparam wide_t LeadNs = 2000;
  localparam wide_t AddSpan = NsPerSecWide * 1024;
  localparam wide_t RateMax = 64'sd2147483647;
  localparam wide_t AddendMax = (wide_t'(1) <<< AddendWidth) - 1;
  localparam int unsigned RateLimitCycles = 100;
  localparam int unsigned FreqApplyLimit = 6;
  localparam int unsigned SlewLeadCycles = 256;
  localparam int unsigned CmdLatencyLimit = 6;
  localparam int unsigned DoneLatencyLimit = 3;
  // Cycles in which the ports may still show an extra they lose at a write,
  // and in which slew_active may still trail the model
  localparam int unsigned ReplaceTail = 4;
  localparam int unsigned ActiveLatency = 4;
  localparam int unsigned HistoryDepth = 512;

  // Frequency ramp: the low 21 bits of the word come at once, the bits above
  // move by one every 79 cycles, and while steps remain the rate offset leads
  // the addend by 1,638,400
  localparam wide_t RampStep = 64'sd2_097_152;
  localparam int unsigned RampCycles = 79;
  localparam wide_t RampLead = 64'sd1_638_400;
  localparam int unsigned StartSec = 1_700_000_000;

  // Limits after the register write, which comes at or before the load here
  localparam int unsigned IdleFirstStepCycles = 100;
  localparam int unsigned SlewStartCycles = 356;
  localparam int unsigned SlewJobCycles = 79;

  // A slew written with the rate unit idle reaches the ports 85 cycles after
  // its write, and its computation ends 5 cycles before that. The bench sees
  // the ports' extra two cycles after they have it.
  localparam int unsigned SlewGiveCycles = 85;
  localparam int unsigned SlewComputeCycles = 80;
  localparam int unsigned PortViewLag = 2;

  typedef enum int {
    ReqStep,
    ReqSet,
    ReqServo
  } request_e;

  typedef enum int {
    SlewIdle,
    SlewWait,
    SlewGiven
  } slew_state_e;

  // One slew's extra as the ports had it, and what time has taken of it
  typedef struct {
    wide_t           value;
    wide_t           left;
    wide_t           total;
    wide_t           sum;
    wide_t           base;
    int              had;
    int              lingered;
    int              taken;
    bit              ended;
    bit              natural;
    bit              replacing;
    longint unsigned write_cycle;
    longint unsigned given_cycle;
    longint unsigned end_cycle;
    longint unsigned deadline;
  } segment_t;

  // One extra held over consecutive cycles, by the ports or by time. Time
  // may take a slew's last extra in part, which stays with its run.
  typedef struct {
    longint unsigned start;
    int              length;
    wide_t           value;
    wide_t           partial;
  } run_t;

  // DUT signals
  logic                            clk;
  logic                            rst_n;
  logic          [AddendWidth-1:0] addend_base;
  logic          [  FreqWidth-1:0] freq_adj;
  logic                            freq_load;
  elt_step_t                       step_value;
  logic                            step_load;
  logic          [   SecWidth-1:0] set_sec;
  logic          [    NsWidth-1:0] set_ns;
  logic                            set_load;
  elt_step_t                       servo_step;
  logic                            servo_step_load;
  logic          [           31:0] slew_offset;
  logic          [            9:0] slew_rate;
  logic                            slew_load;
  elt_time_t                       time_now;
  elt_time_t                       time_next;
  logic          [ EpochWidth-1:0] epoch;
  logic          [   SecWidth-1:0] prev_sec_offset;
  logic          [AddendWidth-1:0] addend_current;
  logic                            step_pending;
  logic                            step_refused;
  logic                            step_done;
  logic                            slew_active;
  logic                            rate_busy;
  logic signed   [  RateWidth-1:0] rate_offset;
  logic                            rate_change;
  elt_step_cmd_t                   step_cmd;
  logic                            step_cmd_valid;
  logic          [   NumPorts-1:0] step_echo;
  logic          [   NumPorts-1:0] port_included;

  elt_phc #(
      .Cfg(DefaultCfg)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .addend_base    (addend_base),
      .freq_adj       (freq_adj),
      .freq_load      (freq_load),
      .step_value     (step_value),
      .step_load      (step_load),
      .set_sec        (set_sec),
      .set_ns         (set_ns),
      .set_load       (set_load),
      .servo_step     (servo_step),
      .servo_step_load(servo_step_load),
      .slew_offset    (slew_offset),
      .slew_rate      (slew_rate),
      .slew_load      (slew_load),
      .time_now       (time_now),
      .time_next      (time_next),
      .epoch          (epoch),
      .prev_sec_offset(prev_sec_offset),
      .addend_current (addend_current),
      .step_pending   (step_pending),
      .step_refused   (step_refused),
      .step_done      (step_done),
      .slew_active    (slew_active),
      .rate_busy      (rate_busy),
      .rate_offset    (rate_offset),
      .rate_change    (rate_change),
      .step_cmd       (step_cmd),
      .step_cmd_valid (step_cmd_valid),
      .step_echo      (step_echo),
      .port_included  (port_included)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Results
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;
  real worst_addend_error;
  int unsigned addend_words;
  int unsigned addend_saturated;
  int unsigned rollovers;
  int unsigned steps_applied;
  int unsigned slews_done;
  int unsigned refusals;
  int unsigned steps_unstepped_rollover;
  int unsigned steps_stepped_rollover;
  bit rollover_phase_seen[256];

  // A run that fails in every cycle stops early, because the design's own
  // assertions then print every cycle and slow the simulator to a crawl
  localparam int unsigned FailureLimit = 100_000;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("ERROR: cycle %0d: %s", cycle, what);
      end
      if (failed >= FailureLimit) begin
        $fatal(1, "tb_phc: stopped after %0d failed checks", failed);
      end
    end
  endtask

  // A summary failure, shown however many came before
  task automatic fail_summary(input string what);
    failed++;
    $display("ERROR: cycle %0d: %s", cycle, what);
  endtask

  function automatic wide_t linear(elt_time_t value);
    return ((wide_t'(value.sec) * NsPerSecWide) + wide_t'(value.ns)) * FracScale + wide_t'(value.frac);
  endfunction

  function automatic wide_t floor_div(wide_t num, wide_t den);
    wide_t quotient;
    quotient = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  function automatic wide_t abs_wide(wide_t value);
    return (value < 0) ? -value : value;
  endfunction

  // Model state
  wide_t                             m_next;
  wide_t                             m_now;
  logic            [            3:0] m_epoch;
  wide_t                             m_prev_offset;
  bit                                m_epoch_bump;
  wide_t                             m_bump_offset;

  // Frequency
  wide_t                             m_base;
  wide_t                             m_base_applied;
  wide_t                             m_word;
  wide_t                             m_ramp;
  int                                m_ramp_jobs;
  bit                                m_first_step;
  int unsigned                       m_ramp_steps;
  wide_t                             lead_current;
  wide_t                             lead_trail;
  wide_t                             lead_applied;
  bit                                m_freq_wait;
  longint unsigned                   m_freq_cycle;
  int unsigned                       m_freq_idle;
  logic            [AddendWidth-1:0] prev_addend;
  // The addend in force trails its readback by two cycles
  logic            [AddendWidth-1:0] applied_addend;
  wide_t                             base_trail;
  wide_t                             applied_base;
  logic signed     [  RateWidth-1:0] prev_rate_offset;
  bit                                m_idle_load;
  int                                m_idle_first_step;
  bit                                m_slew_between;
  longint unsigned                   m_slew_gap;
  longint unsigned                   m_ramp_end_cycle;
  bit                                m_ramp_ended;

  // Latest write, while its extra is computed
  slew_state_e                       m_slew;
  int                                m_slew_sign;
  wide_t                             m_slew_offset;
  wide_t                             m_slew_total;
  wide_t                             m_slew_rate;
  longint unsigned                   m_slew_cycle;
  longint unsigned                   m_slew_deadline;
  bit                                m_slew_in_ramp;
  bit                                m_slew_late;
  bit                                m_slew_idle;
  bit                                m_slew_replacing;
  wide_t                             m_slew_base;
  bit                                m_slew_timed;
  longint unsigned                   m_slew_computed_cycle;
  longint unsigned                   m_slew_ports_cycle;
  int                                m_idle_slew_start;
  int                                m_idle_ready;
  longint unsigned                   m_cancel_cycle;
  longint unsigned                   m_write_cycle;
  longint unsigned                   m_start_delay;

  // Extras the ports had, oldest first, until time has taken them. Only the
  // last can still be with the ports.
  segment_t                          m_segments[$];
  // Cycles in which the ports may still show the extra a write ended
  int                                m_linger;

  // Slew whose computation a write restarted, in case its extra reached the
  // ports in the cycle of the write
  int                                m_restart_window;
  int                                m_restart_sign;
  wide_t                             m_restart_rate;
  wide_t                             m_restart_offset;
  wide_t                             m_restart_total;
  longint unsigned                   m_restart_cycle;
  longint unsigned                   m_restart_deadline;
  bit                                m_restart_replacing;
  wide_t                             m_restart_base;
  bit                                m_restart_due;
  int                                slew_collisions;
  int                                slews_timed;
  int                                freq_restarts;
  int                                freq_kept;

  // Last slew that time finished
  int                                m_last_had;
  int                                m_last_taken;
  int                                m_last_lingered;
  bit                                m_last_used_up;
  bit                                m_last_natural;

  // Time against the ports' extras, from the unit's outputs alone
  wide_t                             port_history     [HistoryDepth];
  wide_t                             prev_observed_next;
  bit                                direct_ready;
  longint unsigned                   direct_start;
  wide_t                             ports_sum;
  wide_t                             time_sum;
  longint unsigned                   direct_extras;
  int                                direct_partials;
  int                                direct_missed;
  wide_t                             direct_missed_sum;
  longint unsigned                   last_time_extra;

  // Directed slew scenarios: every cycle's port extra, time's slew part and
  // slew_active from trace_start on, and the runs in each
  bit                                trace_on;
  longint unsigned                   trace_start;
  wide_t                             trace_ports      [$];
  wide_t                             trace_time       [$];
  bit                                trace_active     [$];
  run_t                              port_runs        [$];
  run_t                              time_runs        [$];
  int                                fall_earliest;
  int                                fall_latest;

  // Slew status and counts
  bit                                m_slew_busy;
  longint unsigned                   m_busy_cycle;
  bit                                m_active_track;
  bit                                m_rate_moved;
  int                                worst_active_rise;
  int                                worst_active_fall;
  int                                worst_active_early;
  int                                active_quiet;
  int                                worst_active_quiet;
  int                                worst_linger;
  int                                stops_from_run;
  int                                stops_from_lead;
  int                                stops_in_tail;
  int                                stops_by_zero;
  int                                natural_ends;
  int                                slew_restarts;
  int                                slew_writes;
  longint unsigned                   worst_replace_start;
  longint unsigned                   worst_start;
  longint unsigned                   worst_start_relaxed;
  wide_t                             slew_base_max;
  longint unsigned                   m_end_cycles     [$];
  int                                most_ended_in_lead;
  int                                longest_chain;

  // Step
  bit                                m_pending;
  bit                                m_armed;
  wide_t                             m_target;
  wide_t                             m_step;
  bit                                m_applied;
  longint unsigned                   m_applied_cycle;
  logic            [   NumPorts-1:0] m_included;
  logic            [   NumPorts-1:0] m_echoed;
  logic            [   NumPorts-1:0] m_dropped;
  longint unsigned                   m_echo_cycle;
  longint unsigned                   m_request_cycle;
  bit                                m_cmd_seen;
  elt_step_cmd_t                     m_cmd;
  bit                                m_refuse_next;
  longint unsigned                   echo_at          [NumPorts];
  bit                                echo_armed       [NumPorts];

  bit                                model_live;
  // Exact slew timing, a test of its own while the design differs by a few cycles
  bit                                text_timing;

  // Exact addend: base + base x word / (2^16 x 10^6)
  task automatic check_addend(input wide_t base, input wide_t word, input wide_t addend);
    wide_t  scaled_error;
    longint scaled_narrow;
    real    error;
    // Above the addend range the rate unit saturates
    if (base * RateDenominator + base * word > AddendMax * RateDenominator) begin
      check(addend == AddendMax, "addend not saturated");
      addend_saturated++;
      return;
    end
    scaled_error  = (addend - base) * RateDenominator - base * word;
    scaled_narrow = longint'(scaled_error);
    error         = real'(scaled_narrow) / 65_536_000_000.0;
    if (error < 0.0) begin
      error = -error;
    end
    if (error > worst_addend_error) begin
      worst_addend_error = error;
    end
    addend_words++;
    check(abs_wide(scaled_error) <= RateDenominator, $sformatf(
          "addend %h off by %f LSB (base %h word %0d)", addend, error, base, word));
  endtask

  function automatic bit saturates(input wide_t base, input wide_t word);
    return base * RateDenominator + base * word > AddendMax * RateDenominator;
  endfunction

  function automatic bit addend_near(input wide_t base, input wide_t word, input wide_t addend);
    if (saturates(base, word)) begin
      return addend == AddendMax;
    end
    return abs_wide((addend - base) * RateDenominator - base * word) <= RateDenominator;
  endfunction

  function automatic wide_t ramp_next(input wide_t from, input wide_t to);
    wide_t high;
    wide_t target;
    high   = floor_div(from, RampStep);
    target = floor_div(to, RampStep);
    if (high < target) begin
      high++;
    end else if (high > target) begin
      high--;
    end
    return high * RampStep + (to - target * RampStep);
  endfunction

  // A new addend is the next word of the ramp, or a later one when the steps
  // between leave the saturated addend unchanged
  task automatic check_ramp_step(input wide_t addend, output int unsigned steps);
    wide_t word;
    wide_t previous;
    word  = m_ramp;
    steps = 0;
    for (int unsigned k = 0; k < 4096; k++) begin
      previous = word;
      word = ramp_next(word, m_word);
      steps++;
      if (addend_near(m_base, word, addend) || word == m_word || !saturates(m_base, word)) begin
        break;
      end
    end
    check_addend(m_base, word, addend);
    lead_current = 0;
    if (word != m_word && !saturates(m_base, word)) begin
      lead_current = (m_word > previous) ? RampLead : -RampLead;
    end
    m_ramp = word;
    m_ramp_steps++;
  endtask

  // With the rate unit idle the first step and the slew start come a fixed
  // number of cycles after the write, so they must match between loads
  task automatic check_idle_delay(input string what, input longint unsigned delay,
                                  inout int first);
    if (first < 0) begin
      first = int'(delay);
      $display("tb_phc: %s %0d cycles after the load", what, delay);
    end
    check(delay == first, $sformatf("%s %0d cycles after an idle load, %0d before", what, delay,
                                    first));
  endtask

  task automatic check_idle_slew(input longint unsigned delay, input longint unsigned ready);
    check(ready <= RateLimitCycles, $sformatf("slew extra ready %0d cycles after an idle load",
                                              ready));
    check_idle_delay("idle slew start", delay, m_idle_slew_start);
  endtask

  // The slew job may come after the step that is being computed, so the two
  // intervals after a slew between steps together hold exactly one job
  task automatic check_slew_between(input longint unsigned interval);
    if (m_slew_gap == 0) begin
      m_slew_gap = interval;
      return;
    end
    if (text_timing) begin
      check(m_slew_gap + interval == 2 * RampCycles + SlewJobCycles, $sformatf(
            "ramp steps %0d and %0d cycles apart with a slew between", m_slew_gap, interval));
    end else begin
      check(m_slew_gap + interval <= 2 * RampCycles + RateLimitCycles, $sformatf(
            "ramp steps %0d and %0d cycles apart with a slew between", m_slew_gap, interval));
    end
    m_slew_between = 1'b0;
    m_ramp_jobs    = 0;
    m_slew_gap     = 0;
  endtask

  // The ports lose a slew's extra once 256 extras or fewer remain in time
  function automatic bit slew_told(input wide_t left, input wide_t step);
    return left < FracScale && ((step >>> 24) != 0 || (left >>> 8) <= step);
  endfunction

  function automatic wide_t wrap_offset(input wide_t value);
    if (value >= WrapSpan / 2) begin
      return value - WrapSpan;
    end else if (value <= -WrapSpan / 2) begin
      return value + WrapSpan;
    end
    return value;
  endfunction

  // Extras time will take of a slew: as many as the ports had, or up to its
  // offset after the end rule took the extra from the ports
  function automatic int segment_extras(input segment_t segment);
    wide_t step;
    wide_t count;
    step  = abs_wide(segment.value);
    count = (abs_wide(segment.total) + step - 1) / step;
    if (!segment.natural && count > segment.had) begin
      count = segment.had;
    end
    return int'(count);
  endfunction

  // Extras time takes after this cycle until it has taken the last of every
  // slew, or a large number while an extra is computed or with the ports
  function automatic longint slew_cycles_left();
    segment_t last;
    if (m_slew != SlewIdle) begin
      return 1 << 30;
    end
    if (m_segments.size() == 0) begin
      return 0;
    end
    last = m_segments[m_segments.size()-1];
    return longint'(last.given_cycle + SlewLeadCycles) + segment_extras(last) - 1 -
        longint'(cycle);
  endfunction

  // Extras time takes after this cycle until it has finished the oldest slew
  function automatic int head_cycles_left();
    segment_t head;
    head = m_segments[0];
    return int'(longint'(head.given_cycle + SlewLeadCycles) + segment_extras(head) - 1 -
                longint'(cycle));
  endfunction

  function automatic segment_t new_segment(input wide_t value, input wide_t offset,
                                           input wide_t total, input wide_t base,
                                           input longint unsigned written,
                                           input longint unsigned deadline, input bit replacing);
    segment_t segment;
    segment.value       = value;
    segment.left        = offset;
    segment.total       = total;
    segment.sum         = 0;
    segment.base        = base;
    segment.had         = 1;
    segment.lingered    = 0;
    segment.taken       = 0;
    segment.ended       = 1'b0;
    segment.natural     = 1'b0;
    segment.replacing   = replacing;
    segment.write_cycle = written;
    segment.given_cycle = cycle;
    segment.end_cycle   = 0;
    segment.deadline    = deadline;
    if (base > slew_base_max) begin
      slew_base_max = base;
    end
    return segment;
  endfunction

  // A write takes the extra from the ports, and time takes it as many times
  // as they had it
  function automatic void end_given();
    segment_t given;
    given           = m_segments[m_segments.size()-1];
    given.ended     = 1'b1;
    given.end_cycle = cycle;
    m_segments[m_segments.size()-1] = given;
    m_linger = ReplaceTail;
    m_end_cycles.push_back(cycle);
  endfunction

  function automatic bit partial_of(input wide_t part, input wide_t whole);
    return part != 0 && (part < 0) == (whole < 0) && abs_wide(part) < abs_wide(whole);
  endfunction

  // Port extra read the given number of cycles ago, zero before the first read
  function automatic wide_t port_extra_back(input int unsigned back);
    if (cycle < direct_start + back) begin
      return 0;
    end
    return port_history[(cycle-back)%HistoryDepth];
  endfunction

  // Time's slew part must be the ports' extra of 256 reads before. The bench
  // reads rate_offset a cycle late, so time_next shows each extra 257 cycles
  // after rate_offset does, the lead and one fixed cycle of pipeline. A
  // slew's last extra may be taken in part, in the ports' last cycle with it
  // or, below 256, in the cycle after.
  task automatic check_direct(input wide_t time_part, input wide_t port_part);
    wide_t lead;
    wide_t following;
    wide_t previous;
    port_history[cycle%HistoryDepth] = port_part;
    ports_sum = ports_sum + port_part;
    time_sum  = time_sum + time_part;
    lead      = port_extra_back(SlewLeadCycles);
    following = port_extra_back(SlewLeadCycles - 1);
    previous  = port_extra_back(SlewLeadCycles + 1);
    if (time_part != 0) begin
      last_time_extra = cycle;
      direct_extras++;
    end
    if (time_part == lead) begin
      passed++;
    end else if (lead != 0 && following == 0 && partial_of(time_part, lead)) begin
      direct_partials++;
      passed++;
    end else if (lead == 0 && previous != 0 && partial_of(time_part, previous) &&
                 abs_wide(time_part) < 256) begin
      direct_partials++;
      passed++;
    end else if (time_part == 0) begin
      direct_missed++;
      direct_missed_sum = direct_missed_sum + abs_wide(lead);
      check(1'b0, $sformatf(
            "time took no slew extra, but the ports had %0d at cycle %0d: a slew was dropped", lead,
            cycle - SlewLeadCycles));
    end else begin
      check(1'b0, $sformatf("time took slew extra %0d, the ports had %0d at cycle %0d", time_part,
                            lead, cycle - SlewLeadCycles));
    end
  endtask

  // One cycle of model update and checks, called just after the falling edge
  task automatic monitor();
    wide_t observed_next;
    wide_t observed_now;
    wide_t time_part;
    wide_t port_part;
    wide_t extra;
    wide_t unstepped;
    wide_t expected_next;
    wide_t expected_rate;
    wide_t exact_floor;
    wide_t ahead;
    longint unsigned busy_limit;
    wide_t old_sec;
    wide_t new_sec;
    bit    hit;
    bit    slew_busy;
    segment_t given;
    segment_t head;

    observed_next = linear(time_next);
    observed_now  = linear(time_now);

    check(time_now.ns < NsPerSec && time_next.ns < NsPerSec, "ns out of range");

    if (model_live) begin

      // Ports' extra from rate_offset and time's slew part from time_next,
      // with a step taken out in the cycle it applies
      port_part = wide_t'(prev_rate_offset) - wide_t'(applied_addend) + applied_base - lead_applied;
      time_part = wrap_offset(observed_next - prev_observed_next - wide_t'(applied_addend));
      if (m_armed && abs_wide(wrap_offset(time_part - m_step)) < abs_wide(time_part)) begin
        time_part = wrap_offset(time_part - m_step);
      end
      if (direct_ready) begin
        check_direct(time_part, port_part);
      end else begin
        direct_start = cycle;
        port_history[cycle%HistoryDepth] = port_part;
        direct_ready = 1'b1;
      end
      if (trace_on) begin
        trace_ports.push_back(port_part);
        trace_time.push_back(time_part);
        trace_active.push_back(slew_active);
      end

      // rate_offset of the last cycle is its whole addend minus the base, plus
      // the ramp's lead and the extra of the slew that the ports have
      expected_rate = wide_t'(applied_addend) - applied_base + lead_applied;

      // The ports keep the extra until a write ends it or the end rule takes it
      if (m_slew == SlewGiven) begin
        given = m_segments[m_segments.size()-1];
        if (slew_told(given.left, abs_wide(given.value))) begin
          given.ended     = 1'b1;
          given.natural   = 1'b1;
          given.end_cycle = cycle;
          m_slew          = SlewIdle;
          natural_ends++;
        end else begin
          expected_rate = expected_rate + given.value;
          given.had++;
        end
        m_segments[m_segments.size()-1] = given;
      end else if (m_linger > 0) begin
        // An extra a write ended may show for a few cycles, and time takes
        // those too. Where the end rule comes first, time uses the offset up.
        given = m_segments[m_segments.size()-1];
        m_linger--;
        if (slew_told(given.left, abs_wide(given.value))) begin
          given.natural = 1'b1;
          m_linger      = 0;
          natural_ends++;
        end else if (wide_t'(prev_rate_offset) == expected_rate + given.value) begin
          expected_rate = expected_rate + given.value;
          given.had++;
          given.lingered++;
          if (given.lingered > worst_linger) begin
            worst_linger = given.lingered;
          end
        end else begin
          m_linger = 0;
        end
        m_segments[m_segments.size()-1] = given;
      end

      // A write in the cycle the old extra reached the ports ends it as a lead
      // of one cycle
      if (m_restart_window > 0) begin
        m_restart_window--;
        exact_floor = floor_div(m_restart_base * m_restart_rate, 64'd1_000_000);
        ahead = wide_t'(prev_rate_offset) - expected_rate;
        if (ahead != 0 && (ahead == m_restart_sign * exact_floor ||
                           ahead == m_restart_sign * (exact_floor - 1))) begin
          m_segments.push_back(new_segment(ahead, m_restart_offset, m_restart_total,
                                           m_restart_base, m_restart_cycle, m_restart_deadline,
                                           m_restart_replacing));
          end_given();
          expected_rate    = expected_rate + ahead;
          m_restart_window = 0;
          m_restart_due    = 1'b0;
          slew_collisions++;
        end else if (m_restart_window == 0 && m_restart_due) begin
          check(1'b0, $sformatf(
                "the ports never had the extra of the slew written at cycle %0d, due at %0d",
                m_restart_cycle, m_restart_cycle + SlewGiveCycles));
          m_restart_due = 1'b0;
        end
      end

      // A new extra for the ports, once no ended one can still show
      if (m_slew == SlewWait && m_linger == 0 && m_restart_window == 0) begin
        exact_floor = floor_div(m_slew_base * m_slew_rate, 64'd1_000_000);
        ahead = wide_t'(prev_rate_offset) - expected_rate;
        if (ahead != 0 && (ahead == m_slew_sign * exact_floor ||
                           ahead == m_slew_sign * (exact_floor - 1))) begin
          m_segments.push_back(new_segment(ahead, m_slew_offset, m_slew_total, m_slew_base,
                                           m_slew_cycle, m_slew_deadline, m_slew_replacing));
          m_slew        = SlewGiven;
          expected_rate = expected_rate + ahead;
          if (m_slew_timed) begin
            check(cycle == m_slew_ports_cycle + PortViewLag, $sformatf(
                  "slew extra with the ports %0d cycles after its write at cycle %0d, expected %0d",
                  cycle - PortViewLag - m_slew_cycle, m_slew_cycle, SlewGiveCycles));
            slews_timed++;
          end
          check(cycle + SlewLeadCycles <= m_slew_deadline, $sformatf(
                "slew extra ready %0d cycles after its write at cycle %0d", cycle - m_slew_cycle,
                m_slew_cycle));
          if (m_slew_idle) begin
            check_idle_slew(cycle + SlewLeadCycles - m_slew_cycle, cycle - m_slew_cycle);
            if (m_idle_ready < 0) begin
              m_idle_ready = int'(cycle - m_slew_cycle);
            end
          end
        end
      end
      if (m_slew == SlewWait && m_slew_timed && cycle >= m_slew_ports_cycle + PortViewLag) begin
        check(1'b0, $sformatf(
              "slew extra of the write at cycle %0d not with the ports %0d cycles after it",
              m_slew_cycle, SlewGiveCycles));
        m_slew_timed = 1'b0;
      end
      if (m_slew == SlewWait && !m_slew_late && cycle + SlewLeadCycles > m_slew_deadline) begin
        check(1'b0, $sformatf(
              "slew of %0d ns written at cycle %0d not with the ports %0d cycles before its limit",
              m_slew_total / FracScale, m_slew_cycle, SlewLeadCycles));
        m_slew_late = 1'b1;
      end
      if (expected_rate > RateMax) begin
        expected_rate = RateMax;
      end else if (expected_rate < -RateMax - 1) begin
        expected_rate = -RateMax - 1;
      end
      check(wide_t'(prev_rate_offset) == expected_rate, $sformatf(
            "rate_offset %0d, expected %0d", prev_rate_offset, expected_rate));
      check(rate_change == (rate_offset != prev_rate_offset), "rate_change");

      // Time takes the ports' extras 256 cycles after they had them, oldest
      // slew first, and after the end rule until the offset is used up
      extra = 0;
      if (m_segments.size() != 0) begin
        head = m_segments[0];
        if (cycle >= head.given_cycle + SlewLeadCycles) begin
          if (head.taken == 0) begin
            m_start_delay = cycle - head.write_cycle;
            check(cycle == head.given_cycle + SlewLeadCycles, $sformatf(
                  "slew extra of cycle %0d reached time %0d cycles after the ports had it",
                  head.given_cycle, cycle - head.given_cycle));
            check(cycle <= head.deadline, $sformatf(
                  "slew of %0d ns reached time %0d cycles after its write at cycle %0d, limit %0d",
                  head.total / FracScale, m_start_delay, head.write_cycle,
                  head.deadline - head.write_cycle));
            if (head.deadline - head.write_cycle == SlewStartCycles) begin
              if (m_start_delay > worst_start) begin
                worst_start = m_start_delay;
              end
            end else if (cycle + SlewStartCycles + SlewJobCycles - head.deadline >
                         worst_start_relaxed) begin
              worst_start_relaxed = cycle + SlewStartCycles + SlewJobCycles - head.deadline;
            end
            if (head.replacing && m_start_delay > worst_replace_start) begin
              worst_replace_start = m_start_delay;
            end
          end
          extra      = wide_t'(head.value < 0 ? -1 : 1) *
              ((head.left < abs_wide(head.value)) ? head.left : abs_wide(head.value));
          head.left  = head.left - abs_wide(extra);
          head.sum   = head.sum + extra;
          head.taken++;
          check(abs_wide(extra) * 1_000_000 <= head.base * 500, "slew above 500 ppm");
          if (head.left == 0 || (head.ended && !head.natural && head.taken == head.had)) begin
            if (head.left == 0) begin
              check(head.sum == head.total, $sformatf("slew total %0d, written %0d", head.sum,
                                                      head.total));
              slews_done++;
            end
            if (head.natural) begin
              check(head.left == 0 && cycle <= head.end_cycle + SlewLeadCycles, $sformatf(
                    "slew ended by the rule %0d cycles after the ports lost its extra, %0d left",
                    cycle - head.end_cycle, head.left));
            end
            m_last_had      = head.had;
            m_last_taken    = head.taken;
            m_last_lingered = head.lingered;
            m_last_used_up  = head.left == 0;
            m_last_natural  = head.natural;
            void'(m_segments.pop_front());
          end else begin
            m_segments[0] = head;
          end
        end
      end
      if (abs_wide(time_part) * 1_000_000 > slew_base_max * 500) begin
        check(1'b0, $sformatf("time advanced %0d over its addend, above 500 ppm", time_part));
      end

      // Chains
      if (m_segments.size() > longest_chain) begin
        longest_chain = m_segments.size();
      end
      while (m_end_cycles.size() != 0 && cycle - m_end_cycles[0] >= SlewLeadCycles) begin
        void'(m_end_cycles.pop_front());
      end
      if (m_end_cycles.size() > most_ended_in_lead) begin
        most_ended_in_lead = m_end_cycles.size();
      end

      // Slew active until time has taken the last extra of every slew
      slew_busy = m_slew != SlewIdle || m_segments.size() != 0;
      if (slew_busy != m_slew_busy) begin
        m_slew_busy    = slew_busy;
        m_busy_cycle   = cycle;
        m_active_track = 1'b1;
      end
      if (slew_active == m_slew_busy) begin
        if (m_active_track && m_slew_busy && cycle - m_busy_cycle > worst_active_rise) begin
          worst_active_rise = int'(cycle - m_busy_cycle);
        end else if (m_active_track && !m_slew_busy &&
                     cycle - m_busy_cycle > worst_active_fall) begin
          worst_active_fall = int'(cycle - m_busy_cycle);
        end
        m_active_track = 1'b0;
      end else if (m_slew_busy && slew_cycles_left() <= ActiveLatency) begin
        // Time shows the last extras a few cycles after the PHC took them
        if (slew_cycles_left() > worst_active_early) begin
          worst_active_early = int'(slew_cycles_left());
        end
      end else begin
        check(m_active_track && cycle - m_busy_cycle <= ActiveLatency, $sformatf(
              "slew_active %0b %0d cycles after the model's slews became %s, %0d extras to come",
              slew_active, cycle - m_busy_cycle, m_slew_busy ? "active" : "idle",
              slew_cycles_left()));
      end
      if (slew_active && m_segments.size() != 0 && extra == 0) begin
        active_quiet++;
        if (active_quiet > worst_active_quiet) begin
          worst_active_quiet = active_quiet;
        end
      end else begin
        active_quiet = 0;
      end
      // Time
      unstepped     = m_next + wide_t'(applied_addend) + extra;
      expected_next = unstepped;
      hit           = 1'b0;
      if (m_armed && unstepped >= m_target) begin
        expected_next = unstepped + m_step;
        m_armed       = 1'b0;
        hit           = 1'b1;
        old_sec       = unstepped / SecScale;
        new_sec       = expected_next / SecScale;
        m_bump_offset = new_sec - old_sec;
        if (old_sec != m_next / SecScale) begin
          steps_unstepped_rollover++;
        end
        if (new_sec != (m_target + m_step) / SecScale) begin
          steps_stepped_rollover++;
        end
      end
      if (expected_next >= WrapSpan) begin
        expected_next = expected_next - WrapSpan;
      end
      m_now  = m_next;
      m_next = expected_next;
      if (m_epoch_bump) begin
        m_epoch         = m_epoch + 1'b1;
        m_prev_offset   = m_bump_offset;
        m_applied       = 1'b1;
        m_applied_cycle = cycle;
        steps_applied++;
      end
      m_epoch_bump = hit;

      // Rollover phase
      if (!hit && !m_epoch_bump && (m_next / SecScale) == (m_now / SecScale) + 1) begin
        wide_t to_second;
        to_second = (NsPerSecWide - (m_now % SecScale) / FracScale);
        rollovers++;
        if (to_second < 256) begin
          rollover_phase_seen[to_second] = 1'b1;
        end
      end

      if (observed_next == m_next) begin
        passed++;
      end else begin
        check(1'b0, $sformatf("time_next %0d.%09d.%08h, model %0d.%09d.%08h, %0d apart",
                              time_next.sec, time_next.ns, time_next.frac, m_next / SecScale,
                              (m_next % SecScale) / FracScale, m_next % FracScale,
                              wrap_offset(observed_next - m_next)));
        // Follow the unit from here, so that later cycles are judged on their own
        m_next = observed_next;
      end
      check(observed_now == m_now, "time_now");
      check(epoch == m_epoch, "epoch");
      check(prev_sec_offset == SecWidth'(m_prev_offset), "prev_sec_offset");
      check(observed_next >= observed_now || m_epoch_bump ||
                observed_now - observed_next > WrapSpan / 2, "time went backwards");

      // Step status
      check(step_refused == m_refuse_next, "step_refused");
      if (m_refuse_next) begin
        refusals++;
      end
      m_refuse_next = 1'b0;
      if (step_cmd_valid) begin
        check(m_pending && !m_cmd_seen, "unexpected step command");
        check(step_cmd == m_cmd, "step command fields");
        check(cycle - m_request_cycle <= CmdLatencyLimit, "late step command");
        m_cmd_seen = 1'b1;
        for (int p = 0; p < NumPorts; p++) begin
          echo_armed[p] = m_included[p] || ($urandom_range(1) == 0);
          echo_at[p]    = cycle + $urandom_range(1400, 1);
        end
      end
      if (m_pending) begin
        if (cycle > m_request_cycle + CmdLatencyLimit) begin
          check(m_cmd_seen, "missing step command");
        end
        // A port that leaves the included set is no longer waited for
        m_dropped = m_dropped | (m_included & ~port_included);
        if (cycle > m_request_cycle) begin
          if (!step_pending) begin
            check(m_applied && (((m_echoed | m_dropped) & m_included) == m_included),
                  "step completed early");
            check(step_done, "step_done with the fall of step_pending");
            check(cycle > m_applied_cycle && (cycle > m_echo_cycle || m_dropped != '0),
                  "step completed too soon");
            m_pending = 1'b0;
          end else if (m_applied && (m_echoed & m_included) == m_included) begin
            check(
                cycle <= ((m_applied_cycle > m_echo_cycle) ? m_applied_cycle : m_echo_cycle)
                  + DoneLatencyLimit,
                "step did not complete");
          end
        end
      end else begin
        check(!step_pending && !step_done, "step_pending without a request");
      end
    end

    // Frequency load: the first step within the rate limit, then one step
    // every RampCycles, one job later when a slew job came between. The
    // ramp ends with the word, or with no change if the addend stays.
    if (m_freq_wait) begin
      if (rate_busy) begin
        busy_limit = RateLimitCycles * (1 + m_ramp_jobs);
        if (m_slew == SlewWait || saturates(m_base, ramp_next(m_ramp, m_word))) begin
          busy_limit = cycle - m_freq_cycle;
        end
        check(cycle - m_freq_cycle <= busy_limit, "rate unit too slow");
        m_freq_idle = 0;
      end else begin
        m_freq_idle++;
      end
    end
    if (model_live && addend_current != prev_addend) begin
      int unsigned steps;
      check(m_freq_wait, "addend changed without a frequency load");
      check_ramp_step(wide_t'(addend_current), steps);
      if (m_first_step && m_idle_load && steps == 1) begin
        check(cycle - m_freq_cycle <= IdleFirstStepCycles, $sformatf(
              "first step %0d cycles after an idle load", cycle - m_freq_cycle));
        check_idle_delay("idle first step", cycle - m_freq_cycle, m_idle_first_step);
      end
      if (m_slew_between && steps == 1) begin
        check_slew_between(cycle - m_freq_cycle);
      end else if (m_first_step && m_ramp_jobs == 0) begin
        check(cycle - m_freq_cycle <= (steps - 1) * RampCycles + RateLimitCycles, $sformatf(
              "first ramp step %0d cycles after the load, %0d steps", cycle - m_freq_cycle, steps));
      end else if (m_first_step || m_ramp_jobs != 0) begin
        busy_limit = (steps - 1) * RampCycles + RateLimitCycles * (1 + m_ramp_jobs) +
            FreqApplyLimit;
        check(cycle - m_freq_cycle <= busy_limit, "addend applied late");
      end else begin
        check(cycle - m_freq_cycle == steps * RampCycles, $sformatf(
              "ramp step %0d cycles after the one before, %0d steps", cycle - m_freq_cycle, steps));
      end
      m_base_applied = m_base;
      m_freq_cycle   = cycle;
      m_first_step   = 1'b0;
      if (m_slew != SlewWait && !m_slew_between) begin
        m_ramp_jobs = 0;
      end
      m_freq_wait    = m_ramp != m_word;
      m_ramp_ended   = !m_freq_wait;
      m_ramp_end_cycle = cycle;
    end else if (m_freq_wait && m_freq_idle > FreqApplyLimit) begin
      check(addend_current == prev_addend, "addend moved");
      check(addend_near(m_base, m_word, wide_t'(addend_current)), "ramp stopped short");
      m_ramp       = m_word;
      lead_current = 0;
      m_freq_wait  = 1'b0;
    end

    // Busy through the ramp
    if (model_live && m_freq_wait && !m_first_step && !saturates(m_base, m_word) &&
        !saturates(m_base, m_ramp)) begin
      check(rate_busy, $sformatf("rate unit idle between steps, word %0d of %0d", m_ramp, m_word));
    end
    if (model_live && m_ramp_ended && !m_freq_wait && m_slew != SlewWait) begin
      if (cycle - m_ramp_end_cycle > FreqApplyLimit) begin
        check(!rate_busy, $sformatf("rate unit busy %0d cycles after the ramp ended",
                                    cycle - m_ramp_end_cycle));
        m_ramp_ended = 1'b0;
      end
    end

    lead_applied     = lead_trail;
    lead_trail       = lead_current;
    applied_addend   = prev_addend;
    applied_base     = base_trail;
    base_trail       = m_base_applied;
    prev_addend      = addend_current;
    m_rate_moved     = rate_offset != prev_rate_offset;
    prev_rate_offset = rate_offset;
    prev_observed_next = observed_next;
  endtask

  // Port models: echo the step at a random time around T
  task automatic drive_echoes();
    step_echo = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (echo_armed[p] && cycle == echo_at[p]) begin
        step_echo[p]  = 1'b1;
        echo_armed[p] = 1'b0;
        if (m_pending && m_included[p]) begin
          m_echoed[p]  = 1'b1;
          m_echo_cycle = cycle + 1;
        end
      end
    end
  endtask

  // Model and port models run once a cycle, just after the falling edge,
  // and the stimulus thread continues after them
  event cycle_done;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      monitor();
      freq_load       = 1'b0;
      step_load       = 1'b0;
      set_load        = 1'b0;
      servo_step_load = 1'b0;
      slew_load       = 1'b0;
      port_included   = 4'($urandom);
      drive_echoes();
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic ticks(input int unsigned count);
    repeat (count) tick();
  endtask

  // Stimulus
  task automatic load_freq(input wide_t base, input wide_t word);
    m_idle_load  = !rate_busy && !m_freq_wait && m_slew != SlewWait;
    // A frequency load while the slew extra is being computed restarts that
    // computation, so the slew is timed from here with one computation more.
    // The restarted job comes after the first step and holds the next one.
    // Once the computation of an idle write has ended the extra stays as
    // computed, and reaches the ports on time.
    if (m_slew == SlewWait) begin
      if (m_slew_timed && cycle >= m_slew_computed_cycle) begin
        freq_kept++;
      end else begin
        m_slew_deadline = cycle + SlewStartCycles + SlewJobCycles;
        m_ramp_jobs++;
        m_slew_base  = base;
        m_slew_timed = 1'b0;
        m_slew_idle  = 1'b0;
        freq_restarts++;
      end
    end
    m_ramp_ended = 1'b0;
    m_slew_between = 1'b0;
    m_slew_gap   = 0;
    addend_base  = AddendWidth'(base);
    freq_adj     = FreqWidth'(word);
    freq_load    = 1'b1;
    m_base       = base;
    m_word       = word;
    m_freq_wait  = 1'b1;
    m_freq_cycle = cycle;
    m_freq_idle  = 0;
    m_first_step = 1'b1;
  endtask

  task automatic settle_freq();
    tick();
    while (m_freq_wait) begin
      tick();
    end
    ticks(4);
  endtask

  // A step request in this cycle, checked against the model
  task automatic request(input request_e kind, input wide_t sec, input wide_t ns,
                         input logic [NumPorts-1:0] included);
    wide_t now_ns;
    wide_t step_ns;
    wide_t target_ns;
    wide_t add_ns;
    wide_t stepped_sec;

    unique case (kind)
      ReqStep: begin
        step_value.sec = SecWidth'(sec);
        step_value.ns  = NsWidth'(ns);
        step_load      = 1'b1;
      end
      ReqSet: begin
        set_sec  = SecWidth'(sec);
        set_ns   = NsWidth'(ns);
        set_load = 1'b1;
      end
      default: begin
        servo_step.sec  = SecWidth'(sec);
        servo_step.ns   = NsWidth'(ns);
        servo_step_load = 1'b1;
      end
    endcase
    port_included = included;

    if (m_pending) begin
      m_refuse_next = 1'b1;
      return;
    end

    now_ns    = m_now / FracScale;
    target_ns = now_ns + LeadNs;
    if (kind == ReqSet) begin
      step_ns = sec * NsPerSecWide + ns - now_ns;
    end else begin
      step_ns = sec * NsPerSecWide + ns;
    end
    add_ns          = ((step_ns % AddSpan) + AddSpan) % AddSpan;
    stepped_sec     = (target_ns + step_ns) / NsPerSecWide;

    m_pending       = 1'b1;
    m_armed         = 1'b1;
    m_applied       = 1'b0;
    m_target        = target_ns * FracScale;
    m_step          = step_ns * FracScale;
    m_included      = included;
    m_echoed        = '0;
    m_dropped       = '0;
    m_echo_cycle    = 0;
    m_request_cycle = cycle;
    m_cmd_seen      = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      echo_armed[p] = 1'b0;
    end

    m_cmd.apply_sec    = LowSecWidth'(target_ns / NsPerSecWide);
    m_cmd.apply_ns     = NsWidth'(target_ns % NsPerSecWide);
    m_cmd.add_sec      = LowSecWidth'(add_ns / NsPerSecWide);
    m_cmd.add_ns       = NsWidth'(add_ns % NsPerSecWide);
    m_cmd.new_epoch    = m_epoch + 1'b1;
    m_cmd.new_high_sec = HighSecWidth'(stepped_sec >> LowSecWidth);
  endtask

  // Ticks while the condition holds, and fails after the given cycles
  `define WAIT_WHILE(CONDITION, LIMIT, MESSAGE) \
    for (int unsigned guard = 0; CONDITION; guard++) begin \
      if (guard == (LIMIT)) begin \
        check(1'b0, MESSAGE); \
        return; \
      end \
      tick(); \
    end

  task automatic wait_step_done();
    `WAIT_WHILE(m_pending, 4000, "step never completed")
    tick();
  endtask

  // Signed step of sec seconds and ns nanoseconds, as the step format holds it
  function automatic wide_t step_sec_of(input wide_t total_ns);
    return floor_div(total_ns, NsPerSecWide);
  endfunction

  function automatic wide_t step_ns_of(input wide_t total_ns);
    return total_ns - floor_div(total_ns, NsPerSecWide) * NsPerSecWide;
  endfunction

  task automatic step_by(input request_e kind, input wide_t total_ns,
                         input logic [NumPorts-1:0] included);
    request(kind, step_sec_of(total_ns), step_ns_of(total_ns), included);
    tick();
  endtask

  task automatic set_time(input wide_t sec, input wide_t ns);
    request(ReqSet, sec, ns, '0);
    tick();
    wait_step_done();
  endtask

  // A SLEW_OFFSET write. The slew starts at once, and the ports lose the
  // extra of the slew before, which time then takes as often as they had it.
  task automatic load_slew(input wide_t offset_ns, input int unsigned rate);
    wide_t clamped;
    bit    restart;
    bit    rate_idle;
    slew_offset = 32'(offset_ns);
    slew_rate   = 10'(rate);
    slew_load   = 1'b1;
    clamped     = (rate == 0) ? 1 : ((rate > 500) ? 500 : rate);
    restart     = m_slew == SlewWait;
    // The model sees the extra two cycles after the ports, so an extra still
    // awaited may already be with them
    rate_idle   = !rate_busy && !m_freq_wait &&
        (m_slew != SlewWait || (m_slew_timed && cycle >= m_slew_ports_cycle));
    m_slew_replacing = m_slew != SlewIdle || m_segments.size() != 0;
    m_slew_idle = !rate_busy && !m_freq_wait && m_slew == SlewIdle && m_segments.size() == 0;
    slew_writes++;
    m_write_cycle = cycle;

    // Slew job during a ramp. Each write in one ramp may hold the steps
    // back by one more computation.
    if (m_freq_wait) begin
      m_ramp_jobs++;
      if (restart || m_slew_between) begin
        m_slew_between = 1'b0;
        m_slew_gap     = 0;
      end else begin
        // Mid-way between two steps the slew job holds the next one back
        m_slew_between = !m_first_step && offset_ns != 0 &&
            cycle - m_freq_cycle >= 8 && cycle - m_freq_cycle + 8 <= RampCycles;
      end
    end

    if (m_slew == SlewGiven) begin
      if (cycle >= m_segments[m_segments.size()-1].given_cycle + SlewLeadCycles) begin
        stops_from_run++;
      end else begin
        stops_from_lead++;
      end
      stops_by_zero += (offset_ns == 0);
      end_given();
    end else if (restart) begin
      slew_restarts++;
      // Before the ports have a timed extra the write restarts its
      // computation and they never get it. From then on it ends a slew they
      // had for a cycle or two.
      m_restart_due       = m_slew_timed && cycle >= m_slew_ports_cycle;
      m_restart_window    = (m_slew_timed && !m_restart_due) ? 0 : 2;
      m_restart_base      = m_slew_base;
      m_restart_sign      = m_slew_sign;
      m_restart_rate      = m_slew_rate;
      m_restart_offset    = m_slew_offset;
      m_restart_total     = m_slew_total;
      m_restart_cycle     = m_slew_cycle;
      m_restart_deadline  = m_slew_deadline;
      m_restart_replacing = m_slew_replacing;
      m_cancel_cycle      = cycle;
    end
    if (m_segments.size() != 0 && m_segments[m_segments.size()-1].natural) begin
      stops_in_tail++;
    end

    if (offset_ns == 0) begin
      m_slew = SlewIdle;
    end else begin
      m_slew          = SlewWait;
      m_slew_sign     = (offset_ns < 0) ? -1 : 1;
      m_slew_offset   = abs_wide(offset_ns) * FracScale;
      m_slew_total    = offset_ns * FracScale;
      m_slew_rate     = clamped;
      m_slew_cycle    = cycle;
      m_slew_late     = 1'b0;
      m_slew_deadline = cycle + SlewStartCycles + (m_freq_wait ? SlewJobCycles : 0);
      m_slew_in_ramp  = m_freq_wait;
      m_slew_base     = m_base;
      m_slew_timed    = rate_idle;
      m_slew_computed_cycle = cycle + SlewComputeCycles;
      m_slew_ports_cycle    = cycle + SlewGiveCycles;
    end
  endtask

  // Time takes the extra of the latest slew
  function automatic bit slew_at_time();
    return m_slew == SlewGiven && m_segments[m_segments.size()-1].taken != 0;
  endfunction

  // A slew that a write or the end rule took from the ports is still with time
  function automatic bit ended_slew_left();
    return m_segments.size() != 0 && m_segments[0].ended;
  endfunction

  task automatic wait_slew_run(input int unsigned extra_cycles);
    `WAIT_WHILE(!slew_at_time(), 2000, "slew never reached time")
    ticks(extra_cycles);
  endtask

  task automatic wait_slew_done();
    tick();
    `WAIT_WHILE(m_slew != SlewIdle || m_segments.size() != 0 || slew_active, 200_000,
                "slew never finished")
    ticks(4);
  endtask

  task automatic wait_slew_announce();
    `WAIT_WHILE(m_slew != SlewGiven, 1000, "slew extra never reached the ports")
  endtask

  task automatic wait_ended_done();
    `WAIT_WHILE(ended_slew_left(), 2000, "time never finished an ended slew")
  endtask

  // Until the end rule takes the extra from the ports, then a few cycles more
  task automatic wait_slew_told(input int unsigned extra_cycles);
    `WAIT_WHILE(m_slew == SlewWait, 2000, "slew extra never reached the ports")
    `WAIT_WHILE(m_slew == SlewGiven, 400_000, "the ports never lost the slew extra")
    ticks(extra_cycles);
  endtask

  // A SLEW_RATE write alone, which no slew takes
  task automatic write_slew_rate(input int unsigned rate);
    slew_rate = 10'(rate);
  endtask

  function automatic wide_t random_word(input bit full_range);
    if (full_range) begin
      return wide_t'($signed(27'($urandom)));
    end
    return wide_t'($signed(32'($urandom_range(131_072_000)))) - 65_536_000;
  endfunction

  // Nominal base most of the time, otherwise any base that leaves room for the word
  function automatic wide_t random_base();
    if ($urandom_range(2) != 0) begin
      return wide_t'(CoreAddendNominal);
    end
    return wide_t'({8'($urandom_range(250, 1)), 32'($urandom)});
  endfunction

  // Tests
  task automatic test_addend_accuracy();
    wide_t bases[8];
    wide_t words[6];
    bases = '{
        40'h02_C71C71C7,
        40'h02_8F5C28F6,
        40'h01_00000000,
        40'h08_00000000,
        40'hC8_1F7CED91,
        40'hFF_00000000,
        40'hFF_F0000000,
        40'h00_40000000
    };
    words = '{64'sd67108863, -64'sd67108864, 64'sd65536000, -64'sd65536000, 64'sd1, -64'sd1};
    foreach (bases[b]) begin
      foreach (words[w]) begin
        load_freq(bases[b], words[w]);
        settle_freq();
      end
      repeat (200) begin
        load_freq(bases[b], random_word($urandom_range(4) == 0));
        settle_freq();
      end
    end
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
  endtask

  // Ramp at the register bounds: 0 to 900 ppm (0x3840000) is 28 steps, each
  // 79 cycles after the one before, and the first brings the low bits
  task automatic test_ramp();
    int unsigned steps;
    longint unsigned started;

    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
    steps = m_ramp_steps;
    load_freq(wide_t'(CoreAddendNominal), 64'sd58_982_400);
    started = cycle;
    settle_freq();
    check(m_ramp_steps - steps == 28, $sformatf("900 ppm in %0d steps", m_ramp_steps - steps));
    check(m_freq_cycle - started <= RateLimitCycles + FreqApplyLimit + 27 * RampCycles,
          "900 ppm ramp too long");

    // Down to the other bound, so every trim leads by the full lead
    steps = m_ramp_steps;
    load_freq(wide_t'(CoreAddendNominal), -64'sd58_982_400);
    settle_freq();
    check(m_ramp_steps - steps == 57, $sformatf("1,800 ppm in %0d steps", m_ramp_steps - steps));

    // One step either way for 2^21
    steps = m_ramp_steps;
    load_freq(wide_t'(CoreAddendNominal), -64'sd58_982_400 + RampStep);
    settle_freq();
    load_freq(wide_t'(CoreAddendNominal), -64'sd58_982_400);
    settle_freq();
    check(m_ramp_steps - steps == 2, "a step of 2^21 not taken at once");

    // Bits 26:21 compare as signed numbers across zero
    load_freq(wide_t'(CoreAddendNominal), -RampStep + 100_000);
    settle_freq();
    steps = m_ramp_steps;
    load_freq(wide_t'(CoreAddendNominal), RampStep + 1_000_000);
    settle_freq();
    check(m_ramp_steps - steps == 2, $sformatf("-1 to 1 in bits 26:21 in %0d steps",
                                               m_ramp_steps - steps));
    load_freq(wide_t'(CoreAddendNominal), 64'sd58_982_400);
    settle_freq();
    steps = m_ramp_steps;
    load_freq(wide_t'(CoreAddendNominal), -64'sd1_000_000);
    settle_freq();
    check(m_ramp_steps - steps == 29, $sformatf("28 to -1 in bits 26:21 in %0d steps",
                                                m_ramp_steps - steps));

    // Turned half way, then a new base under the ramp
    load_freq(wide_t'(CoreAddendNominal), 64'sd58_982_400);
    ticks(10 * RampCycles + 40);
    load_freq(wide_t'(CoreAddendNominal), -64'sd20_000_000);
    ticks(3 * RampCycles);
    load_freq(64'sh02_C71A_9FBF, -64'sd20_000_000);
    settle_freq();
    check(m_ramp == -64'sd20_000_000, "ramp did not reach the word");

    // A slew job between two steps
    load_freq(wide_t'(CoreAddendNominal), 64'sd30_000_000);
    ticks(5 * RampCycles + 20);
    load_slew(3, 500);
    settle_freq();
    wait_slew_done();

    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
  endtask

  task automatic test_rollover_phases();
    repeat (120) begin
      wide_t word;
      wide_t gap;
      word = random_word(1'b0);
      load_freq(random_base(), word);
      settle_freq();
      gap = $urandom_range(600);
      set_time(StartSec + $urandom_range(1000), NsPerSecWide - LeadNs - gap);
      ticks(gap / 2 + 40);
    end
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
  endtask

  // Time written just below the 48-bit seconds' wrap, then run across it
  task automatic test_sec_wrap();
    int unsigned guard;
    set_time((wide_t'(1) << SecWidth) - 1, NsPerSecWide - 10_000);
    check(time_now.sec == '1, "seconds not at the top after the time write");
    guard = 0;
    while (time_now.sec != '0 && guard < 10_000) begin
      tick();
      guard++;
    end
    check(time_now.sec == '0 && time_now.ns < 3, $sformatf(
          "time %0d.%09d after the seconds' wrap", time_now.sec, time_now.ns));
    ticks(100);
    check(time_now.sec == '0, "seconds left zero after the wrap");
    set_time(StartSec, 0);
  endtask

  task automatic test_steps();
    wide_t now_ns;
    wide_t target_ns;
    wide_t wanted;

    // Positive, negative with ns borrow, seconds going down, half-second back
    step_by(ReqStep, 64'sd5_000_000_123, 4'b0101);
    wait_step_done();
    set_time(StartSec + 10, 300);
    step_by(ReqStep, -64'sd1_000, 4'b0000);
    wait_step_done();
    step_by(ReqStep, -64'sd3_000_000_000, 4'b1111);
    wait_step_done();
    step_by(ReqStep, -64'sd500_000_000, 4'b0010);
    wait_step_done();
    step_by(ReqServo, 64'sd123_456, 4'b1000);
    wait_step_done();
    step_by(ReqServo, -64'sd7_999_999_999, 4'b0110);
    wait_step_done();

    // Stepped time landing just before a second, so the stepped time rolls over at T
    repeat (150) begin
      load_freq(random_base(), random_word(1'b0));
      settle_freq();
      now_ns    = m_now / FracScale;
      target_ns = now_ns + LeadNs;
      wanted    = (target_ns / NsPerSecWide + $urandom_range(20)) * NsPerSecWide;
      wanted    = wanted - (($urandom_range(1) == 0) ? $urandom_range(3) : $urandom_range(300));
      if ($urandom_range(1) == 0) begin
        wanted = wanted - 64'sd5_000_000_000;
      end
      step_by(ReqStep, wanted - target_ns, 4'($urandom));
      wait_step_done();
    end

    // T just before or at a second. With a 1 ns addend time takes every ns,
    // so T lands exactly on the second and the cycle reaching T rolls over.
    load_freq(64'sh01_0000_0000, 0);
    settle_freq();
    repeat (60) begin
      wanted = NsPerSecWide - LeadNs - $urandom_range(3);
      set_time(StartSec + 50, NsPerSecWide - 3 * LeadNs);
      while ((m_now / FracScale) % NsPerSecWide < wanted) begin
        tick();
      end
      step_by(ReqStep, wide_t'($urandom_range(2_000_000)) - 1_000_000, 4'($urandom));
      wait_step_done();
    end

    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();

    // Time writes
    repeat (20) begin
      set_time(StartSec + $urandom_range(100_000), $urandom_range(999_999_999));
    end
  endtask

  task automatic test_refusal();
    step_by(ReqStep, 64'sd1_000_000, 4'b0011);
    ticks(10);
    step_by(ReqStep, 64'sd7, 4'b0000);
    ticks(3);
    request(ReqSet, StartSec, 5, 4'b0000);
    tick();
    ticks(3);
    request(ReqServo, 0, 9, 4'b0000);
    tick();
    wait_step_done();

    // Two requests at once, the step wins
    request(ReqStep, 0, 1_000, 4'b0000);
    set_sec   = SecWidth'(StartSec);
    set_ns    = '0;
    set_load  = 1'b1;
    m_refuse_next = 1'b1;
    tick();
    wait_step_done();
  endtask

  task automatic test_echo_wait();
    // Echoes arrive at random times around T, and only included ports are waited for
    repeat (12) begin
      step_by(ReqStep, wide_t'($urandom_range(1000, 1)), 4'($urandom));
      wait_step_done();
    end
    step_by(ReqStep, 64'sd10, 4'b0000);
    wait_step_done();
  endtask

  task automatic test_slew();
    load_slew(3, 500);
    wait_slew_done();
    load_slew(-3, 500);
    wait_slew_done();
    load_slew(2, 900);
    wait_slew_done();
    load_slew(-2, 1023);
    wait_slew_done();

    // Replacement: a 1 ppm slew is cut short by a 500 ppm one, then by a zero
    // offset in its lead
    load_slew(5, 0);
    ticks(400);
    load_slew(-1, 500);
    ticks(300);
    load_slew(0, 500);
    wait_slew_done();

    // Reversals in the run and in the lead, and a zero offset in the run.
    // Each time the ports lose the old extra first, and the PHC keeps it for
    // as many cycles as the ports had it ahead.
    load_slew(4, 500);
    wait_slew_run(600);
    load_slew(-4, 500);
    wait_slew_run(200);
    load_slew(0, 500);
    ticks(SlewLeadCycles + 20);
    check(!slew_active, "zero offset did not stop the slew after the lead");
    load_slew(-3, 500);
    wait_slew_announce();
    ticks(100);
    load_slew(3, 500);
    wait_slew_done();
    check(stops_from_run >= 2 && stops_from_lead >= 1, $sformatf(
          "replacements: %0d in the run, %0d in the lead", stops_from_run, stops_from_lead));

    // A frequency load while the slew extra is being computed restarts it
    // with the new base
    load_slew(2, 500);
    ticks(30);
    load_freq(64'sh02_8F5C_28F6, 64'sd1000);
    wait_slew_done();
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();

    // Slew with a frequency change and a step in flight
    load_freq(wide_t'(CoreAddendNominal), 64'sd6_553_600);
    settle_freq();
    load_slew(-2, 500);
    ticks(300);
    step_by(ReqStep, -64'sd2_000_000, 4'b0001);
    wait_step_done();
    wait_slew_done();
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
  endtask

  // Every SLEW_OFFSET write starts its slew at once and ends the ports' extra
  // of the slew before, and time takes each extra as often as the ports had it
  task automatic test_slew_replace();
    int had;

    // Reversal in the run: the old extra for as long as the ports had it,
    // the new one at time within 356 cycles of the write
    load_slew(40, 500);
    ticks(1200);
    check(slew_at_time(), "40 ns slew not running after 1,200 cycles");
    load_slew(-40, 500);
    wait_ended_done();
    check(m_last_taken == m_last_had && !m_last_used_up, $sformatf(
          "run replaced: the ports had the old extra %0d times, time took it %0d times",
          m_last_had, m_last_taken));
    wait_slew_run(0);
    $display("tb_phc: run replaced, new extra at time %0d cycles after the write", m_start_delay);
    wait_slew_done();

    // Reversal in the lead
    load_slew(30, 500);
    wait_slew_announce();
    ticks(120);
    load_slew(-30, 500);
    wait_ended_done();
    check(m_last_taken == m_last_had && m_last_had > 120 &&
              m_last_had <= 121 + int'(ReplaceTail), $sformatf(
          "lead replaced after 120 cycles: the ports had the old extra %0d times, time took it %0d",
          m_last_had, m_last_taken));
    wait_slew_run(0);
    $display("tb_phc: lead replaced, old extra %0d times, new one at time %0d cycles on",
             m_last_taken, m_start_delay);

    // Write once the ports lost the extra: time uses the old offset up
    load_slew(1, 500);
    wait_slew_told(50);
    check(m_segments.size() == 1 && m_segments[0].natural, "1 ns slew over before its end");
    load_slew(-2, 500);
    wait_ended_done();
    check(m_last_used_up && m_last_natural, "slew written over in its end not used up");
    wait_slew_done();

    // Zero in the lead and in the run
    load_slew(20, 500);
    wait_slew_announce();
    ticks(150);
    load_slew(0, 300);
    wait_slew_done();
    load_slew(20, 500);
    wait_slew_run(500);
    load_slew(0, 500);
    wait_slew_done();
    check(m_last_taken == m_last_had && !m_last_used_up,
          "zero in the run: old extra not taken as often as the ports had it");

    // Write while the extra is being computed, and a SLEW_RATE write alone
    load_slew(20, 500);
    ticks(40);
    load_slew(-25, 300);
    ticks(20);
    write_slew_rate(40);
    wait_slew_run(100);
    write_slew_rate(500);
    load_slew(0, 500);
    wait_slew_done();

    // Chain: the next slew's extra is with the ports while time still takes
    // the replaced one, and a write ends it from its lead. Time takes both.
    load_slew(30, 500);
    wait_slew_run(800);
    load_slew(-30, 500);
    wait_slew_announce();
    ticks(60);
    check(m_segments.size() == 2, "no chain of two slews");
    load_slew(20, 500);
    wait_ended_done();
    check(m_last_taken == m_last_had && m_last_had > 60, $sformatf(
          "second slew of a chain: the ports had it %0d times, time took it %0d", m_last_had,
          m_last_taken));
    wait_slew_run(0);
    $display("tb_phc: chain of three, third slew at time %0d cycles after its write",
             m_start_delay);
    load_slew(0, 500);
    wait_slew_done();

    // Chain ended by a zero write
    load_slew(-30, 500);
    wait_slew_run(300);
    load_slew(30, 500);
    wait_slew_announce();
    ticks(100);
    check(m_segments.size() == 2, "zero write after the chain ended");
    had = m_segments[1].had;
    load_slew(0, 500);
    wait_slew_done();
    check(m_last_taken == m_last_had && m_last_had > had,
          "chain ended by zero: last slew not taken in full");

    // Restart while a replaced slew is with time, then two slews ended from
    // their lead in turn
    load_slew(15, 500);
    wait_slew_run(200);
    load_slew(-15, 500);
    ticks(30);
    check(m_segments.size() == 1 && m_slew == SlewWait, "no restart while a replaced slew ran");
    load_slew(12, 400);
    wait_slew_announce();
    ticks(40);
    check(m_segments.size() == 2, "restarted slew not in a chain");
    load_slew(-12, 450);
    wait_ended_done();
    wait_slew_announce();
    ticks(90);
    load_slew(8, 500);
    wait_slew_run(0);
    load_slew(0, 500);
    wait_slew_done();
    check(slew_restarts >= 2, $sformatf("%0d restarts", slew_restarts));

    // Writes during a ramp, each allowed one computation more
    load_freq(wide_t'(CoreAddendNominal), 64'sd58_982_400);
    settle_freq();
    load_freq(wide_t'(CoreAddendNominal), -64'sd58_982_400);
    ticks(200);
    load_slew(6, 500);
    wait_slew_run(300);
    load_slew(-6, 500);
    wait_slew_announce();
    ticks(100);
    load_slew(4, 500);
    wait_slew_announce();
    ticks(30);
    load_slew(-3, 200);
    check(m_freq_wait, "ramp over before the last write");
    wait_slew_done();
    settle_freq();
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();

    // A zero write ends a computation, so a frequency load right after
    // still has its steps 79 cycles apart
    load_slew(34, 0);
    ticks(8);
    load_slew(0, 500);
    tick();
    load_freq(wide_t'(CoreAddendNominal), -64'sd40_227_946);
    settle_freq();

    // A restart swept across a ramp step, where the slew job starts, and
    // across the cycle its extra reaches the ports
    for (int delay = 1; delay <= 130; delay++) begin
      load_freq(wide_t'(CoreAddendNominal), 0);
      settle_freq();
      load_freq(wide_t'(CoreAddendNominal), -64'sd30_000_000);
      ticks(280);
      load_slew(-2, 19);
      ticks(delay);
      load_slew(40, 0);
      tick();
      wait_slew_announce();
      load_slew(0, 500);
      wait_slew_done();
      settle_freq();
    end
    check(slew_collisions >= 1, "no restart in the cycle the extra reached the ports");
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
  endtask

  // A write swept across the cycle in which time finishes a replaced slew,
  // while the next slew's extra is with the ports. The write ends that next
  // slew from its lead, and time takes it as often as the ports had it. The
  // first slew is either written over in its run or past the end rule.
  task automatic test_slew_handover();
    int unsigned run_cycles[2];
    wide_t       last_offsets[2];
    int          left;
    int          had;
    int          runs;

    run_cycles   = '{500, 300};
    last_offsets = '{0, -1};
    runs         = 0;
    foreach (run_cycles[r]) begin
      foreach (last_offsets[o]) begin
        for (int shift = -6; shift <= 6; shift++) begin
          load_slew(1, 500);
          wait_slew_run(run_cycles[r]);
          check((m_slew == SlewGiven) == (run_cycles[r] == 300),
                "1 ns slew not in the phase the sweep wants");
          load_slew(40, 500);
          ticks(1 + ReplaceTail);
          check(ended_slew_left(), "first slew finished before its count could be read");
          left = head_cycles_left();
          check(left > 100 && left < 300, $sformatf("first slew has %0d cycles left in time",
                                                     left));
          ticks(left + shift);

          check(m_slew == SlewGiven, "40 ns slew not with the ports");
          check((m_segments.size() == 2) == (shift < 0), $sformatf(
                "first slew %s %0d cycles from its end", (m_segments.size() == 2) ? "running" :
                "over", shift));
          had = m_segments[m_segments.size()-1].had;
          load_slew(last_offsets[o], 500);
          wait_ended_done();
          check(m_last_taken == m_last_had && m_last_had >= had &&
                    m_last_had <= had + 1 + int'(ReplaceTail), $sformatf(
                "40 ns slew with the ports %0d cycles at the write, taken %0d times of %0d",
                had, m_last_taken, m_last_had));
          runs++;
          wait_slew_done();
        end
      end
    end
    $display("tb_phc: handover sweep, %0d slews ended from their lead and taken in full", runs);
  endtask
  function automatic wide_t random_slew_offset();
    wide_t size;
    if ($urandom_range(7) == 0) begin
      return 0;
    end
    size = ($urandom_range(9) < 7) ? $urandom_range(4, 1) : $urandom_range(40, 5);
    return ($urandom_range(1) == 0) ? size : -size;
  endfunction

  function automatic int unsigned random_slew_rate();
    int unsigned pick;
    pick = $urandom_range(19);
    if (pick < 10) begin
      return 500;
    end else if (pick < 16) begin
      return $urandom_range(499, 100);
    end else if (pick < 18) begin
      return $urandom_range(99, 1);
    end
    return ($urandom_range(1) == 0) ? 0 : $urandom_range(1023, 501);
  endfunction

  // Cycles in which a write could meet a slew edge in the same cycle, which
  // the random writes leave alone: the extra reaching the ports, the ports
  // losing it by the end rule, and a write just before
  function automatic bit slew_edge_near();
    segment_t given;
    wide_t    step;
    if (cycle - m_write_cycle < ReplaceTail + 2) begin
      return 1'b1;
    end
    if (m_slew == SlewWait) begin
      return m_rate_moved || m_freq_wait || m_slew_in_ramp || cycle - m_slew_cycle > 60;
    end
    if (m_slew == SlewGiven) begin
      given = m_segments[m_segments.size()-1];
      step  = abs_wide(given.value);
      return cycle - given.given_cycle < 4 || slew_told(given.left - 4 * step, step);
    end
    return 1'b0;
  endfunction

  task automatic wait_slew_clear();
    `WAIT_WHILE(slew_edge_near(), 2000, "no cycle clear of slew edges")
  endtask

  // A slew whose end comes within about 20,000 cycles
  function automatic bit slew_ends_soon();
    return m_slew == SlewIdle || m_slew_offset / (m_slew_rate * 10_000) < 20_000;
  endfunction

  // Random writes landing in every phase of the slew before, with ramps and
  // SLEW_RATE writes between
  task automatic test_slew_random();
    repeat (500) begin
      int unsigned pick;
      pick = $urandom_range(15);
      if (pick < 3) begin
        ticks($urandom_range(60, 6));
      end else if (pick < 6) begin
        ticks($urandom_range(350, 60));
      end else if (pick < 9) begin
        ticks($urandom_range(1500, 350));
      end else if (pick < 10) begin
        if (slew_ends_soon()) begin
          wait_slew_told($urandom_range(200, 5));
        end
      end else if (pick < 11) begin
        if (ended_slew_left() && m_slew == SlewWait) begin
          `WAIT_WHILE(m_slew == SlewWait, 2000, "slew extra never reached the ports")
          ticks($urandom_range(40, 4));
        end
      end else if (pick < 12) begin
        // To the end, when that comes soon
        if (slew_ends_soon()) begin
          wait_slew_done();
        end
      end else if (pick < 13) begin
        if (m_slew != SlewWait && cycle - m_cancel_cycle > RateLimitCycles + 10) begin
          load_freq(wide_t'(CoreAddendNominal), ($urandom_range(3) == 0) ? 0 : random_word(1'b0));
        end
        ticks($urandom_range(300, 1));
      end else if (pick < 14) begin
        write_slew_rate(random_slew_rate());
        ticks($urandom_range(300, 1));
      end else begin
        ticks($urandom_range(3000, 1));
      end
      wait_slew_clear();
      load_slew(random_slew_offset(), random_slew_rate());
      tick();
    end
    wait_slew_clear();
    load_slew(1, 500);
    wait_slew_done();
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
  endtask

  // Base and word at the bounds that the register block gives the unit
  localparam wide_t BaseLow = 64'sh02_C71A_9FBF;
  localparam wide_t BaseHigh = 64'sh02_C71E_43CF;
  localparam wide_t WordBound = 64'sd58_982_400;

  // At the rate bounds, with writes that end the slew before in time's lead:
  // base and word at one bound, a 300 ns slew the same way, then 60 times a
  // reversal and a write back 195 to 250 cycles later, 360 to 600 idle cycles
  // apart. Time must take every extra the ports had.
  task automatic test_slew_bounds(input int sign);
    wide_t ports_start;
    wide_t time_start;
    int    natural_start;
    int    chain_start;

    load_freq((sign > 0) ? BaseHigh : BaseLow, sign * WordBound);
    ticks(6000);
    check(!m_freq_wait, "ramp to the word bound not over after 6,000 cycles");
    ports_start   = ports_sum;
    time_start    = time_sum;
    natural_start = natural_ends;
    chain_start   = longest_chain;
    load_slew(sign * 300, 500);
    ticks(1000);
    repeat (60) begin
      load_slew(-sign * 300, 500);
      ticks($urandom_range(250, 195));
      load_slew(sign * 300, 500);
      ticks($urandom_range(600, 360));
    end
    load_slew(0, 500);
    wait_slew_done();
    check(natural_ends == natural_start, "a 300 ns slew ran out at the bounds");
    if (ports_sum - ports_start != time_sum - time_start) begin
      fail_summary($sformatf(
                   "at the %s bounds the ports were given %.6f ns of slew, time took %.6f ns",
                   (sign > 0) ? "upper" : "lower", ns_of(ports_sum - ports_start),
                   ns_of(time_sum - time_start)));
    end
    $display("tb_phc: %s bounds, 121 slews, ports given %.6f ns of slew, time took %.6f ns",
             (sign > 0) ? "upper" : "lower", ns_of(ports_sum - ports_start),
             ns_of(time_sum - time_start));
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
  endtask

  function automatic real ns_of(input wide_t value);
    return real'(longint'(value)) / 4_294_967_296.0;
  endfunction

  function automatic wide_t dense_offset();
    wide_t size;
    if ($urandom_range(7) == 0) begin
      return 0;
    end
    size = $urandom_range(300, 1);
    return ($urandom_range(1) == 0) ? size : -size;
  endfunction

  // Dense SLEW_OFFSET writes: mostly 81 to 300 cycles apart, some at the
  // cycle the ports get the extra, some during the computation, and some in
  // the last 257 cycles of a slew the end rule took from the ports, with
  // SLEW_RATE writes and frequency and base loads between
  task automatic test_slew_dense();
    int unsigned pick;
    int          collisions;
    int          tails;
    int          ready;

    check(m_idle_ready > 0, "no idle slew computation measured before the dense writes");
    ready = (m_idle_ready > 0) ? m_idle_ready : 84;

    // The write that ends a slew swept across the cycle its extra reaches
    // the ports
    collisions = slew_collisions;
    for (int delay = ready - 4; delay <= ready + 2; delay++) begin
      load_slew(5, 500);
      ticks(delay);
      load_slew(-5, 500);
      ticks(300);
      load_slew(0, 500);
      wait_slew_done();
    end
    check(slew_collisions > collisions, "no write in the cycle the extra reached the ports");

    // Densest chain: each write as soon as the extra before is with the ports
    load_slew(50, 500);
    wait_slew_run(10);
    for (int k = 0; k < 6; k++) begin
      load_slew((k % 2 == 0) ? -20 : 20, 500);
      wait_slew_announce();
    end
    load_slew(0, 500);
    wait_slew_done();
    check(most_ended_in_lead >= 3 && longest_chain >= 3, $sformatf(
          "densest chain: %0d slews ended within a lead, %0d in a chain", most_ended_in_lead,
          longest_chain));

    tails = stops_in_tail;
    repeat (3000) begin
      pick = $urandom_range(19);
      if (pick < 11) begin
        ticks($urandom_range(299, 80));
      end else if (pick < 13) begin
        ticks(ready - 5 + $urandom_range(4));
      end else if (pick < 15) begin
        ticks($urandom_range(79, 1));
      end else if (pick < 16) begin
        write_slew_rate(random_slew_rate());
        ticks($urandom_range(299, 80));
      end else if (pick < 17) begin
        if (m_slew != SlewWait && cycle - m_cancel_cycle > RateLimitCycles + 10) begin
          load_freq(($urandom_range(1) == 0) ? wide_t'(CoreAddendNominal) :
                    BaseLow + wide_t'($urandom_range(int'(BaseHigh - BaseLow))),
                    wide_t'($signed(32'($urandom_range(2 * WordBound)))) - WordBound);
        end
        ticks($urandom_range(299, 80));
      end else begin
        // A short slew at full rate, written over once the ports lost it
        ticks($urandom_range(299, 80));
        load_slew(($urandom_range(1) == 0) ? 1 : -2, 500);
        tick();
        wait_slew_told($urandom_range(257));
      end
      load_slew(dense_offset(), random_slew_rate());
      tick();
    end
    load_slew(0, 500);
    wait_slew_done();
    check(stops_in_tail - tails >= 50, "too few dense writes after the end rule");
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
  endtask

  // The slew active bit stays set while time has an extra to come, also in
  // the gaps of a chain, and falls once time took the last
  task automatic test_slew_active();
    longint unsigned fall;

    for (int kind = 0; kind < 3; kind++) begin
      if (kind == 0) begin
        // Run replaced, the next slew ended from its lead
        load_slew(20, 500);
        wait_slew_run(100);
        load_slew(-20, 500);
        wait_slew_announce();
        ticks(60);
        load_slew(0, 500);
      end else if (kind == 1) begin
        // Ended in the cycle the extra reached the ports
        load_slew(20, 500);
        wait_slew_run(100);
        load_slew(-20, 500);
        ticks(m_idle_ready - 2);
        load_slew(0, 500);
      end else begin
        // Used up after the end rule
        load_slew(1, 500);
        tick();
        wait_slew_told(0);
      end
      fall = 0;
      while (m_slew != SlewIdle || m_segments.size() != 0) begin
        check(slew_active || slew_cycles_left() <= ActiveLatency, $sformatf(
              "slew_active clear with %0d extras of slews still to come", slew_cycles_left()));
        if (!slew_active && fall == 0) begin
          fall = cycle;
        end
        tick();
      end
      `WAIT_WHILE(slew_active, 2 * ActiveLatency, "slew_active held after the last extra")
      if (fall == 0) begin
        fall = cycle;
      end
      check(fall <= last_time_extra + ActiveLatency && fall + ActiveLatency >= last_time_extra,
            $sformatf("slew_active fell %0d cycles after time took the last extra",
                      longint'(fall) - longint'(last_time_extra)));
      $display("tb_phc: slew_active case %0d fell %0d cycles after time's last extra", kind,
               longint'(fall) - longint'(last_time_extra));
      wait_slew_done();
    end
  endtask

  // Directed slew scenarios

  task automatic begin_trace();
    trace_ports.delete();
    trace_time.delete();
    trace_active.delete();
    trace_start = cycle + 1;
    trace_on    = 1'b1;
  endtask

  task automatic collect_runs(input bit of_time);
    run_t  runs    [$];
    run_t  current;
    bit    open;
    wide_t value;
    open = 1'b0;
    current = '{start: 0, length: 0, value: 0, partial: 0};
    for (int i = 0; i < trace_time.size(); i++) begin
      value = of_time ? trace_time[i] : trace_ports[i];
      if (open && current.partial == 0 && value == current.value) begin
        current.length++;
      end else if (open && of_time && current.partial == 0 &&
                   partial_of(value, current.value)) begin
        current.partial = value;
      end else begin
        if (open) begin
          runs.push_back(current);
        end
        open    = value != 0;
        current = '{start: trace_start + longint'(i), length: 1, value: value, partial: 0};
      end
    end
    if (open) begin
      runs.push_back(current);
    end
    if (of_time) begin
      time_runs = runs;
    end else begin
      port_runs = runs;
    end
  endtask

  function automatic bit active_at(input longint unsigned at);
    if (at < trace_start || at - trace_start >= trace_active.size()) begin
      return 1'b0;
    end
    return trace_active[at-trace_start];
  endfunction

  // First cycle from which slew_active stays low, less the last cycle in
  // which time took an extra
  function automatic int active_fall_offset();
    int last_take;
    int fall;
    last_take = -1;
    fall      = 0;
    for (int i = 0; i < trace_time.size(); i++) begin
      if (trace_time[i] != 0) begin
        last_take = i;
      end
      if (trace_active[i]) begin
        fall = i + 1;
      end
    end
    return fall - last_take;
  endfunction

  // Cycles with slew_active low between its first and last high cycle
  function automatic int active_holes();
    int first;
    int last;
    int holes;
    first = -1;
    last  = -1;
    holes = 0;
    foreach (trace_active[i]) begin
      if (trace_active[i]) begin
        if (first < 0) begin
          first = i;
        end
        last = i;
      end
    end
    for (int i = first; i >= 0 && i <= last; i++) begin
      holes += !trace_active[i];
    end
    return holes;
  endfunction

  task automatic end_trace();
    int fall;
    trace_on = 1'b0;
    collect_runs(1'b0);
    collect_runs(1'b1);
    if (time_runs.size() != 0) begin
      fall = active_fall_offset();
      if (fall < fall_earliest) begin
        fall_earliest = fall;
      end
      if (fall > fall_latest) begin
        fall_latest = fall;
      end
    end
  endtask

  function automatic string signed_text(input int value);
    return (value < 0) ? $sformatf("-%0d", -value) : $sformatf("+%0d", value);
  endfunction

  // SLEW_RATE ppm of the base, truncated
  function automatic wide_t slew_extra(input wide_t base, input int unsigned rate, input int sign);
    return wide_t'(sign) * ((base * wide_t'(rate)) / 1_000_000);
  endfunction

  // The ports' own view runs a cycle ahead of rate_offset, the fixed cycle
  // that also puts time_next 257 cycles behind rate_offset. An extra the
  // bench first sees in cycle given is therefore with the ports from
  // given - 2. A write loaded in cycle written takes effect in that cycle,
  // and the ports lose the extra from the next, so they had it
  // written + 3 - given cycles. At zero or below the write came before the
  // ports had the extra, and restarts the computation.
  function automatic int held_cycles(input longint unsigned written, input longint unsigned given);
    longint held;
    held = longint'(written) + 1 + PortViewLag - longint'(given);
    return (held > 0) ? int'(held) : 0;
  endfunction

  function automatic bit slews_idle();
    return !rate_busy && !m_freq_wait && !slew_active && m_slew == SlewIdle &&
        m_segments.size() == 0;
  endfunction

  // A run of the ports' extras; a negative start or length is not checked
  task automatic check_port_run(input string what, input int index, input wide_t value,
                                input longint start, input int length);
    if (index < 0 || index >= port_runs.size()) begin
      check(1'b0, $sformatf("%s: the ports had %0d runs of extras, run %0d expected", what,
                            port_runs.size(), index));
      return;
    end
    check(port_runs[index].value == value, $sformatf(
          "%s: the ports had extra %0d in run %0d, the specification gives %0d", what,
          port_runs[index].value, index, value));
    if (start >= 0) begin
      check(longint'(port_runs[index].start) == start, $sformatf(
            "%s: run %0d reached the ports in cycle %0d, expected %0d", what, index,
            port_runs[index].start, start));
    end
    if (length >= 0) begin
      check(port_runs[index].length == length, $sformatf(
            "%s: the ports had run %0d for %0d cycles, expected %0d", what, index,
            port_runs[index].length, length));
    end
  endtask

  // Time takes the ports' runs in their order, each 256 cycles later and as
  // often as the ports had it. The run that the end rule closed is taken
  // until its offset is used up.
  task automatic compare_runs(input string what, input int natural_index,
                              input wide_t natural_total);
    wide_t taken;
    check(time_runs.size() == port_runs.size(), $sformatf(
          "%s: time took %0d runs of slew extras, the ports had %0d", what, time_runs.size(),
          port_runs.size()));
    for (int i = 0; i < port_runs.size() && i < time_runs.size(); i++) begin
      check(time_runs[i].value == port_runs[i].value &&
                time_runs[i].start == port_runs[i].start + SlewLeadCycles, $sformatf(
            "%s: run %0d, the ports had %0d from cycle %0d, time took %0d from cycle %0d", what,
            i, port_runs[i].value, port_runs[i].start, time_runs[i].value, time_runs[i].start));
      if (i == natural_index) begin
        taken = time_runs[i].value * time_runs[i].length + time_runs[i].partial;
        check(taken == natural_total &&
                  time_runs[i].length + (time_runs[i].partial != 0) >= port_runs[i].length,
              $sformatf(
              "%s: slew of %0d ended by the rule, the ports had it %0d cycles, time took %0d",
              what, natural_total, port_runs[i].length, taken));
      end else begin
        check(time_runs[i].length == port_runs[i].length && time_runs[i].partial == 0,
              $sformatf("%s: the ports had extra %0d %0d cycles, time %0d, and %0d in part", what,
                        port_runs[i].value, port_runs[i].length, time_runs[i].length,
                        time_runs[i].partial));
      end
    end
  endtask

  // Boundary writes. A second SLEW_OFFSET write is swept from 80 to 90
  // cycles after the first, across the end of the first extra's computation
  // and the first cycles in which the ports have it, then across the cycle
  // in which the ports have had it 256 cycles and time is about to start it.
  task automatic test_slew_boundary();
    int              lead;
    int              low;
    int              high;
    int              expected;
    int              earliest;
    int              latest;
    int unsigned     checks_before;
    longint unsigned written;
    longint unsigned ended;
    wide_t           first_extra;
    wide_t           second_extra;
    string           what;
    string           port_counts;
    string           time_counts;

    lead = SlewGiveCycles + PortViewLag;
    check(m_idle_ready == lead, $sformatf(
          "idle slew extra seen %0d cycles after its write, expected %0d", m_idle_ready, lead));
    checks_before = passed;
    for (int pass = 0; pass < 2; pass++) begin
      low         = (pass == 0) ? 80 : lead + 251;
      high        = (pass == 0) ? 90 : lead + 259;
      port_counts = "";
      time_counts = "";
      earliest    = 1 << 30;
      latest      = 0;
      for (int gap = low; gap <= high; gap++) begin
        what = $sformatf("second SLEW_OFFSET write %0d cycles after the first", gap);
        check(slews_idle(), $sformatf("%s: rate unit or slew busy before the first write", what));
        first_extra  = slew_extra(m_base, 500, 1);
        second_extra = slew_extra(m_base, 300, -1);
        begin_trace();
        tick();
        written = cycle;
        load_slew(2, 500);
        ticks(gap);
        ended = cycle;
        load_slew(-2, 300);
        wait_slew_done();
        end_trace();

        // Up to 84 cycles the second write restarts the computation, and
        // from 85 it ends a slew the ports had gap - 84 cycles. Either way
        // the new extra reaches the ports 85 cycles after its write.
        expected = held_cycles(ended, written + lead);
        check(port_runs.size() == ((expected > 0) ? 2 : 1), $sformatf(
              "%s: the ports had %0d runs of extras, expected %0d", what, port_runs.size(),
              (expected > 0) ? 2 : 1));
        if (expected > 0) begin
          check_port_run(what, 0, first_extra, written + lead, expected);
        end
        check_port_run(what, port_runs.size() - 1, second_extra, ended + lead, -1);
        compare_runs(what, port_runs.size() - 1, -2 * FracScale);
        check(!active_at(written) && active_at(written + 1), $sformatf(
              "%s: slew_active %0b in the write's cycle and %0b in the next", what,
              active_at(written), active_at(written + 1)));
        if (port_runs.size() > 1 && time_runs.size() > 1) begin
          port_counts = {port_counts, $sformatf(" %0d", port_runs[0].length)};
          time_counts = {time_counts, $sformatf(" %0d", time_runs[0].length)};
        end else begin
          port_counts = {port_counts, (port_runs.size() > 1) ? " ?" : " 0"};
          time_counts = {time_counts, (time_runs.size() > 1) ? " ?" : " 0"};
        end
        if (port_runs.size() != 0) begin
          if (int'(port_runs[$].start - ended) < earliest) begin
            earliest = int'(port_runs[$].start - ended);
          end
          if (int'(port_runs[$].start - ended) > latest) begin
            latest = int'(port_runs[$].start - ended);
          end
        end
      end
      $display("tb_phc: second writes %0d..%0d cycles on: ports had the first extra%s, time%s",
               low, high, port_counts, time_counts);
      $display("tb_phc: second writes %0d..%0d cycles on, its extra seen %0d..%0d cycles later",
               low, high, earliest, latest);
    end
    $display("tb_phc: boundary writes, %0d checks", passed - checks_before);
  endtask

  // A new slew written 1 to 20 cycles after the ports lost a 1 ns slew by the
  // end rule, while time still takes that slew's last extras. The ports keep
  // the new extra until a write ends it, and time takes exactly that.
  task automatic test_slew_stale_remainder();
    longint unsigned written;
    longint unsigned ended;
    longint unsigned zeroed;
    int              told;
    int              kept_low;
    int              kept_high;
    int              tail_low;
    int              tail_high;
    int              tail;
    wide_t           extra;
    string           what;

    // Cycles from the write to the first one in which the bench sees the
    // ports without the 1 ns slew's extra
    check(slews_idle(), "rate unit or slew busy before the 1 ns slew");
    written = cycle;
    load_slew(1, 500);
    wait_slew_told(0);
    told = int'(cycle - written);
    wait_slew_done();

    kept_low  = 1 << 30;
    kept_high = 0;
    tail_low  = 1 << 30;
    tail_high = 0;
    for (int after = 1; after <= 20; after++) begin
      what = $sformatf("300 ns written %0d cycles after the ports lost 1 ns", after);
      check(slews_idle(), $sformatf("%s: rate unit or slew busy before the 1 ns slew", what));
      extra = slew_extra(m_base, 500, 1);
      begin_trace();
      tick();
      written = cycle;
      load_slew(1, 500);
      ticks(told + after - 2);
      ended = cycle;
      load_slew(300, 500);
      wait_slew_announce();
      check(m_segments.size() == 2 && m_segments[0].natural && m_segments[0].taken != 0,
            $sformatf("%s: time not on the 1 ns slew as the new extra reached the ports", what));
      ticks(300);
      zeroed = cycle;
      load_slew(0, 500);
      wait_slew_done();
      end_trace();

      check(port_runs.size() == 2, $sformatf("%s: the ports had %0d runs of extras, expected 2",
                                             what, port_runs.size()));
      check_port_run(what, 0, extra, written + m_idle_ready, told - m_idle_ready);
      if (port_runs.size() == 2) begin
        check_port_run(what, 1, extra, -1, held_cycles(zeroed, port_runs[1].start));
        if (port_runs[1].length < kept_low) begin
          kept_low = port_runs[1].length;
        end
        if (port_runs[1].length > kept_high) begin
          kept_high = port_runs[1].length;
        end
      end
      compare_runs(what, 0, FracScale);
      if (port_runs.size() == 2 && time_runs.size() == 2) begin
        tail = int'(time_runs[0].start + time_runs[0].length + (time_runs[0].partial != 0) -
                    port_runs[0].start - port_runs[0].length);
        check(port_runs[1].start < time_runs[0].start + time_runs[0].length, $sformatf(
              "%s: time had finished the 1 ns slew before the new extra reached the ports", what));
        if (tail < tail_low) begin
          tail_low = tail;
        end
        if (tail > tail_high) begin
          tail_high = tail;
        end
      end
    end
    $display("tb_phc: stale remainder, ports kept the new extra %0d..%0d cycles, time took as many",
             kept_low, kept_high);
    $display("tb_phc: stale remainder, time ended the 1 ns slew %0d..%0d cycles after the ports",
             tail_low, tail_high);
  endtask

  // A SLEW_RATE write after the SLEW_OFFSET write, while the slew's
  // computation waits behind a ramp step. The extra keeps the rate of the
  // write.
  task automatic test_slew_rate_held();
    int              delays    [6];
    int              held;
    int              later;
    int              sign;
    int              ready_low;
    int              ready_high;
    longint unsigned written;
    string           what;

    delays     = '{1, 8, 20, 40, 60, 75};
    ready_low  = 1 << 30;
    ready_high = 0;
    foreach (delays[i]) begin
      held  = (i % 2 == 0) ? 500 : 37;
      later = (i % 2 == 0) ? 1 : 499;
      sign  = (i % 2 == 0) ? 1 : -1;
      what  = $sformatf("SLEW_RATE %0d written %0d cycles after a slew at %0d ppm", later,
                        delays[i], held);
      load_freq(wide_t'(CoreAddendNominal), sign * WordBound);
      ticks(150);
      check(rate_busy && m_freq_wait, $sformatf("%s: no ramp step under way", what));
      begin_trace();
      tick();
      written = cycle;
      load_slew(sign * 3, held);
      ticks(delays[i]);
      check(m_slew == SlewWait, $sformatf("%s: extra with the ports before the rate write", what));
      write_slew_rate(later);
      wait_slew_announce();
      if (int'(cycle - written) < ready_low) begin
        ready_low = int'(cycle - written);
      end
      if (int'(cycle - written) > ready_high) begin
        ready_high = int'(cycle - written);
      end
      ticks(300);
      load_slew(0, 500);
      wait_slew_done();
      end_trace();
      check(port_runs.size() == 1, $sformatf("%s: the ports had %0d runs of extras", what,
                                             port_runs.size()));
      check_port_run(what, 0, slew_extra(m_base, held, sign), -1, -1);
      compare_runs(what, -1, 0);
    end
    $display("tb_phc: rate held at %0d SLEW_RATE writes, extras with the ports %0d..%0d cycles on",
             $size(delays), ready_low, ready_high);
    settle_freq();
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
  endtask

  // A FREQ_ADJ or base write d cycles after a SLEW_OFFSET write that found
  // the rate unit idle, up and down at every d. Until the slew's computation
  // ends the write restarts it after the frequency job, with the new base.
  // From then on the extra keeps the old base and reaches the ports on time.
  task automatic test_slew_freq_restart();
    localparam int LastDelay = 100;
    wide_t           base;
    wide_t           old_base;
    wide_t           word;
    wide_t           extra;
    int              sign;
    bit              kept;
    string           register_name;
    longint unsigned written;
    longint unsigned freq_written;
    longint unsigned first_step;
    int              restart_delay;
    int              restarts;
    int              keeps;
    int unsigned     checks_before;
    string           what;

    checks_before = passed;
    for (int kind = 0; kind < 2; kind++) begin
      register_name = (kind == 0) ? "FREQ_ADJ" : "ADDEND_INT";
      restart_delay = -1;
      restarts      = 0;
      keeps         = 0;
      for (int delay = 1; delay <= LastDelay; delay++) begin
        for (int direction = 0; direction < 2; direction++) begin
          old_base = m_base;
          base     = m_base;
          word     = m_word;
          if (kind == 0) begin
            word = (direction == 0) ? 64'sd6_553_600 : 0;
          end else begin
            base = (direction == 0) ? BaseHigh : BaseLow;
          end
          sign = (delay % 2 == 0) ? 1 : -1;
          kept = delay >= SlewComputeCycles;
          what = $sformatf("%s %s written %0d cycles after SLEW_OFFSET %s4", register_name,
                           (direction == 0) ? "up" : "down", delay, (sign < 0) ? "-" : "+");
          check(slews_idle(), $sformatf("%s: rate unit or slew busy before the write", what));
          begin_trace();
          tick();
          written = cycle;
          load_slew(sign * 4, 500);
          ticks(delay);
          check(kept || m_slew == SlewWait, $sformatf("%s: extra with the ports before the write",
                                                      what));
          freq_written = cycle;
          load_freq(base, word);
          first_step = 0;
          for (int guard = 0; (m_slew == SlewWait || m_first_step) && guard < 1000; guard++) begin
            tick();
            if (!m_first_step && first_step == 0) begin
              first_step = m_freq_cycle;
            end
          end
          check(m_slew != SlewWait, $sformatf("%s: slew extra never reached the ports", what));
          check(first_step != 0 && first_step - freq_written <= IdleFirstStepCycles, $sformatf(
                "%s: new addend %0d cycles after the write, limit %0d", what,
                first_step - freq_written, IdleFirstStepCycles));
          ticks(200);
          load_slew(0, 500);
          wait_slew_done();
          settle_freq();
          end_trace();

          // One run of extras, of the base the computation saw
          check(port_runs.size() == 1, $sformatf("%s: the ports had %0d runs of extras", what,
                                                 port_runs.size()));
          if (kept) begin
            extra = slew_extra(old_base, 500, sign);
            check_port_run(what, 0, extra, written + SlewGiveCycles + PortViewLag, -1);
            keeps++;
          end else begin
            extra = slew_extra(base, 500, sign);
            check_port_run(what, 0, extra, -1, -1);
            restarts++;
            if (port_runs.size() != 0) begin
              check(port_runs[0].start > first_step, $sformatf(
                    "%s: extra with the ports %0d cycles after the write, before the new addend",
                    what, port_runs[0].start - freq_written));
              if (restart_delay < 0) begin
                restart_delay = int'(port_runs[0].start - freq_written);
              end
              check(port_runs[0].start - freq_written == restart_delay, $sformatf(
                    "%s: restarted extra with the ports %0d cycles after the write, %0d before",
                    what, port_runs[0].start - freq_written, restart_delay));
            end
          end
          compare_runs(what, -1, 0);
        end
      end
      $display("tb_phc: %s 1..%0d cycles after SLEW_OFFSET, %0d kept the extra, %0d restarted",
               register_name, LastDelay, keeps, restarts);
      $display("tb_phc: %s restarts, extra seen %0d cycles after the write", register_name,
               restart_delay);
    end
    load_freq(wide_t'(CoreAddendNominal), 0);
    settle_freq();
    $display("tb_phc: frequency writes against a slew's computation, %0d checks",
             passed - checks_before);
  endtask

  // The slew active bit rises in the cycle a starting write takes effect,
  // stays low for a zero write with nothing pending, holds through the gaps
  // of a chain and falls once time has taken the last extra
  task automatic test_slew_active_bit();
    longint unsigned written;
    longint unsigned zeroed;
    int              fall;
    int              rise;
    string           falls;
    string           rises;
    string           what;

    what = "zero write with nothing pending";
    check(slews_idle(), $sformatf("%s: slew busy before the write", what));
    begin_trace();
    tick();
    load_slew(0, 500);
    ticks(400);
    end_trace();
    foreach (trace_active[i]) begin
      check(!trace_active[i], $sformatf("%s: slew_active set %0d cycles on", what, i));
    end
    check(port_runs.size() == 0 && time_runs.size() == 0, $sformatf("%s: an extra appeared",
                                                                    what));

    what = "zero write during the computation";
    begin_trace();
    tick();
    written = cycle;
    load_slew(5, 500);
    ticks(30);
    zeroed = cycle;
    load_slew(0, 500);
    ticks(400);
    end_trace();
    check(port_runs.size() == 0 && time_runs.size() == 0, $sformatf("%s: an extra appeared",
                                                                    what));
    check(!active_at(written) && active_at(written + 1) && active_at(zeroed) &&
              !active_at(zeroed + 2) && active_holes() == 0, $sformatf(
          "%s: slew_active not set from the write to the zero write's cycle", what));
    $display("tb_phc: slew_active cleared %0d cycles after a zero write that cancels",
             active_at(zeroed + 1) ? 2 : 1);

    falls = "";
    rises = "";
    for (int kind = 0; kind < 4; kind++) begin
      check(slews_idle(), "slew busy before a slew_active case");
      begin_trace();
      tick();
      written = cycle;
      if (kind == 0) begin
        what = "slew used up";
        load_slew(1, 500);
      end else if (kind == 1) begin
        what = "zero write in the run";
        load_slew(4, 500);
        wait_slew_run(200);
        load_slew(0, 500);
      end else if (kind == 2) begin
        what = "chain ended by a zero write";
        load_slew(6, 500);
        wait_slew_run(50);
        load_slew(-6, 400);
        wait_slew_announce();
        ticks(30);
        load_slew(5, 300);
        wait_slew_announce();
        ticks(20);
        load_slew(0, 500);
      end else begin
        what = "write after the end rule";
        load_slew(1, 500);
        wait_slew_told(30);
        load_slew(-1, 500);
      end
      wait_slew_done();
      end_trace();
      fall = active_fall_offset();
      falls = {falls, $sformatf(" %0d", fall)};
      rise = 0;
      while (!active_at(written + rise) && rise < 10) begin
        rise++;
      end
      rises = {rises, $sformatf(" %0d", rise)};
      check(!active_at(written) && active_at(written + 1), $sformatf(
            "%s: slew_active %0b in the write's cycle and %0b in the next", what,
            active_at(written), active_at(written + 1)));
      check(active_holes() == 0, $sformatf("%s: slew_active low for %0d cycles between slews",
                                           what, active_holes()));
      check(fall == -2, $sformatf(
            "%s: slew_active cleared %0d cycles after time took the last extra, expected -2",
            what, fall));
    end
    $display("tb_phc: slew_active set%s cycles after the write (1 expected)", rises);
    $display("tb_phc: slew_active cleared%s cycles after time's last extra (-2 expected)",
             falls);
  endtask

  // Writes as dense as the rule allows, so that three slews are ended within
  // one lead, with the write that ends the third moved cycle by cycle around
  // the cycle the first queued slew reaches time
  task automatic test_slew_queue();
    longint unsigned writes   [6];
    longint unsigned given_first;
    int              most_pending;
    int              span_low;
    int              span_high;
    int              pending;
    wide_t           extras   [5];
    int              rates    [5];
    string           what;

    most_pending = 0;
    span_low     = 1 << 30;
    span_high    = 0;
    rates        = '{500, 400, 300, 200, 500};
    for (int shift = -6; shift <= 6; shift++) begin
      what = $sformatf("queue, third end at T%s", signed_text(shift));
      check(slews_idle(), $sformatf("%s: rate unit or slew busy before the first write", what));
      foreach (rates[k]) begin
        extras[k] = slew_extra(m_base, rates[k], (k % 2 == 0) ? 1 : -1);
      end
      begin_trace();
      tick();
      writes[0] = cycle;
      load_slew(5, rates[0]);
      wait_slew_announce();
      given_first = cycle;
      ticks(11);
      writes[1] = cycle;
      load_slew(-5, rates[1]);
      wait_slew_announce();
      tick();
      writes[2] = cycle;
      load_slew(5, rates[2]);
      wait_slew_announce();
      ticks(int'(longint'(given_first) + longint'(SlewLeadCycles) + shift - longint'(cycle)));
      writes[3] = cycle;
      load_slew(-5, rates[3]);
      pending = 0;
      foreach (m_segments[k]) begin
        pending += m_segments[k].ended;
      end
      if (pending > most_pending) begin
        most_pending = pending;
      end
      wait_slew_announce();
      tick();
      writes[4] = cycle;
      load_slew(3, rates[4]);
      wait_slew_announce();
      ticks(100);
      writes[5] = cycle;
      load_slew(0, 500);
      wait_slew_done();
      end_trace();

      check(writes[3] - writes[1] < SlewLeadCycles, $sformatf(
            "%s: three slews ended over %0d cycles", what, writes[3] - writes[1]));
      if (int'(writes[3] - writes[1]) < span_low) begin
        span_low = int'(writes[3] - writes[1]);
      end
      if (int'(writes[3] - writes[1]) > span_high) begin
        span_high = int'(writes[3] - writes[1]);
      end
      check(port_runs.size() == 5, $sformatf("%s: the ports had %0d runs of extras, expected 5",
                                             what, port_runs.size()));
      for (int k = 0; k < 5 && k < port_runs.size(); k++) begin
        check_port_run(what, k, extras[k], -1, held_cycles(writes[k+1], port_runs[k].start));
      end
      compare_runs(what, -1, 0);
    end
    $display("tb_phc: queue sweep, three slews ended within %0d..%0d cycles, %0d pending at most",
             span_low, span_high, most_pending);
  endtask

  // Core reset from the stimulus thread, between two edges. The register
  // block's fields return to their reset values with it.
  task automatic core_reset();
    #2 rst_n = 1'b0;
    freq_load       = 1'b0;
    step_load       = 1'b0;
    set_load        = 1'b0;
    servo_step_load = 1'b0;
    slew_load       = 1'b0;
    step_echo       = '0;
    addend_base     = CoreAddendNominal;
    freq_adj        = '0;
    slew_offset     = '0;
    slew_rate       = 10'd100;
    repeat (3) @(negedge clk);
    reset_model();
    #1 rst_n = 1'b1;
    model_live   = 1'b1;
    m_freq_cycle = cycle;
  endtask

  // Core reset with slews in flight: one in time that a write ended in its
  // run, one ended from its lead and one with the ports, and a computation or
  // a ramp under way. Time then starts from zero and takes only the slews
  // written after the reset, the first in the first cycle after it.
  task automatic test_slew_reset();
    longint unsigned written;
    int              limit;
    int              reached;
    int              in_flight;
    wide_t           extra;
    string           what;

    for (int kind = 0; kind < 3; kind++) begin
      check(slews_idle(), "rate unit or slew busy before the slews a reset meets");
      load_slew(30, 500);
      wait_slew_run(100);
      load_slew(-30, 400);
      wait_slew_announce();
      ticks(20);
      load_slew(20, 300);
      wait_slew_announce();
      ticks(10);
      if (kind == 1) begin
        load_slew(-10, 200);
        ticks(20);
      end else if (kind == 2) begin
        load_freq(wide_t'(CoreAddendNominal), WordBound);
        ticks(5);
      end
      in_flight = m_segments.size();
      check(m_segments.size() == 3 && m_segments[0].ended && m_segments[0].taken != 0 &&
                m_segments[1].ended && m_segments[1].taken == 0 &&
                m_segments[2].ended == (kind == 1) && (m_slew == SlewWait) == (kind == 1),
            $sformatf("reset case %0d: slews in flight not as the case wants", kind));

      core_reset();
      begin_trace();
      if (kind == 0) begin
        what  = "write in the first cycle after reset";
        limit = SlewStartCycles + SlewJobCycles;
      end else if (kind == 1) begin
        what  = "write 40 cycles after reset";
        limit = SlewStartCycles + SlewJobCycles;
        ticks(40);
      end else begin
        what  = "write once the rate unit is idle after reset";
        limit = SlewStartCycles;
        `WAIT_WHILE(rate_busy || m_freq_wait, 1000, "rate unit busy 1,000 cycles after reset")
        ticks(10);
      end
      written = cycle;
      extra   = slew_extra(wide_t'(CoreAddendNominal), 500, 1);
      load_slew(3, 500);
      wait_slew_run(100);
      load_slew(-3, 400);
      wait_slew_announce();
      ticks(50);
      load_slew(0, 500);
      wait_slew_done();
      end_trace();

      check(port_runs.size() == 2, $sformatf("%s: the ports had %0d runs of extras, expected 2",
                                             what, port_runs.size()));
      check_port_run(what, 0, extra, -1, -1);
      check_port_run(what, 1, slew_extra(wide_t'(CoreAddendNominal), 400, -1), -1, -1);
      compare_runs(what, -1, 0);
      if (written + 1 == trace_start) begin
        check(active_at(trace_start), $sformatf("%s: slew_active not set from the write", what));
      end else begin
        for (longint unsigned at = trace_start; at <= written; at++) begin
          check(!active_at(at), $sformatf("%s: slew_active set %0d cycles after reset", what,
                                          at - trace_start));
        end
        check(active_at(written + 1), $sformatf("%s: slew_active not set from the write", what));
      end
      reached = (time_runs.size() != 0) ? int'(time_runs[0].start - written) : 0;
      check(time_runs.size() != 0 && reached <= limit, $sformatf(
            "%s: time took the extra %0d cycles after it, limit %0d", what, reached, limit));
      $display("tb_phc: reset with %0d slews in flight, %s, at time %0d cycles on (limit %0d)",
               in_flight, what, reached, limit);
    end
  endtask

  // Model state as the unit leaves a core reset
  task automatic reset_model();
    m_next                   = 0;
    m_now                    = 0;
    m_epoch                  = '0;
    m_prev_offset            = 0;
    m_epoch_bump             = 1'b0;
    m_base                   = wide_t'(CoreAddendNominal);
    m_base_applied           = wide_t'(CoreAddendNominal);
    m_word                   = 0;
    m_ramp                   = 0;
    m_ramp_jobs              = 0;
    m_first_step             = 1'b1;
    lead_current             = 0;
    lead_trail               = 0;
    lead_applied             = 0;
    m_freq_wait              = 1'b1;
    m_freq_cycle             = 0;
    m_freq_idle              = 0;
    m_slew                   = SlewIdle;
    m_slew_sign              = 1;
    m_slew_offset            = 0;
    m_slew_total             = 0;
    m_slew_rate              = 1;
    m_slew_cycle             = 0;
    m_slew_deadline          = 0;
    m_slew_in_ramp           = 1'b0;
    m_slew_late              = 1'b0;
    m_slew_replacing         = 1'b0;
    m_slew_base              = wide_t'(CoreAddendNominal);
    m_slew_timed             = 1'b0;
    m_slew_computed_cycle    = 0;
    m_slew_ports_cycle       = 0;
    m_start_delay            = 0;
    m_segments.delete();
    m_linger                 = 0;
    m_restart_window         = 0;
    m_restart_sign           = 1;
    m_restart_rate           = 1;
    m_restart_offset         = 0;
    m_restart_total          = 0;
    m_restart_cycle          = 0;
    m_restart_deadline       = 0;
    m_restart_replacing      = 1'b0;
    m_restart_base           = wide_t'(CoreAddendNominal);
    m_restart_due            = 1'b0;
    foreach (port_history[i]) begin
      port_history[i] = 0;
    end
    prev_observed_next       = 0;
    direct_ready             = 1'b0;
    direct_start             = 0;
    last_time_extra          = 0;
    m_slew_busy              = 1'b0;
    m_busy_cycle             = 0;
    m_active_track           = 1'b0;
    m_rate_moved             = 1'b0;
    active_quiet             = 0;
    m_end_cycles.delete();
    m_pending                = 1'b0;
    m_armed                  = 1'b0;
    m_refuse_next            = 1'b0;
    model_live               = 1'b0;
    prev_addend              = CoreAddendNominal;
    applied_addend           = CoreAddendNominal;
    base_trail               = wide_t'(CoreAddendNominal);
    applied_base             = wide_t'(CoreAddendNominal);
    prev_rate_offset         = '0;
    m_idle_load              = 1'b0;
    m_slew_between           = 1'b0;
    m_slew_gap               = 0;
    m_ramp_ended             = 1'b0;
    m_ramp_end_cycle         = 0;
    m_slew_idle              = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      echo_armed[p] = 1'b0;
    end
  endtask

  // A scenario that failed ends the run, because a design that goes wrong
  // early can leave later scenarios waiting on bounds that take the
  // simulator far past the run's time limit
  task automatic stop_if_failed(input string scenario);
    if (failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_phc: stopped after %s failed", scenario);
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned phases;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    text_timing = $test$plusargs("text_timing");

    passed                   = 0;
    failed                   = 0;
    cycle                    = 0;
    worst_addend_error       = 0.0;
    addend_words             = 0;
    addend_saturated         = 0;
    rollovers                = 0;
    steps_applied            = 0;
    slews_done               = 0;
    refusals                 = 0;
    steps_unstepped_rollover = 0;
    steps_stepped_rollover   = 0;

    addend_base              = CoreAddendNominal;
    freq_adj                 = '0;
    freq_load                = 1'b0;
    step_value               = '0;
    step_load                = 1'b0;
    set_sec                  = '0;
    set_ns                   = '0;
    set_load                 = 1'b0;
    servo_step               = '0;
    servo_step_load          = 1'b0;
    slew_offset              = '0;
    slew_rate                = '0;
    slew_load                = 1'b0;
    step_echo                = '0;
    port_included            = '0;

    m_ramp_steps             = 0;
    m_idle_ready             = -1;
    m_cancel_cycle           = 0;
    m_write_cycle            = 0;
    slew_collisions          = 0;
    slews_timed              = 0;
    freq_restarts            = 0;
    freq_kept                = 0;
    m_last_had               = 0;
    m_last_taken             = 0;
    m_last_lingered          = 0;
    m_last_used_up           = 1'b0;
    m_last_natural           = 1'b0;
    ports_sum                = 0;
    time_sum                 = 0;
    direct_extras            = 0;
    direct_partials          = 0;
    direct_missed            = 0;
    direct_missed_sum        = 0;
    worst_active_rise        = 0;
    worst_active_fall        = 0;
    worst_active_early       = 0;
    worst_active_quiet       = 0;
    worst_linger             = 0;
    stops_from_run           = 0;
    stops_from_lead          = 0;
    stops_in_tail            = 0;
    stops_by_zero            = 0;
    natural_ends             = 0;
    slew_restarts            = 0;
    slew_writes              = 0;
    worst_replace_start      = 0;
    worst_start              = 0;
    worst_start_relaxed      = 0;
    slew_base_max            = wide_t'(CoreAddendNominal);
    trace_on                 = 1'b0;
    trace_start              = 0;
    fall_earliest            = 1 << 30;
    fall_latest              = -(1 << 30);
    most_ended_in_lead       = 0;
    longest_chain            = 0;
    m_idle_first_step        = -1;
    m_idle_slew_start        = -1;
    reset_model();

    rst_n                    = 1'b0;
    repeat (3) @(negedge clk);
    #1 rst_n = 1'b1;
    model_live   = 1'b1;
    m_freq_cycle = cycle;

    // Out of reset time starts at zero with the nominal addend
    tick();
    check(time_now == '0, "time_now after reset");
    settle_freq();
    test_sec_wrap();

    test_ramp();
    test_addend_accuracy();
    test_steps();
    test_refusal();
    stop_if_failed("test_refusal");
    test_echo_wait();
    stop_if_failed("test_echo_wait");
    test_slew();
    stop_if_failed("test_slew");
    test_slew_replace();
    stop_if_failed("test_slew_replace");
    test_slew_handover();
    stop_if_failed("test_slew_handover");
    test_slew_random();
    stop_if_failed("test_slew_random");
    test_slew_bounds(1);
    stop_if_failed("test_slew_bounds");
    test_slew_bounds(-1);
    stop_if_failed("test_slew_bounds");
    test_slew_dense();
    stop_if_failed("test_slew_dense");
    test_slew_active();
    stop_if_failed("test_slew_active");
    test_slew_boundary();
    stop_if_failed("test_slew_boundary");
    test_slew_stale_remainder();
    stop_if_failed("test_slew_stale_remainder");
    test_slew_rate_held();
    stop_if_failed("test_slew_rate_held");
    test_slew_freq_restart();
    stop_if_failed("test_slew_freq_restart");
    test_slew_active_bit();
    stop_if_failed("test_slew_active_bit");
    test_slew_queue();
    stop_if_failed("test_slew_queue");
    test_slew_reset();
    stop_if_failed("test_slew_reset");
    test_rollover_phases();
    stop_if_failed("test_rollover_phases");

    phases = 0;
    for (int i = 0; i < 256; i++) begin
      if (rollover_phase_seen[i]) begin
        phases++;
      end
    end
    check(addend_words >= 1000, "too few frequency words");
    check(rollovers >= 100, "too few second rollovers");
    check(slews_done >= 6, "too few slews");
    check(stops_from_run >= 50 && stops_from_lead >= 50 && stops_in_tail >= 5 &&
              stops_by_zero >= 10 && natural_ends >= 50 && slew_restarts >= 20,
          "too few slew replacements of some kind");
    if (direct_missed != 0) begin
      fail_summary($sformatf(
                   "time missed %0d slew extras that the ports were given, %.6f ns in all",
                   direct_missed, ns_of(direct_missed_sum)));
    end
    check(steps_unstepped_rollover >= 3, "too few steps applied in a second rollover cycle");
    check(steps_stepped_rollover >= 3, "too few stepped times rolling over at T");

    $display("tb_phc: %0d frequency words, worst addend error %f LSB, %0d saturated", addend_words,
             worst_addend_error, addend_saturated);
    $display("tb_phc: %0d rollovers at %0d distinct ns phases, %0d steps, %0d slews, %0d refusals",
             rollovers, phases, steps_applied, slews_done, refusals);
    $display("tb_phc: %0d steps in a rollover cycle, %0d stepped times rolling over at T",
             steps_unstepped_rollover, steps_stepped_rollover);
    $display("tb_phc: %0d slew writes, %0d ended in the run, %0d in the lead, %0d by zero",
             slew_writes, stops_from_run, stops_from_lead, stops_by_zero);
    $display("tb_phc: %0d ended by the rule, %0d writes after that, %0d computations restarted",
             natural_ends, stops_in_tail, slew_restarts);
    $display("tb_phc: %0d restarts as the extra was ready, an ended extra gone within %0d cycles",
             slew_collisions, worst_linger);
    $display("tb_phc: %0d extras of idle writes with the ports 85 cycles on",
             slews_timed);
    $display("tb_phc: %0d frequency writes restarted a slew's computation, %0d came after it",
             freq_restarts, freq_kept);
    $display("tb_phc: at most %0d slews ended within one lead, longest chain %0d slews",
             most_ended_in_lead, longest_chain);
    $display("tb_phc: time took a new extra at most %0d cycles after its write (limit %0d)",
             worst_start, SlewStartCycles);
    $display("tb_phc: with a frequency computation %0d (limit %0d), after a replacement %0d",
             worst_start_relaxed, SlewStartCycles + SlewJobCycles, worst_replace_start);
    $display("tb_phc: time took %0d slew extras 256 cycles after the ports, %0d last ones in part",
             direct_extras, direct_partials);
    $display("tb_phc: %0d extras the ports had were missed", direct_missed);
    $display("tb_phc: slew_active followed in %0d rising and %0d falling, %0d early",
             worst_active_rise, worst_active_fall, worst_active_early);
    $display("tb_phc: slew_active held through %0d cycles in which time took no extra",
             worst_active_quiet);
    $display("tb_phc: directed slews, slew_active cleared %0d..%0d cycles after time's last extra",
             fall_earliest, fall_latest);
    $display("%0d cycles of a budget of %0d", clock_cycles, CycleBudget);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_phc failed");
    end
    $finish;
  end

  // Cycle watchdog
  localparam longint unsigned CycleBudget = 100_000_000;
  longint unsigned clock_cycles = 0;

  always @(posedge clk) begin
    clock_cycles++;
    if (clock_cycles > CycleBudget) begin
      $fatal(1, "tb_phc: still running after %0d cycles", CycleBudget);
    end
  end

endmodule

`undef WAIT_WHILE
