// Port properties of the handshake register
//
// A load is taken when src_load meets a free source. Each load must reach the
// destination as exactly one dst_update carrying its bundle, in order, and
// dst_data changes only with an update. The source may be free again one
// destination cycle before the update shows, so two loads can be pending. The
// checks start with the first load after both sides have left reset. Without
// a destination copy dst_data follows the source, so only the bundle carried
// by each update is checked.
module elt_sync_handshake_props #(
    parameter type data_t = logic [31:0],
    parameter bit HoldData = 1'b1
) (
    input logic  src_clk,
    input logic  src_rst_n,
    input logic  src_load,
    input data_t src_data,
    input logic  src_busy,
    input logic  dst_clk,
    input logic  dst_rst_n,
    input data_t dst_data,
    input logic  dst_update
);
  localparam int unsigned MaxPending = 2;

  // Loads taken and updates seen, and the bundles still to arrive
  logic        load_taken;
  logic        both_out_of_reset;
  logic        armed;
  logic  [1:0] loads;
  logic  [1:0] updates;
  logic  [1:0] pending;
  data_t       loaded            [2];
  data_t       expected;
  data_t       shown;
  logic        shown_valid;

  assign load_taken = src_load && !src_busy;
  assign both_out_of_reset = src_rst_n && dst_rst_n;
  assign pending = loads - updates;
  assign expected = loaded[updates[0]];

`ifndef FORMAL
  // A random start state is only cleared by a reset, so nothing is checked
  // before a clock edge has seen both sides in reset
  bit reset_seen = 1'b0;
  always @(posedge src_clk or posedge dst_clk) if (!both_out_of_reset) reset_seen <= 1'b1;
`endif

  always_ff @(posedge src_clk or negedge both_out_of_reset) begin
    if (!both_out_of_reset) begin
      armed <= 1'b0;
      loads <= '0;
    end else if (load_taken) begin
      armed <= 1'b1;
      loads <= loads + 1'b1;
    end
  end

  always_ff @(posedge src_clk) begin
    if (load_taken) loaded[loads[0]] <= src_data;
  end

  always_ff @(posedge dst_clk or negedge both_out_of_reset) begin
    if (!both_out_of_reset) begin
      updates     <= '0;
      shown_valid <= 1'b0;
    end else begin
      if (dst_update && armed) updates <= updates + 1'b1;
      shown       <= dst_data;
      shown_valid <= armed;
    end
  end

`ifdef FORMAL
  always @(posedge dst_clk) begin
    if (both_out_of_reset && armed) begin
      assert (!dst_update || pending != 0);
      assert (!dst_update || dst_data == expected);
      assert (!HoldData || !shown_valid || dst_update || dst_data == shown);
    end
  end

  always @(posedge src_clk) begin
    if (both_out_of_reset) begin
      assert (pending <= MaxPending);
      assert (!load_taken || pending < MaxPending);
    end
  end
`else
  a_update_after_load :
  assert property (@(posedge dst_clk) disable iff (!both_out_of_reset || !reset_seen)
                   armed && dst_update |-> pending != 0);
  a_update_in_order :
  assert property (@(posedge dst_clk) disable iff (!both_out_of_reset || !reset_seen)
                   armed && dst_update |-> dst_data == expected);
  a_no_torn_bundle :
  assert property (@(posedge dst_clk) disable iff (!both_out_of_reset || !reset_seen)
                   HoldData && armed && shown_valid && !dst_update |-> dst_data == shown);
  a_load_not_lost :
  assert property (@(posedge src_clk) disable iff (!both_out_of_reset || !reset_seen)
                   load_taken |-> pending < MaxPending);
`endif
endmodule
