// Clock gate wrapper (latch-based integrated clock gate)
module elt_clock_gate (
  input  logic clk,
  input  logic enable,
  input  logic test_enable,
  output logic gated_clk
);

endmodule
