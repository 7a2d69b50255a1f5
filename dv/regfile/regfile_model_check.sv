// Directed check of the macro model's unknown enables, addresses and masks
module regfile_model_check (
  output logic        done,
  output int unsigned passed,
  output int unsigned failed
);
  timeunit 1ns; timeprecision 1fs;

  localparam int unsigned Words = 8;
  localparam int unsigned Width = 8;

  logic             clk;
  logic             wen;
  logic [      2:0] waddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] wmask;
  logic             ren;
  logic [      2:0] raddr;
  logic [Width-1:0] rdata;

  elt_regfile_macro_model #(
    .Words(Words),
    .Width(Width)
  ) u_model (
    .wclk     (clk),
    .wen_in   (wen),
    .waddr_in (waddr),
    .wdata_in (wdata),
    .wmask_in (wmask),
    .rclk     (clk),
    .ren_in   (ren),
    .raddr_in (raddr),
    .rdata_out(rdata)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[model] FAIL at %0t: %s", $realtime, what);
    end
  endfunction

  task automatic write(input logic enable, input logic [2:0] row, input logic [Width-1:0] data,
                       input logic [Width-1:0] mask);
    @(negedge clk);
    wen   <= enable;
    waddr <= row;
    wdata <= data;
    wmask <= mask;
    @(negedge clk);
    wen <= 1'b0;
  endtask

  task automatic read(input logic enable, input logic [2:0] row, output logic [Width-1:0] data);
    @(negedge clk);
    ren   <= enable;
    raddr <= row;
    @(negedge clk);
    ren <= 1'b0;
    data = rdata;
  endtask

`ifdef VERILATOR
  // Every check here is of unknown values, which a two-state simulator has not
  initial begin
    done   = 1'b0;
    passed = 0;
    failed = 0;
    $display("[model] unknown-value checks of the macro model skipped, the simulator is two-state");
    done = 1'b1;
  end
`else
  initial begin
    logic [Width-1:0] data;
    done = 1'b0;
    wen  = 1'b0;
    ren  = 1'b0;

    // Unknown at power-up
    read(1'b1, 3'd5, data);
    check(data === 'x, $sformatf("row 5 at power-up read 0x%h", data));

    for (int row = 0; row < Words; row++) begin
      write(1'b1, 3'(row), 8'(8'h10 + row), '1);
    end
    read(1'b1, 3'd3, data);
    check(data === 8'h13, $sformatf("row 3 read 0x%h", data));

    // Mask: only the bits given are written
    write(1'b1, 3'd3, 8'hFF, 8'h0F);
    read(1'b1, 3'd3, data);
    check(data === 8'h1F, $sformatf("masked write gave 0x%h", data));

    // Unknown enable: the addressed row is spoiled under the mask only
    write(1'bx, 3'd2, 8'h00, 8'hF0);
    read(1'b1, 3'd2, data);
    check(data === 8'bxxxx_0010, $sformatf("unknown enable left row 2 at %b", data));
    read(1'b1, 3'd1, data);
    check(data === 8'h11, $sformatf("unknown enable reached row 1, %b", data));

    // Unknown address: every row is spoiled under the mask
    write(1'b1, 3'bx1x, 8'h00, 8'h01);
    for (int row = 0; row < Words; row++) begin
      read(1'b1, 3'(row), data);
      check(data[0] === 1'bx && data[3:1] === (row == 3 ? 3'b111 : 3'(row >> 1)), $sformatf(
            "unknown address left row %0d at %b", row, data));
    end

    // Unknown read enable or address, and an edge without a read
    read(1'bx, 3'd4, data);
    check(data === 'x, $sformatf("unknown read enable gave %b", data));
    read(1'b1, 3'bxx0, data);
    check(data === 'x, $sformatf("unknown read address gave %b", data));
    read(1'b0, 3'd4, data);
    check(data === 'x, $sformatf("edge without a read gave %b", data));

    // Data lands 218 ps after the read edge
    @(negedge clk);
    ren   <= 1'b1;
    raddr <= 3'd4;
    @(posedge clk);
    ren <= 1'b0;
    #0.2ns;
    check(rdata === 'x, "read data before 218 ps");
    #0.02ns;
    check(rdata[7:4] === 4'h1, $sformatf("read data after 218 ps is %b", rdata));

    done = 1'b1;
  end
`endif

endmodule
