// Pins of the platform's fakeregfile macros around the shared model
`ifndef ELT_FAKEREGFILE_SVH
`define ELT_FAKEREGFILE_SVH

`define ELT_FAKEREGFILE(name, words, width) \
  module name ( \
    input  logic                     wclk, \
    input  logic                     wen_in, \
    input  logic [$clog2(words)-1:0] waddr_in, \
    input  logic [        width-1:0] wdata_in, \
    input  logic [        width-1:0] wmask_in, \
    input  logic                     rclk, \
    input  logic                     ren_in, \
    input  logic [$clog2(words)-1:0] raddr_in, \
    output logic [        width-1:0] rdata_out \
  ); \
    elt_regfile_macro_model #( \
      .Words(words), \
      .Width(width) \
    ) u_model ( \
      .wclk     (wclk), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in), \
      .rclk     (rclk), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out) \
    ); \
  endmodule

`endif
