`timescale 1ns / 1fs
// Behaviour shared by the models of the platform's fakeregfile macros
//
// One write port and one read port, each on its own clock, inputs sampled at
// the rising edge. A read returns its row ClockToOutput after the read edge,
// and the output is unknown after a read edge without a read. The array is
// unknown at power-up. A write with an unknown enable or address makes
// unknown every row it could have reached, under the mask. A read of a row
// whose write edge lies within CollisionWindow of the read edge, on either
// side, returns unknown.
module elt_regfile_macro_model #(
  parameter int unsigned Words           = 32,
  parameter int unsigned Width           = 46,
  parameter realtime     ClockToOutput   = 0.218ns,
  parameter realtime     CollisionWindow = 0.050ns
) (
  input  logic                     wclk,
  input  logic                     wen_in,
  input  logic [$clog2(Words)-1:0] waddr_in,
  input  logic [        Width-1:0] wdata_in,
  input  logic [        Width-1:0] wmask_in,
  input  logic                     rclk,
  input  logic                     ren_in,
  input  logic [$clog2(Words)-1:0] raddr_in,
  output logic [        Width-1:0] rdata_out
);

  localparam int unsigned AddrWidth = $clog2(Words);

  logic        [    Width-1:0] memory              [Words];

  // Last edge of each port that touched the array
  realtime                     write_time = -1.0ns;
  logic        [AddrWidth-1:0] write_row;
  realtime                     read_time = -1.0ns;
  logic        [AddrWidth-1:0] read_row;
  bit                          read_pending;
  int unsigned                 read_count;
  int unsigned                 collided_read;

  function automatic bit near(realtime a, realtime b);
    return (a >= b ? a - b : b - a) <= CollisionWindow;
  endfunction

  // Write port
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
        memory[waddr_in] = (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        for (int row = 0; row < Words; row++) begin
          if ($isunknown(waddr_in) || waddr_in == AddrWidth'(row)) begin
            memory[row] = (memory[row] & ~wmask_in) | ({Width{1'bx}} & wmask_in);
          end
        end
      end

      // A read edge just before this one, of the same row, returns unknown
      write_time = $realtime;
      write_row  = waddr_in;
      if (read_pending && near(
              read_time, write_time
          ) && ($isunknown(
              waddr_in
          ) || waddr_in === read_row)) begin
        collided_read = read_count;
      end
    end
  end

  // Read port
  always @(posedge rclk) begin
    logic        [Width-1:0] data;
    int unsigned             this_read;

    read_count++;
    this_read = read_count;
    read_time = $realtime;
    read_row = raddr_in;
    read_pending = ren_in === 1'b1 && !$isunknown(raddr_in);
    data = read_pending ? memory[raddr_in] : 'x;
    if (read_pending && near(
            write_time, read_time
        ) && ($isunknown(
            write_row
        ) || write_row === raddr_in)) begin
      collided_read = this_read;
    end

    // The output waits out the window, so that a write edge after this one
    // can still spoil it
    fork
      begin
        #(ClockToOutput);
        rdata_out = (collided_read == this_read) ? 'x : data;
      end
    join_none
  end

endmodule
