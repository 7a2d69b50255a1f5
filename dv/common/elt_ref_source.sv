`timescale 1ns / 1fs
// Reference pulse source with Gaussian edge jitter
module elt_ref_source (
    output logic ref_out
);

  bit  enable;
  real period_ns;
  real width_ns;
  real jitter_rms_ns;
  real offset_ns;

  // Sum of twelve uniforms, close enough to a unit normal
  function automatic real normal();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom) / 4294967296.0;
    return sum - 6.0;
  endfunction

  initial begin
    real edge_at;
    real wait_ns;
    ref_out = 1'b0;
    enable = 0;
    period_ns = 100_000.0;
    width_ns = 1_000.0;
    jitter_rms_ns = 1.0;
    offset_ns = 0.0;
    edge_at = 0.0;
    forever begin
      wait (enable);
      edge_at = edge_at + period_ns;
      if (edge_at + offset_ns + 5.0 * jitter_rms_ns < $realtime) begin
        edge_at = $realtime + period_ns;
      end
      wait_ns = edge_at + offset_ns + jitter_rms_ns * normal() - $realtime;
      if (wait_ns > 0.0) #(wait_ns);
      ref_out = 1'b1;
      #(width_ns);
      ref_out = 1'b0;
    end
  end

endmodule
