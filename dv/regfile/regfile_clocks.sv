// Core and port clocks of the register file test, 2.778 ns and 2.56 ns
//
// The port clock's first edge comes a little later, so that the edges of
// the two drift past each other.
module regfile_clocks (
  output logic core_clk,
  output logic port_clk
);
  timeunit 1ns; timeprecision 1fs;

  initial begin
    core_clk = 1'b0;
    forever #1.3885ns core_clk = ~core_clk;
  end

  initial begin
    port_clk = 1'b0;
    #0.37ns;
    forever #1.28ns port_clk = ~port_clk;
  end

endmodule
