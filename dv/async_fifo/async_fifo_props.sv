// Port properties of the asynchronous FIFO: order, no loss, no duplicate
//
// A reference array indexed by the count of accepted writes holds every entry
// that has not been read, so each read is compared with the entry written in
// the same position. Under FORMAL the checks are immediate assertions, which
// the proof flow takes, and otherwise concurrent assertions.
module elt_async_fifo_props #(
    parameter type data_t = logic [31:0],
    parameter int unsigned Depth = 16
) (
    input logic wr_clk,
    input logic wr_ptr_rst_n,
    input logic wr_rst_n,
    input logic wr_en,
    input data_t wr_data,
    input logic wr_full,
    input logic wr_empty,
    input logic [$clog2(Depth):0] wr_level,
    input logic rd_clk,
    input logic rd_rst_n,
    input logic rd_en,
    input logic rd_valid,
    input data_t rd_data
);
  localparam int unsigned CountWidth = $clog2(Depth) + 2;
  localparam int unsigned Slots = 2 ** (CountWidth - 1);

  // Reference entries and counts, cleared with the pointers
  data_t                  written     [Slots];
  logic  [CountWidth-1:0] write_count;
  logic  [CountWidth-1:0] read_count;
  logic  [CountWidth-1:0] unread;
  logic                   write_taken;
  logic                   read_taken;

  assign write_taken = wr_en && wr_rst_n && !wr_full;
  assign read_taken = rd_en && rd_valid;
  assign unread = write_count - read_count;

  always_ff @(posedge wr_clk or negedge wr_ptr_rst_n) begin
    if (!wr_ptr_rst_n) begin
      write_count <= '0;
    end else if (write_taken) begin
      write_count <= write_count + 1'b1;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (write_taken) begin
      written[write_count[CountWidth-2:0]] <= wr_data;
    end
  end

  always_ff @(posedge rd_clk or negedge wr_ptr_rst_n) begin
    if (!wr_ptr_rst_n) begin
      read_count <= '0;
    end else if (rd_rst_n && read_taken) begin
      read_count <= read_count + 1'b1;
    end
  end

`ifndef FORMAL
  // A random start state is only cleared by a reset, so nothing is checked
  // before a clock edge has seen the pointer reset
  bit reset_seen = 1'b0;
  always @(posedge wr_clk or posedge rd_clk) if (!wr_ptr_rst_n) reset_seen <= 1'b1;
`endif

`ifdef FORMAL
  // Write side
  always @(posedge wr_clk) begin
    if (wr_ptr_rst_n) begin
      assert (unread <= Depth);
      assert (!write_taken || unread < Depth);
      assert (wr_level <= Depth);
      assert (wr_level >= unread);
      assert (wr_empty == (wr_level == 0));
    end
  end

  // Read side
  always @(posedge rd_clk) begin
    if (wr_ptr_rst_n && rd_rst_n) begin
      assert (!rd_valid || unread > 0);
      assert (!rd_valid || rd_data == written[read_count[CountWidth-2:0]]);
    end
  end
`else
  // Write side
  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen) unread <= Depth);
  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen) write_taken |-> unread < Depth);
  a_level_range :
  assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen) wr_level <= Depth);
  a_level_covers_unread :
  assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen) wr_level >= unread);
  a_empty_is_level_zero :
  assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen) wr_empty == (wr_level == 0));

  // Read side
  a_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!wr_ptr_rst_n || !rd_rst_n || !reset_seen) rd_valid |-> unread > 0);
  a_head_in_order :
  assert property (@(posedge rd_clk) disable iff (!wr_ptr_rst_n || !rd_rst_n || !reset_seen)
                   rd_valid |-> rd_data == written[read_count[CountWidth-2:0]]);
`endif
endmodule
