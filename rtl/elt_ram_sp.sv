// Single-port RAM wrapper, 512 x 256 bits
//
// Read data is valid in the cycle after a read (enable high, write low) and
// undefined otherwise, because the macros drive unknown data while disabled.
// There is no write mask.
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

`ifdef ELT_ASAP7_MACROS
  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);

  logic [1:0][MacroWidth-1:0] half_rdata;
  logic                       half_select_q;

  // One macro per address half
  for (genvar h = 0; h < 2; h++) begin : g_half
    fakeram7_256x256 u_macro (
      .clk    (clk),
      .ce_in  (enable && addr[AddrWidth-1] == 1'(h)),
      .we_in  (write),
      .addr_in(addr[MacroAddrWidth-1:0]),
      .wd_in  (wdata),
      .rd_out (half_rdata[h])
    );
  end

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      half_select_q <= addr[AddrWidth-1];
    end
  end

  assign rdata = half_rdata[half_select_q];

`ifndef SYNTHESIS
  if (Words != 2 * MacroWords || Width != MacroWidth) begin : g_bad_shape
    $error("elt_ram_sp with macros supports only 512 x 256");
  end
`endif

`else
  logic [Width-1:0] memory  [Words];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory[addr] <= wdata;
      end else begin
        rdata_q <= memory[addr];
      end
    end
  end

  assign rdata = rdata_q;
`endif

`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge clk) enable |-> !$isunknown({write, addr}))
  else $error("RAM access with unknown address or write");
`endif

endmodule
