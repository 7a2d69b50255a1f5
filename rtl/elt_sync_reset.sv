// Reset synchronizer, release always synchronous, assertion optionally synchronous
module elt_sync_reset #(
  parameter int unsigned Stages = 2,
  parameter bit SyncAssert = 1'b0
) (
  input  logic clk,
  input  logic rst_n_in,
  output logic rst_n_out
);

endmodule
