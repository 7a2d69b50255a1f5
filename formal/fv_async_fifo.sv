// Proof harness of the register-file FIFO: two free clocks, two streams, free traffic
module fv_async_fifo (
    input logic            wr_clk,
    input logic            rd_clk,
    input logic            wr_ptr_rst_n,
    input logic            wr_rst_n,
    input logic            rd_rst_n,
    input logic [1:0]      wr_en,
    input logic [1:0][1:0] wr_data,
    input logic            pop_wanted,
    input logic            rd_req,
    input logic            rd_req_stream
);
  localparam int unsigned Depth = 4;
  localparam int unsigned Streams = 2;
  localparam int unsigned LevelWidth = $clog2(Depth) + 1;

  logic [Streams-1:0]                 wr_full;
  logic [Streams-1:0][LevelWidth-1:0] wr_level;
  logic [Streams-1:0]                 rd_valid;
  logic [Streams-1:0]                 rd_more;
  logic [Streams-1:0]                 rd_pop;
  logic                               rd_data_valid;
  logic                               rd_data_stream;
  logic [Streams-1:0][           1:0] rd_data;

  // The reader pops only the head on the read data, as the merger's reader does
  assign rd_pop[0] = pop_wanted && rd_data_valid && !rd_data_stream;
  assign rd_pop[1] = pop_wanted && rd_data_valid && rd_data_stream;

  // Port properties come from the bind file
  elt_async_fifo #(
      .data_t (logic [1:0]),
      .Depth  (Depth),
      .Streams(Streams)
  ) u_fifo (
      .*
  );

  // The core reset holds both sides at the start and is then released for
  // good, each side on an edge of its own clock. The port reset comes and
  // goes, on edges of the write clock only.
  logic [5:0] last;
  logic       started;
  logic       wr_clk_last;
  logic       rd_clk_last;
  logic       wr_rst_last;
  logic       ptr_rst_last;
  logic       rd_rst_last;

  fv_step_delay #(
      .Width(6)
  ) u_last (
      .d({1'b1, wr_clk, rd_clk, wr_rst_n, wr_ptr_rst_n, rd_rst_n}),
      .q(last)
  );
  assign {started, wr_clk_last, rd_clk_last, wr_rst_last, ptr_rst_last, rd_rst_last} = last;

  always @* begin
    if (!started) begin
      assume (!wr_ptr_rst_n);
      assume (!rd_rst_n);
      assume (!wr_rst_n);
    end else begin
      assume (!ptr_rst_last || wr_ptr_rst_n);
      assume (!rd_rst_last || rd_rst_n);
      if (wr_ptr_rst_n != ptr_rst_last) assume (wr_clk && !wr_clk_last);
      if (rd_rst_n != rd_rst_last) assume (rd_clk && !rd_clk_last);
      if (wr_rst_n != wr_rst_last) assume (wr_clk && !wr_clk_last);
      assume (wr_ptr_rst_n || !wr_rst_n);
    end
  end
endmodule
