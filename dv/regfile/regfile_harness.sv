// One register file shape with random writes and reads against a model array
module regfile_harness #(
  parameter int unsigned Words      = 16,
  parameter int unsigned Width      = 80,
  parameter int unsigned Operations = 4000,
  // Share of reads aimed at the row written at the same edge, in percent,
  // for a harness whose two clocks are one
  parameter int unsigned HitPercent = 0
) (
  input  logic        wr_clk,
  input  logic        rd_clk,
  output logic        done,
  output int unsigned passed,
  output int unsigned failed
);
  timeunit 1ns; timeprecision 1fs;

  localparam int unsigned AddrWidth = $clog2(Words);
  localparam string Name = $sformatf("%0dx%0d", Words, Width);
  // Edges of the two ports closer than this may meet inside the macros'
  // setup and hold window, so such a read may return either row or unknown
  localparam realtime Window = 0.050ns;
  localparam int unsigned MaxMessages = 20;

  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [    Width-1:0] wr_data;
  logic [    Width-1:0] wr_mask;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [    Width-1:0] rd_data;

  elt_regfile #(
    .Words(Words),
    .Width(Width)
  ) u_dut (
    .wr_clk (wr_clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .wr_mask(wr_mask),
    .rd_clk (rd_clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  // Model: unknown until written, bit by bit under the mask
  logic        [Width-1:0] model          [Words];
  logic        [Width-1:0] written        [Words];
  realtime                 row_written    [Words];
  int unsigned             messages;
  int unsigned             reads_checked;
  int unsigned             reads_unknown;
  int unsigned             reads_disabled;
  int unsigned             reads_window;
  int unsigned             writes_masked;
  int unsigned             skipped;
  bit                      writing;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (messages < MaxMessages) begin
        $display("[%s] FAIL at %0t: %s", Name, $realtime, what);
      end
      messages++;
    end
  endfunction

  // A two-state simulator has no unknown values, so there these checks are
  // counted as skipped and the summary says so
  function automatic void check_unknown(bit unknown, string what);
`ifdef VERILATOR
    skipped++;
`else
    check(unknown, what);
`endif
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  initial begin
    for (int row = 0; row < Words; row++) begin
      row_written[row] = -1.0ns;
      written[row] = '0;
    end
  end

  // Writes: random rows, data and masks, driven after the falling edge
  always @(posedge wr_clk) begin
    if (wr_en === 1'b1) begin
      model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      written[wr_addr] |= wr_mask;
      row_written[wr_addr] = $realtime;
      if (wr_mask != '1) writes_masked++;
    end
  end

  always @(negedge wr_clk) begin
    if (writing) begin
      wr_en   <= $urandom_range(99) < 60;
      wr_addr <= AddrWidth'($urandom_range(Words - 1));
      wr_data <= random_word();
      wr_mask <= $urandom_range(1) ? '1 : random_word();
    end else begin
      wr_en <= 1'b0;
    end
  end

  // Reads: each edge is checked at the next falling edge of the read clock,
  // once every write near it has been seen
  logic                    read_edge_enable;
  logic    [AddrWidth-1:0] read_edge_addr;
  logic    [    Width-1:0] read_edge_expect;
  logic    [    Width-1:0] read_edge_written;
  realtime                 read_edge_time;
  bit                      read_edge_seen;

  always @(posedge rd_clk) begin
    read_edge_enable = rd_en;
    read_edge_addr = rd_addr;
    read_edge_expect = model[rd_addr];
    read_edge_written = written[rd_addr];
    read_edge_time = $realtime;
    read_edge_seen = 1'b1;
  end

  always @(negedge rd_clk) begin
    realtime distance;
    if (read_edge_seen) begin
      if (read_edge_enable !== 1'b1) begin
        check_unknown(rd_data === 'x, $sformatf(
                      "data 0x%h after a read edge without a read", rd_data));
        reads_disabled++;
      end else begin
        distance = row_written[read_edge_addr] - read_edge_time;
        if (distance < 0) distance = -distance;
        if (distance == 0) begin
          check_unknown($isunknown(rd_data), $sformatf(
                        "row %0d read at the edge that wrote it gave 0x%h", read_edge_addr, rd_data
                        ));
          reads_unknown++;
        end else if (distance <= Window) begin
          reads_window++;
        end else begin
`ifdef VERILATOR
          // Bits never written hold whatever the two-state start gave them
          check((rd_data & read_edge_written) == (read_edge_expect & read_edge_written), $sformatf(
                "row %0d read 0x%h, expected 0x%h", read_edge_addr, rd_data, read_edge_expect));
`else
          check(rd_data === read_edge_expect, $sformatf(
                "row %0d read 0x%h, expected 0x%h", read_edge_addr, rd_data, read_edge_expect));
`endif
          reads_checked++;
        end
      end
    end

    // Next read, sometimes of the row the writer is writing now. It is drawn
    // a little after the falling edge, once the writer's next row is out.
    #0.1ns;
    if (writing) begin
      rd_en <= $urandom_range(99) < 75;
      if ($urandom_range(99) < HitPercent) begin
        rd_addr <= wr_addr;
      end else begin
        rd_addr <= AddrWidth'($urandom_range(Words - 1));
      end
    end else begin
      rd_en <= 1'b0;
    end
  end

  initial begin
    done = 1'b0;
    writing = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (2) @(posedge wr_clk);
    writing = 1'b1;
    repeat (Operations) @(posedge wr_clk);
    writing = 1'b0;
    repeat (4) @(posedge rd_clk);
    check(reads_checked > Operations / 4, $sformatf("only %0d reads checked", reads_checked));
    check(reads_disabled > 0, "no read edge without a read");
    check(HitPercent == 0 || reads_unknown > 0, "no read of the row being written");
    if (skipped > 0) begin
      $display("[%s] %0d checks of unknown data skipped, the simulator is two-state", Name,
               skipped);
    end
    $display(
        "[%s] %0d reads checked, %0d of a row being written, %0d near a write, %0d without enable, %0d masked writes",
        Name, reads_checked, reads_unknown, reads_window, reads_disabled, writes_masked);
`ifdef ELT_ASAP7_MACROS
    $display("[%s] %0d bank(s) of %0d macro(s) of %0d rows side by side", Name, u_dut.Banks,
             u_dut.Columns, u_dut.MacroWords);
`endif
    done = 1'b1;
  end

endmodule
