// Toggle synchronizer: one pulse in the source clock gives one pulse in the destination clock
module elt_sync_pulse #(
  parameter int unsigned Stages = 2
) (
  input  logic src_clk,
  input  logic src_rst_n,
  input  logic src_pulse,
  input  logic dst_clk,
  input  logic dst_rst_n,
  output logic dst_pulse
);

endmodule
