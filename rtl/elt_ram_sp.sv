// Single-port RAM wrapper, 512 x 256 bits
module elt_ram_sp #(
  parameter int unsigned Words = 512,
  parameter int unsigned Width = 256
) (
  input  logic                     clk,
  input  logic                     enable,
  input  logic                     write,
  input  logic [$clog2(Words)-1:0] addr,
  input  logic [Width-1:0]         wdata,
  output logic [Width-1:0]         rdata
);

endmodule
