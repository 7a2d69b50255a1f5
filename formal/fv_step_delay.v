// Value of the previous solver step, zero in the first, for harness checks across clocks
module fv_step_delay #(
  parameter Width = 1
) (
  input      [Width-1:0] d,
  output reg [Width-1:0] q
);
  initial q = 0;
  always @($global_clock) q <= d;
endmodule
