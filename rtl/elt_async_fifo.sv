// Asynchronous FIFO of one or two streams in two-clock register files
//
// Each stream has its own rows, its own write port and its own pair of Gray pointers, both
// cleared by the core reset only, so a reset of the write side alone never makes the two
// sides disagree. Every stream can take an entry in the same cycle, while one row is read
// a cycle: a stream's head row comes back on that stream's read data the cycle after the
// request, and the reader pops that head while it is there. The other stream's read data
// is then undefined.
module elt_async_fifo #(
    parameter type data_t = logic [31:0],
    parameter int unsigned Depth = 32,
    parameter int unsigned Streams = 2,
    localparam int unsigned LevelWidth = $clog2(Depth) + 1
) (
    // Write side: pointers reset by wr_ptr_rst_n only, writes held off by wr_rst_n
    input  logic                                wr_clk,
    input  logic                                wr_ptr_rst_n,
    input  logic                                wr_rst_n,
    input  logic  [Streams-1:0]                 wr_en,
    input  data_t [Streams-1:0]                 wr_data,
    output logic  [Streams-1:0]                 wr_full,
    output logic  [Streams-1:0][LevelWidth-1:0] wr_level,

    // Read side
    input  logic                rd_clk,
    input  logic                rd_rst_n,
    output logic  [Streams-1:0] rd_valid,
    output logic  [Streams-1:0] rd_more,
    input  logic  [Streams-1:0] rd_pop,
    input  logic                rd_req,
    input  logic                rd_req_stream,
    output logic                rd_data_valid,
    output logic                rd_data_stream,
    output data_t [Streams-1:0] rd_data
);

  localparam int unsigned RowWidth = $clog2(Depth);
  localparam int unsigned PtrWidth = RowWidth + 1;
  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned Stages = 2;

  typedef logic [PtrWidth-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrWidth-1] = gray[PtrWidth-1];
    for (int i = PtrWidth - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Pointers
  ptr_t [Streams-1:0] rd_bin_q;
  ptr_t [Streams-1:0] rd_gray_q;
  ptr_t [Streams-1:0] rd_bin_next;
  ptr_t [Streams-1:0] wr_bin_at_rd;
  ptr_t [Streams-1:0] wr_bin_q;
  ptr_t [Streams-1:0] wr_gray_q;
  ptr_t [Streams-1:0] rd_gray_at_wr;
  ptr_t [Streams-1:0] wr_gray_at_rd;
  logic [Streams-1:0] write_fire;

  assign write_fire = wr_en & ~wr_full & {Streams{wr_rst_n}};

  for (genvar s = 0; s < Streams; s++) begin : g_write_stream
    ptr_t wr_bin_next;
    ptr_t rd_bin_at_wr;

    assign wr_bin_next  = wr_bin_q[s] + ptr_t'(write_fire[s]);
    assign rd_bin_at_wr = gray_to_bin(rd_gray_at_wr[s]);

    // The Gray pointer follows the binary one a cycle late. It is published only once
    // the row is in the register file, because a read of a row at the edge that writes
    // it returns undefined data.
    always_ff @(posedge wr_clk or negedge wr_ptr_rst_n) begin
      if (!wr_ptr_rst_n) begin
        wr_bin_q[s]  <= '0;
        wr_gray_q[s] <= '0;
        wr_level[s]  <= '0;
      end else begin
        wr_bin_q[s]  <= wr_bin_next;
        wr_gray_q[s] <= bin_to_gray(wr_bin_q[s]);
        wr_level[s]  <= wr_bin_next - rd_bin_at_wr;
      end
    end

    // The level never exceeds the depth, so its top bit alone marks a full stream
    assign wr_full[s] = wr_level[s][PtrWidth-1];

    elt_sync_bit #(
        .Width (PtrWidth),
        .Stages(Stages)
    ) u_rd_ptr_sync (
        .clk  (wr_clk),
        .rst_n(wr_ptr_rst_n),
        .d    (rd_gray_q[s]),
        .q    (rd_gray_at_wr[s])
    );
  end

  // Read pointers
  logic rd_index;

  assign rd_index = Streams > 1 ? rd_req_stream : 1'b0;

  for (genvar s = 0; s < Streams; s++) begin : g_read_stream
    ptr_t fill;

    // The read side keeps its Gray pointer alone and decodes the binary one from it
    assign rd_bin_q[s]     = gray_to_bin(rd_gray_q[s]);
    assign rd_bin_next[s]  = rd_bin_q[s] + ptr_t'(rd_pop[s]);
    assign wr_bin_at_rd[s] = gray_to_bin(wr_gray_at_rd[s]);
    assign fill            = wr_bin_at_rd[s] - rd_bin_q[s];
    assign rd_valid[s]     = fill != '0;
    assign rd_more[s]      = fill > ptr_t'(1);

    always_ff @(posedge rd_clk or negedge rd_rst_n) begin
      if (!rd_rst_n) begin
        rd_gray_q[s] <= '0;
      end else begin
        rd_gray_q[s] <= bin_to_gray(rd_bin_next[s]);
      end
    end

    elt_sync_bit #(
        .Width (PtrWidth),
        .Stages(Stages)
    ) u_wr_ptr_sync (
        .clk  (rd_clk),
        .rst_n(rd_rst_n),
        .d    (wr_gray_q[s]),
        .q    (wr_gray_at_rd[s])
    );
  end

  // Head row request. The data is marked valid only when the requested row holds an
  // entry that the read side has seen published. A pop moves the head on, so the next
  // row must be the second entry, and the fill decides this ahead of the late pop.
  logic rd_fire;

  assign rd_fire = rd_req && (rd_pop[rd_index] ? rd_more[rd_index] : rd_valid[rd_index]);

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_data_valid  <= 1'b0;
      rd_data_stream <= 1'b0;
    end else begin
      rd_data_valid  <= rd_fire;
      rd_data_stream <= rd_index;
    end
  end

  // Storage: register files of their own for each stream, written independently and read
  // one stream a cycle. We split the row into columns of at most 46 bits, so that 32 rows
  // take the narrow macro. The 87-bit entry then fits two of them with 5 bits to spare,
  // where a wider row would take two 64-bit macros and leave a third of them unused.
  localparam int unsigned ColumnWidth = Width < 46 ? Width : 46;
  localparam int unsigned Columns = (Width + ColumnWidth - 1) / ColumnWidth;
  localparam int unsigned PaddedWidth = Columns * ColumnWidth;

  logic [Streams-1:0][PaddedWidth-1:0] stream_row;

  for (genvar s = 0; s < Streams; s++) begin : g_rows
    logic [PaddedWidth-1:0] padded_data;

    assign padded_data = PaddedWidth'(wr_data[s]);

    for (genvar c = 0; c < Columns; c++) begin : g_column
      elt_regfile #(
          .Words(Depth),
          .Width(ColumnWidth)
      ) u_rows (
          .wr_clk (wr_clk),
          .wr_en  (write_fire[s]),
          .wr_addr(wr_bin_q[s][RowWidth-1:0]),
          .wr_data(padded_data[c*ColumnWidth+:ColumnWidth]),
          .wr_mask({ColumnWidth{1'b1}}),
          .rd_clk (rd_clk),
          .rd_en  (rd_fire && rd_index == 1'(s)),
          .rd_addr(rd_bin_next[s][RowWidth-1:0]),
          .rd_data(stream_row[s][c*ColumnWidth+:ColumnWidth])
      );
    end

    assign rd_data[s] = data_t'(stream_row[s][Width-1:0]);

    if (PaddedWidth > Width) begin : g_padding
      logic unused_padding;

      assign unused_padding = ^stream_row[s][PaddedWidth-1:Width];
    end
  end

`ifndef SYNTHESIS
  if (Depth < 4 || (1 << RowWidth) != Depth) begin : g_bad_depth
    $error("elt_async_fifo depth must be a power of two, at least 4");
  end

  if (Streams < 1 || Streams > 2) begin : g_bad_streams
    $error("elt_async_fifo holds one or two streams");
  end

  for (genvar s = 0; s < Streams; s++) begin : g_check
    a_write_when_full :
    assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n)
        wr_en[s] && wr_rst_n |-> !wr_full[s])
    else $error("write to a full FIFO");

    a_pop_when_empty :
    assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop[s] |-> rd_valid[s])
    else $error("pop from an empty FIFO");

    a_pop_on_read_data :
    assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
        rd_pop[s] |-> rd_data_valid && rd_data_stream == 1'(s))
    else $error("pop of a head that is not on the read data");

    // Each attempt spans two edges with the pointer out of reset throughout, so
    // the first edge and a reset between two edges are never compared.
    a_wr_gray_one_bit :
    assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n) 1'b1 |=> $countones(
        wr_gray_q[s] ^ $past(wr_gray_q[s])
    ) <= 1)
    else $error("write Gray pointer changed more than one bit");

    a_rd_gray_one_bit :
    assert property (@(posedge rd_clk) disable iff (!rd_rst_n) 1'b1 |=> $countones(
        rd_gray_q[s] ^ $past(rd_gray_q[s])
    ) <= 1)
    else $error("read Gray pointer changed more than one bit");

  end
`endif

endmodule
