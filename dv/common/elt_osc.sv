`timescale 1ns / 1fs
// Oscillator with frequency offset, drift and stop
module elt_osc #(
    parameter real FreqMhz = 360.0,
    parameter real StartNs = 0.0
) (
    output logic clk
);

  real     ppm;
  real     drift_ppm_per_us;
  real     ppm_limit;
  bit      running;
  real     period_ns;
  realtime next_edge;
  longint  rising_edges;
  int      burst_edges;
  int      burst_run;
  real     burst_pause_ns;

  function automatic void set_ppm(real value);
    ppm = value;
  endfunction

  function automatic void set_drift(real ppm_per_us, real limit);
    drift_ppm_per_us = ppm_per_us;
    ppm_limit = limit;
  endfunction

  function automatic void stop();
    running = 0;
  endfunction

  function automatic void start();
    running = 1;
  endfunction

  // Bursts of run_edges rising edges with a pause between them, or a steady
  // clock again with run_edges 0
  function automatic void set_burst(int run_edges, real pause_ns);
    burst_run = run_edges;
    burst_pause_ns = pause_ns;
    burst_edges = 0;
  endfunction

  // Edges are placed on an exact running phase so that rounding to the
  // time precision never accumulates into a frequency error.
  initial begin
    clk = 1'b0;
    ppm = 0.0;
    drift_ppm_per_us = 0.0;
    ppm_limit = 100.0;
    running = 1;
    rising_edges = 0;
    burst_edges = 0;
    burst_run = 0;
    burst_pause_ns = 0.0;
    next_edge = StartNs;
    forever begin
      period_ns = 1000.0 / (FreqMhz * (1.0 + ppm * 1.0e-6));
      next_edge = next_edge + period_ns / 2.0;
      if (next_edge > $realtime) #(next_edge - $realtime);
      clk = ~clk;
      if (clk) begin
        rising_edges++;
        burst_edges++;
        ppm = ppm + drift_ppm_per_us * period_ns * 1.0e-3;
        if (ppm > ppm_limit || ppm < -ppm_limit) begin
          drift_ppm_per_us = -drift_ppm_per_us;
          ppm = (ppm > 0.0) ? ppm_limit : -ppm_limit;
        end
      end else if (!running) begin
        wait (running);
        next_edge = $realtime;
      end else if (burst_run > 0 && burst_edges >= burst_run) begin
        burst_edges = 0;
        #(burst_pause_ns);
        next_edge = $realtime;
      end
    end
  end

endmodule
