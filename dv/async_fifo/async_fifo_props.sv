// Port properties of the register-file FIFO: order, no loss, no duplicate
//
// Each stream has a reference array indexed by its count of accepted writes, so the head
// on the read data is compared with the entry written in the same position. The published
// write pointer must show a write only from the edge after it, once its row is stored.
// Under FORMAL the checks are immediate assertions, which the proof flow takes, and
// otherwise concurrent assertions.
module elt_async_fifo_props #(
    parameter int unsigned DataWidth = 32,
    parameter int unsigned Depth = 32,
    parameter int unsigned Streams = 2,
    localparam int unsigned PtrWidth = $clog2(Depth) + 1
) (
    input logic                              wr_clk,
    input logic                              wr_ptr_rst_n,
    input logic                              wr_rst_n,
    input logic [Streams-1:0]                wr_en,
    input logic [Streams-1:0][DataWidth-1:0] wr_data,
    input logic [Streams-1:0]                wr_full,
    input logic [Streams-1:0][ PtrWidth-1:0] wr_level,
    input logic [Streams-1:0][ PtrWidth-1:0] wr_published,
    input logic                              rd_clk,
    input logic                              rd_rst_n,
    input logic [Streams-1:0]                rd_valid,
    input logic [Streams-1:0]                rd_pop,
    input logic                              rd_data_valid,
    input logic                              rd_data_stream,
    input logic [Streams-1:0][DataWidth-1:0] rd_data
);
  // The data are plain bits here, because the proof's front end refuses a type
  // parameter handed over by a bind
  typedef logic [DataWidth-1:0] data_t;

  localparam int unsigned CountWidth = PtrWidth + 1;
  localparam int unsigned Slots = 2 ** PtrWidth;

  function automatic logic [PtrWidth-1:0] gray(logic [PtrWidth-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  logic [Streams-1:0][CountWidth-1:0] write_count;
  logic [Streams-1:0][CountWidth-1:0] stored_count;
  logic [Streams-1:0][CountWidth-1:0] read_count;
  logic [Streams-1:0][CountWidth-1:0] unread;
  logic [Streams-1:0]                 write_taken;
  logic                               rd_index;

  assign rd_index = Streams > 1 ? rd_data_stream : 1'b0;

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    data_t written[Slots];

    assign write_taken[s] = wr_en[s] && wr_rst_n && !wr_full[s];
    assign unread[s] = write_count[s] - read_count[s];

    // Writes accepted, and writes whose row an earlier edge has stored
    always_ff @(posedge wr_clk or negedge wr_ptr_rst_n) begin
      if (!wr_ptr_rst_n) begin
        write_count[s]  <= '0;
        stored_count[s] <= '0;
      end else begin
        write_count[s]  <= write_count[s] + CountWidth'(write_taken[s]);
        stored_count[s] <= write_count[s];
      end
    end

    always_ff @(posedge wr_clk) begin
      if (write_taken[s]) begin
        written[write_count[s][PtrWidth-1:0]] <= wr_data[s];
      end
    end

    always_ff @(posedge rd_clk or negedge wr_ptr_rst_n) begin
      if (!wr_ptr_rst_n) begin
        read_count[s] <= '0;
      end else if (rd_rst_n && rd_pop[s]) begin
        read_count[s] <= read_count[s] + 1'b1;
      end
    end

    data_t expected;

    assign expected = written[read_count[s][PtrWidth-1:0]];

`ifdef FORMAL
    always @(posedge wr_clk) begin
      if (wr_ptr_rst_n) begin
        assert (unread[s] <= Depth);
        assert (!write_taken[s] || unread[s] < Depth);
        assert (wr_level[s] <= Depth);
        assert (wr_level[s] >= unread[s]);
        assert (wr_published[s] == gray(stored_count[s][PtrWidth-1:0]));
      end
    end

    always @(posedge rd_clk) begin
      if (wr_ptr_rst_n && rd_rst_n) begin
        assert (!rd_valid[s] || unread[s] > 0);
        assert (!rd_pop[s] || unread[s] > 0);
        assert (!(rd_data_valid && rd_index == 1'(s)) || unread[s] > 0);
        assert (!(rd_data_valid && rd_index == 1'(s)) || rd_data[s] == expected);
      end
    end
`else
    // A random start state is only cleared by a reset, so nothing is checked
    // before a clock edge has seen the pointer reset
    bit reset_seen = 1'b0;
    always @(posedge wr_clk or posedge rd_clk) if (!wr_ptr_rst_n) reset_seen <= 1'b1;

    a_no_overflow :
    assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen)
        unread[s] <= Depth);
    a_no_write_when_full :
    assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen)
        write_taken[s] |-> unread[s] < Depth);
    a_level_range :
    assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen)
        wr_level[s] <= Depth);
    a_level_covers_unread :
    assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen)
        wr_level[s] >= unread[s]);
    a_published_after_store :
    assert property (@(posedge wr_clk) disable iff (!wr_ptr_rst_n || !reset_seen)
        wr_published[s] == gray(stored_count[s][PtrWidth-1:0]));

    a_valid_when_unread :
    assert property (@(posedge rd_clk) disable iff (!wr_ptr_rst_n || !rd_rst_n || !reset_seen)
        rd_valid[s] |-> unread[s] > 0);
    a_pop_when_unread :
    assert property (@(posedge rd_clk) disable iff (!wr_ptr_rst_n || !rd_rst_n || !reset_seen)
        rd_pop[s] |-> unread[s] > 0);
    a_head_in_order :
    assert property (@(posedge rd_clk) disable iff (!wr_ptr_rst_n || !rd_rst_n || !reset_seen)
        rd_data_valid && rd_index == 1'(s) |-> unread[s] > 0 && rd_data[s] == expected);
`endif
  end
endmodule
