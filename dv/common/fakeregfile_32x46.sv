`timescale 1ns / 1fs
// Simulation model of the ASAP7 platform's fakeregfile_32x46 macro
//
// One write port on wclk with a bit mask, one read port on rclk. A read returns
// its row 218 ps after the rising read edge, as the platform's Liberty gives,
// and the output goes unknown after a read edge without a read and for a read
// of the row written at the same instant.
// Contents are unknown at power-up.
module fakeregfile_32x46 #(
  parameter realtime ClockToOutput = 0.218ns
) (
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 4:0] waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in,
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 4:0] raddr_in,
  output logic [45:0] rdata_out
);

  logic [45:0] memory[32];
  realtime     write_time = -1.0;
  logic [ 4:0] write_addr;

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      write_time = $realtime;
      write_addr = waddr_in;
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(write_time == $realtime && write_addr == raddr_in)) begin
      rdata_out <= #(ClockToOutput) memory[raddr_in];
    end else begin
      rdata_out <= #(ClockToOutput) 'x;
    end
  end

  a_write_known :
  assert property (@(posedge wclk) !$isunknown(wen_in) && (!wen_in || !$isunknown(waddr_in)))
  else $error("fakeregfile_32x46: unknown write enable or address");

  a_read_known :
  assert property (@(posedge rclk) !$isunknown(ren_in) && (!ren_in || !$isunknown(raddr_in)))
  else $error("fakeregfile_32x46: unknown read enable or address");

endmodule
