// Asynchronous FIFO with Gray pointers and clock-gated entry writes
module elt_async_fifo #(
  parameter type data_t = logic [31:0],
  parameter int unsigned Depth = 16
) (
  // Write side: pointers reset by ptr_rst_n only, writes held off by wr_rst_n
  input  logic  wr_clk,
  input  logic  wr_ptr_rst_n,
  input  logic  wr_rst_n,
  input  logic  wr_en,
  input  data_t wr_data,
  output logic  wr_full,
  output logic  wr_empty,

  // Read side: head and the entry after it
  input  logic  rd_clk,
  input  logic  rd_rst_n,
  input  logic  rd_en,
  output logic  rd_valid,
  output data_t rd_data,
  output logic  rd_next_valid,
  output data_t rd_next_data
);

endmodule
