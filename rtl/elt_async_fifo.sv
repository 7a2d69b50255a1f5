// Asynchronous FIFO with Gray pointers and clock-gated entry writes
//
// Both pointers are cleared only by the core reset, so that a reset of the
// write side alone never makes the two sides disagree on the fill. The port
// reset (wr_rst_n) only masks wr_en, and entries already written are still read.
// Each entry has its own clock gate in place of an enable multiplexer.
module elt_async_fifo #(
    parameter type data_t = logic [31:0],
    parameter int unsigned Depth = 16
) (
    // Write side: pointers reset by ptr_rst_n only, writes held off by wr_rst_n
    input logic wr_clk,
    input logic wr_ptr_rst_n,
    input logic wr_rst_n,
    input logic wr_en,
    input data_t wr_data,
    output logic wr_full,
    output logic wr_empty,
    output logic [$clog2(Depth):0] wr_level,

    // Read side: the head entry
    input  logic  rd_clk,
    input  logic  rd_rst_n,
    input  logic  rd_en,
    output logic  rd_valid,
    output data_t rd_data
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned PtrWidth = AddrWidth + 1;
  localparam int unsigned Stages = 2;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [AddrWidth-1:0] addr_t;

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
  ptr_t wr_bin_q;
  ptr_t wr_gray_q;
  ptr_t rd_bin_q;
  ptr_t rd_gray_q;
  ptr_t rd_gray_at_wr;
  ptr_t wr_gray_at_rd;

  // Write pointer
  ptr_t wr_bin_next;
  ptr_t wr_gray_next;
  logic write_fire;

  assign write_fire   = wr_en && wr_rst_n && !wr_full;
  assign wr_bin_next  = wr_bin_q + ptr_t'(write_fire);
  assign wr_gray_next = bin_to_gray(wr_bin_next);

  always_ff @(posedge wr_clk or negedge wr_ptr_rst_n) begin
    if (!wr_ptr_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
      wr_full   <= 1'b0;
      wr_empty  <= 1'b1;
      wr_level  <= '0;
    end else begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= wr_gray_next;
      wr_full   <= wr_gray_next == (rd_gray_at_wr ^ {2'b11, {(PtrWidth - 2) {1'b0}}});
      wr_empty  <= wr_gray_next == rd_gray_at_wr;
      wr_level  <= wr_bin_next - gray_to_bin(rd_gray_at_wr);
    end
  end

  elt_sync_bit #(
      .Width (PtrWidth),
      .Stages(Stages)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_ptr_rst_n),
      .d    (rd_gray_q),
      .q    (rd_gray_at_wr)
  );

  // Storage
  data_t entries[Depth];

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    logic  entry_clk;
    data_t entry_q;

    elt_clock_gate u_gate (
        .clk        (wr_clk),
        .enable     (write_fire && wr_bin_q[AddrWidth-1:0] == addr_t'(i)),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= wr_data;
    end

    assign entries[i] = entry_q;
  end

  // Read pointer
  ptr_t rd_bin_next;
  logic read_fire;

  assign read_fire   = rd_en && rd_valid;
  assign rd_bin_next = rd_bin_q + ptr_t'(read_fire);

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= bin_to_gray(rd_bin_next);
    end
  end

  // The head is valid straight from the synchronized pointer. Comparing the two Gray
  // pointers takes a few gates, and registering the result would add a core cycle to
  // every entry's crossing.
  assign rd_valid = wr_gray_at_rd != rd_gray_q;

  elt_sync_bit #(
      .Width (PtrWidth),
      .Stages(Stages)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (wr_gray_at_rd)
  );

  assign rd_data = entries[rd_bin_q[AddrWidth-1:0]];

`ifndef SYNTHESIS
  if (Depth < 4 || (1 << AddrWidth) != Depth) begin : g_bad_depth
    $error("elt_async_fifo depth must be a power of two, at least 4");
  end

  a_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n) wr_en && wr_rst_n |-> !wr_full)
  else $error("write to a full FIFO");

  a_pop_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_en |-> rd_valid)
  else $error("pop from an empty FIFO");

  // Each attempt spans two edges with the pointer out of reset throughout, so
  // the first edge and a reset between two edges are never compared.
  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n) 1'b1 |=> $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1)
  else $error("write Gray pointer changed more than one bit");

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) 1'b1 |=> $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1)
  else $error("read Gray pointer changed more than one bit");
`endif

endmodule
