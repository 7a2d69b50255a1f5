// Handshake register for a quasi-static bundle
module elt_sync_handshake #(
  parameter type data_t = logic [31:0],
  parameter data_t ResetValue = '0
) (
  input  logic  src_clk,
  input  logic  src_rst_n,
  input  logic  src_load,
  input  data_t src_data,
  output logic  src_busy,
  input  logic  dst_clk,
  input  logic  dst_rst_n,
  output data_t dst_data,
  output logic  dst_update
);

endmodule
