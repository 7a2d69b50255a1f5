// Multi-flop bit synchronizer
module elt_sync_bit #(
  parameter int unsigned Width = 1,
  parameter int unsigned Stages = 2,
  parameter logic [Width-1:0] ResetValue = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [Width-1:0] d,
  output logic [Width-1:0] q
);

endmodule
