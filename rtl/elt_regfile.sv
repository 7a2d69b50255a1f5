// Two-port register file wrapper: one write port and one read port, each on
// its own clock
//
// A read returns the row in the cycle after the read enable, and the data is
// undefined after a read clock edge without a read. A read of a row at the
// edge that writes it returns undefined data. Contents are undefined at
// power-up and no reset reaches them. The write mask enables each bit.
module elt_regfile #(
  parameter int unsigned Words = 32,
  parameter int unsigned Width = 46
) (
  input logic                     wr_clk,
  input logic                     wr_en,
  input logic [$clog2(Words)-1:0] wr_addr,
  input logic [        Width-1:0] wr_data,
  input logic [        Width-1:0] wr_mask,

  input  logic                     rd_clk,
  input  logic                     rd_en,
  input  logic [$clog2(Words)-1:0] rd_addr,
  output logic [        Width-1:0] rd_data
);

  localparam int unsigned AddrWidth = $clog2(Words);

`ifdef ELT_ASAP7_MACROS
  // Macro shape: the one whose columns and banks take the least area, by the
  // macros' Liberty areas in thousandths of a square micron. Wider rows take
  // macros side by side, and more rows than one macro holds take banks.
  localparam int unsigned Shapes = 3;
  localparam int unsigned ShapeWords[Shapes] = '{32, 64, 128};
  localparam int unsigned ShapeWidth[Shapes] = '{46, 64, 64};
  localparam int unsigned ShapeArea[Shapes] = '{82_413, 229_324, 275_188};

  function automatic int unsigned shape_cost(int unsigned shape);
    return ((Width + ShapeWidth[shape] - 1) / ShapeWidth[shape]) *
        ((Words + ShapeWords[shape] - 1) / ShapeWords[shape]) * ShapeArea[shape];
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < Shapes; shape++) begin
      if (shape_cost(shape) < shape_cost(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = best_shape();
  localparam int unsigned MacroWords = ShapeWords[Shape];
  localparam int unsigned MacroWidth = ShapeWidth[Shape];
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Banks = (Words + MacroWords - 1) / MacroWords;
  localparam int unsigned BankWidth = Banks > 1 ? $clog2(Banks) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  logic [   PaddedWidth-1:0]                  padded_data;
  logic [   PaddedWidth-1:0]                  padded_mask;
  logic [         Banks-1:0][PaddedWidth-1:0] bank_rdata;
  logic [MacroAddrWidth-1:0]                  wr_row;
  logic [MacroAddrWidth-1:0]                  rd_row;
  logic [     BankWidth-1:0]                  wr_bank;
  logic [     BankWidth-1:0]                  rd_bank;
  logic [     BankWidth-1:0]                  rd_bank_q;

  assign padded_data = PaddedWidth'(wr_data);
  assign padded_mask = PaddedWidth'(wr_mask);
  assign wr_row = MacroAddrWidth'(wr_addr);
  assign rd_row = MacroAddrWidth'(rd_addr);

  if (Banks > 1) begin : g_bank_select
    assign wr_bank = wr_addr[AddrWidth-1-:BankWidth];
    assign rd_bank = rd_addr[AddrWidth-1-:BankWidth];
  end else begin : g_one_bank
    assign wr_bank = '0;
    assign rd_bank = '0;
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar c = 0; c < Columns; c++) begin : g_column
      if (Shape == 0) begin : g_32x46
        fakeregfile_32x46 u_macro (
          .wclk     (wr_clk),
          .wen_in   (wr_en && wr_bank == BankWidth'(b)),
          .waddr_in (wr_row),
          .wdata_in (padded_data[c*MacroWidth+:MacroWidth]),
          .wmask_in (padded_mask[c*MacroWidth+:MacroWidth]),
          .rclk     (rd_clk),
          .ren_in   (rd_en && rd_bank == BankWidth'(b)),
          .raddr_in (rd_row),
          .rdata_out(bank_rdata[b][c*MacroWidth+:MacroWidth])
        );
      end else if (Shape == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
          .wclk     (wr_clk),
          .wen_in   (wr_en && wr_bank == BankWidth'(b)),
          .waddr_in (wr_row),
          .wdata_in (padded_data[c*MacroWidth+:MacroWidth]),
          .wmask_in (padded_mask[c*MacroWidth+:MacroWidth]),
          .rclk     (rd_clk),
          .ren_in   (rd_en && rd_bank == BankWidth'(b)),
          .raddr_in (rd_row),
          .rdata_out(bank_rdata[b][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
          .wclk     (wr_clk),
          .wen_in   (wr_en && wr_bank == BankWidth'(b)),
          .waddr_in (wr_row),
          .wdata_in (padded_data[c*MacroWidth+:MacroWidth]),
          .wmask_in (padded_mask[c*MacroWidth+:MacroWidth]),
          .rclk     (rd_clk),
          .ren_in   (rd_en && rd_bank == BankWidth'(b)),
          .raddr_in (rd_row),
          .rdata_out(bank_rdata[b][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  // Bank of the read in flight
  if (Banks > 1) begin : g_read_bank
    always_ff @(posedge rd_clk) begin
      if (rd_en) begin
        rd_bank_q <= rd_bank;
      end
    end
  end else begin : g_no_read_bank
    assign rd_bank_q = '0;
  end

  assign rd_data = Width'(bank_rdata[rd_bank_q]);

`else
  // Behavioural array for lint, design checks and simulation without macros
  logic [Width-1:0] memory  [Words];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge wr_clk) begin
    if (wr_en) begin
      memory[wr_addr] <= (memory[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_en) begin
      rdata_q <= memory[rd_addr];
    end
  end

`ifdef SYNTHESIS
  assign rd_data = rdata_q;
`elsif FORMAL
  assign rd_data = rdata_q;
`else
  // In simulation the data goes unknown after an edge without a read, and a
  // read of the row written at the same edge returns unknown data, as the
  // macros give. Each port stamps its edges, and the read is judged from
  // the stamps once both ports have updated them. The last two writes are
  // kept, because a faster write clock can write again before the next read.
  realtime                 read_time_q;
  logic    [AddrWidth-1:0] read_addr_q;
  logic                    read_valid_q;
  realtime                 write_time_q [2];
  logic    [AddrWidth-1:0] write_addr_q [2];
  logic                    read_spoiled;

  always_ff @(posedge rd_clk) begin
    read_time_q  <= $realtime;
    read_addr_q  <= rd_addr;
    read_valid_q <= rd_en === 1'b1;
  end

  always_ff @(posedge wr_clk) begin
    if (wr_en === 1'b1) begin
      write_time_q[1] <= write_time_q[0];
      write_addr_q[1] <= write_addr_q[0];
      write_time_q[0] <= $realtime;
      write_addr_q[0] <= wr_addr;
    end
  end

  always_comb begin
    read_spoiled = read_valid_q !== 1'b1;
    for (int i = 0; i < 2; i++) begin
      if (write_time_q[i] == read_time_q && write_addr_q[i] === read_addr_q) begin
        read_spoiled = 1'b1;
      end
    end
  end

  assign rd_data = read_spoiled ? 'x : rdata_q;
`endif
`endif

`ifndef SYNTHESIS
`ifndef FORMAL
  if (Words < 2 || (1 << AddrWidth) != Words) begin : g_bad_words
    $error("elt_regfile rows must be a power of two");
  end

  a_write_known :
  assert property (@(posedge wr_clk) !$isunknown(wr_en) && (!wr_en || !$isunknown(wr_addr)))
  else $error("register file write with unknown enable or address");

  a_read_known :
  assert property (@(posedge rd_clk) !$isunknown(rd_en) && (!rd_en || !$isunknown(rd_addr)))
  else $error("register file read with unknown enable or address");
`endif
`endif

endmodule
