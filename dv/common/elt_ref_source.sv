`timescale 1ns / 1fs
// GNSS reference pulse source with jitter, phase, period changes and faults
module elt_ref_source (
    output logic ref_out
);

  localparam int MaxEdges = 4096;

  bit enable;
  real period_ns;
  real width_ns;
  real jitter_rms_ns;
  real offset_ns;

  // Faults, each taken by the pulses that follow; a shift is set at least a
  // quarter period ahead of its edge and stays under a quarter period
  int skip_count;
  real shift_next_ns;
  real glitch_after_ns;
  real glitch_width_ns;

  // Nominal (true) and emitted times of every pulse sent
  real nominal_edges[$];
  real actual_edges[$];
  int pulses;
  int skipped;
  int glitches;
  real last_nominal_ns;

  // Sum of twelve uniforms, close enough to a unit normal
  function automatic real normal();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom) / 4294967296.0;
    return sum - 6.0;
  endfunction

  // True edges lie on whole periods plus the phase, counted from time zero,
  // so a source that returns after a loss is back in phase
  function automatic real next_nominal(real after_ns);
    real count;
    count = $floor((after_ns - offset_ns) / period_ns) + 1.0;
    return count * period_ns + offset_ns;
  endfunction

  function automatic void set_period(real value_ns);
    period_ns = value_ns;
  endfunction

  function automatic void skip(int count);
    skip_count += count;
  endfunction

  function automatic void shift_next(real by_ns);
    shift_next_ns = by_ns;
  endfunction

  function automatic void glitch(real after_edge_ns, real glitch_ns);
    glitch_after_ns = after_edge_ns;
    glitch_width_ns = glitch_ns;
  endfunction

  function automatic void clear_record();
    nominal_edges.delete();
    actual_edges.delete();
  endfunction

  // Nominal edge nearest a time, for offsets against true time
  function automatic real nearest_nominal(real t_ns);
    real count;
    count = $floor((t_ns - offset_ns) / period_ns + 0.5);
    return count * period_ns + offset_ns;
  endfunction

  initial begin
    real nominal;
    real actual;
    real wait_ns;
    ref_out = 1'b0;
    enable = 0;
    period_ns = 100_000.0;
    width_ns = 1_000.0;
    jitter_rms_ns = 1.0;
    offset_ns = 0.0;
    skip_count = 0;
    shift_next_ns = 0.0;
    glitch_after_ns = -1.0;
    glitch_width_ns = 0.0;
    pulses = 0;
    skipped = 0;
    glitches = 0;
    last_nominal_ns = -1.0e12;
    forever begin
      wait (enable);

      // Next edge on the grid, never before the last one plus a width
      nominal = next_nominal($realtime + 5.0 * jitter_rms_ns);
      if (nominal < last_nominal_ns + width_ns) nominal = next_nominal(last_nominal_ns + width_ns);
      wait_ns = nominal - 0.25 * period_ns - $realtime;
      if (wait_ns > 0.0) #(wait_ns);
      wait_ns = nominal + ((shift_next_ns < 0.0) ? shift_next_ns : 0.0) - 6.0 * jitter_rms_ns -
          $realtime;
      if (wait_ns > 0.0) #(wait_ns);
      if (!enable) continue;
      last_nominal_ns = nominal;

      // Missing pulse
      if (skip_count > 0) begin
        skip_count--;
        skipped++;
        #(6.0 * jitter_rms_ns + width_ns);
        continue;
      end

      // Displaced and jittered edge
      actual = nominal + shift_next_ns + jitter_rms_ns * normal();
      shift_next_ns = 0.0;
      wait_ns = actual - $realtime;
      if (wait_ns > 0.0) #(wait_ns);
      ref_out = 1'b1;
      pulses++;
      if (nominal_edges.size() >= MaxEdges) begin
        void'(nominal_edges.pop_front());
        void'(actual_edges.pop_front());
      end
      nominal_edges.push_back(nominal);
      actual_edges.push_back($realtime);
      #(width_ns);
      ref_out = 1'b0;

      // Short extra pulse after this one
      if (glitch_after_ns > width_ns) begin
        #(glitch_after_ns - width_ns);
        ref_out = 1'b1;
        #(glitch_width_ns);
        ref_out = 1'b0;
        glitches++;
        glitch_after_ns = -1.0;
      end
    end
  end

endmodule
