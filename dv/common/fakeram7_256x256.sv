`timescale 1ns / 1fs
// Simulation model of the ASAP7 platform's fakeram7_256x256 macro
//
// One port, no write mask. Inputs are sampled at the rising clock edge and a
// read returns its word 218 ps after the edge, as the platform's Liberty
// gives. In every other cycle the output goes unknown, so that logic which
// reads rd_out outside the cycle after a read shows up as X in the bench.
module fakeram7_256x256 #(
  parameter realtime ClockToOutput = 0.218ns
) (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  localparam int unsigned Words = 256;

  logic [255:0] memory[Words];

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= #(ClockToOutput) memory[addr_in];
    end else begin
      rd_out <= #(ClockToOutput) 'x;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      memory[addr_in] <= wd_in;
    end
  end

  // An unknown control or address while enabled would corrupt the array
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(ce_in))
  else $error("fakeram7_256x256: unknown enable");

  a_access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("fakeram7_256x256: unknown write or address");

endmodule
