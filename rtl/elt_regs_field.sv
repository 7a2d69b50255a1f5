// RW register field written through one clock gate per byte lane
module elt_regs_field
  import elt_pkg::*;
#(
  parameter int unsigned Width = 32,
  parameter int unsigned Offset = 0,
  parameter logic [ApbDataWidth-1:0] ResetWord = '0,
  localparam int unsigned Lanes = ApbDataWidth / 8
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic [       Lanes-1:0] write,
  input  logic [ApbDataWidth-1:0] data,
  output logic [ApbDataWidth-1:0] value
);

  // Bits outside the field read 0
  if (Offset > 0) begin : g_low_zero
    assign value[Offset-1:0] = '0;
  end
  if (Offset + Width < ApbDataWidth) begin : g_high_zero
    assign value[ApbDataWidth-1:Offset+Width] = '0;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned LaneLow = 8 * lane;
    localparam int unsigned LaneHigh = 8 * lane + 7;
    localparam int unsigned Low = (LaneLow > Offset) ? LaneLow : Offset;
    localparam int unsigned High = (LaneHigh < Offset + Width - 1) ? LaneHigh : Offset + Width - 1;

    if (Low <= High) begin : g_bits
      logic            lane_clk;
      logic [High:Low] lane_q;

      // The gate is held open in reset, so the lane takes its reset value
      // even when rst_n is already low at the first clock and never falls.
      // The lane holds the complement, because the library's flip-flops have
      // only an inverted output and the write data is shared by every field.
      elt_clock_gate u_gate (
        .clk        (clk),
        .enable     (write[lane] | ~rst_n),
        .test_enable(1'b0),
        .gated_clk  (lane_clk)
      );

      always_ff @(posedge lane_clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_q <= ~ResetWord[High:Low];
        end else begin
          lane_q <= ~data[High:Low];
        end
      end

      assign value[High:Low] = ~lane_q;
    end
  end

  // Lanes and data bits outside the field
  logic unused_inputs;
  assign unused_inputs = ^{write, data};

`ifndef SYNTHESIS
  initial begin
    assert (Width >= 1 && Offset + Width <= ApbDataWidth)
    else $error("elt_regs_field: bits %0d to %0d outside the word", Offset, Offset + Width - 1);
  end
`endif

endmodule
