// Servo reference model in double precision
package elt_servo_model_pkg;
  import elt_pkg::*;

  typedef enum int {
    ServoIgnored,
    ServoUpdated,
    ServoStepped
  } servo_result_e;

  // Internal values are in 2^-16 of a frequency LSB
  localparam real InternalPerLsb = 65536.0;
  localparam longint OffsetMax = 64'sd2147483647;
  localparam longint OffsetMin = -64'sd2147483648;

  class elt_servo_model;
    // Settings
    bit               enable;
    bit               host_source;
    real              kp;
    real              ki;
    real              clamp;
    longint           step_threshold;
    longint           lock_threshold;
    int               lock_limit;

    // Loop state
    elt_servo_state_e state;
    real              integral;
    real              average;
    real              freq;
    int               lock_count;
    longint           last_offset;
    int               host_word;

    // Last step, as the PHC receives it
    longint           step_sec;
    longint           step_ns;

    // Counters
    int               updates;
    int               steps;
    int               state_changes;
    int               lock_updates;

    function new();
      reset();
    endfunction

    function void reset();
      enable = 0;
      host_source = 0;
      kp = 0.0;
      ki = 0.0;
      clamp = 0.0;
      step_threshold = 0;
      lock_threshold = 0;
      lock_limit = 1;
      state = ServoFreeRun;
      integral = 0.0;
      average = 0.0;
      freq = 0.0;
      lock_count = 0;
      last_offset = 0;
      host_word = 0;
      step_sec = 0;
      step_ns = 0;
      updates = 0;
      steps = 0;
      state_changes = 0;
      lock_updates = 0;
    endfunction

    function real saturate(real value);
      if (value > clamp) return clamp;
      if (value < -clamp) return -clamp;
      return value;
    endfunction

    function void enter(elt_servo_state_e next);
      if (next != state) state_changes++;
      state = next;
    endfunction

    // Settings from the registers; enable edges move the state
    function void configure(elt_servo_cfg_t cfg);
      bit was_enabled;
      was_enabled = enable;
      kp = real'(cfg.kp);
      ki = real'(cfg.ki);
      clamp = real'(cfg.clamp) * InternalPerLsb;
      step_threshold = longint'(cfg.step_threshold);
      lock_threshold = longint'(cfg.lock_threshold);
      lock_limit = (cfg.lock_count == 0) ? 1 : int'(cfg.lock_count);
      enable = cfg.enable;
      host_source = cfg.host_source;
      if (was_enabled && !enable) begin
        enter(ServoFreeRun);
        freq = real'(host_word);
      end else if (!was_enabled && enable) begin
        integral   = saturate(real'(host_word) * InternalPerLsb);
        lock_count = 0;
        enter(ServoAcquire);
      end else if (enable && state == ServoHoldover && host_source) begin
        leave_holdover();
      end
    endfunction

    // The host's FREQ_ADJ word, applied only in free-run
    function void host_freq(int word);
      host_word = word;
      if (state == ServoFreeRun) freq = real'(word);
    endfunction

    function void leave_holdover();
      integral   = average;
      lock_count = 0;
      enter(ServoAcquire);
    endfunction

    // Reference lost or back, as the reference unit reports it
    function void reference_lost(bit lost);
      if (lost && state == ServoLocked && !host_source) begin
        enter(ServoHoldover);
        freq = average / InternalPerLsb;
      end else if (!lost && state == ServoHoldover) begin
        leave_holdover();
      end
    endfunction

    // One sample X (2^-8 ns); step_busy when the PHC has a step pending
    function servo_result_e sample (longint offset, bit from_host, bit step_busy);
      longint saturated;
      longint magnitude;
      longint rounded;
      real    proportional;
      real    integral_term;
      real    next_integral;
      real    value;
      real    output_value;
      if (!enable || state inside {ServoFreeRun, ServoHoldover}) return ServoIgnored;
      if (from_host != host_source || step_busy) return ServoIgnored;
      saturated   = offset > OffsetMax ? OffsetMax : (offset < OffsetMin ? OffsetMin : offset);
      last_offset = saturated;

      // Step path
      magnitude   = offset < 0 ? -offset : offset;
      if (step_threshold != 0 && magnitude > step_threshold * 256) begin
        rounded = (magnitude + 128) / 256;
        if (offset > 0) begin
          step_sec = -1;
          step_ns  = 64'sd1_000_000_000 - rounded;
        end else begin
          step_sec = 0;
          step_ns  = rounded;
        end
        steps++;
        lock_count = 0;
        enter(ServoAcquire);
        return ServoStepped;
      end

      // PI update with anti-windup
      proportional = kp * real'(saturated) * 16.0;
      integral_term = ki * real'(saturated);
      next_integral = saturate(integral - integral_term);
      value = next_integral - proportional;
      output_value = saturate(value);
      if (value >= -clamp && value <= clamp) integral = next_integral;
      freq = output_value / InternalPerLsb;
      updates++;

      // States
      magnitude = saturated < 0 ? -saturated : saturated;
      if (state == ServoAcquire) begin
        if (magnitude <= lock_threshold) begin
          if (lock_count < 255) lock_count++;
        end else begin
          lock_count = 0;
        end
        if (lock_count >= lock_limit) begin
          average = output_value;
          enter(ServoLocked);
        end
      end else begin
        lock_updates++;
        average = average + (output_value - average) / 16.0;
        if (magnitude > 4 * lock_threshold) begin
          lock_count = 0;
          enter(ServoAcquire);
        end
      end
      return ServoUpdated;
    endfunction

    // Addend for the model's frequency, unrounded, in addend LSBs
    static function real addend_exact(longint base, real word);
      return real'(base) + real'(base) * word * (1.0 / 65536.0) * 1.0e-6;
    endfunction

    // The rate rule applied to a frequency word
    static function longint addend_of_word(longint base, int word);
      real exact;
      exact = real'(base) * real'(word) * (1.0 / 65536.0) * 1.0e-6;
      return base + longint'($rtoi(exact + (exact >= 0 ? 0.5 : -0.5)));
    endfunction

    // Error of a design word against the model, in addend LSBs
    function real addend_error(longint base, int word);
      real error;
      error = real'(addend_of_word(base, word)) - addend_exact(base, freq);
      return error < 0.0 ? -error : error;
    endfunction
  endclass

endpackage
