// Handshake register for a quasi-static bundle
//
// The bundle is held in a source register and sampled by the destination only
// after the request toggle has passed the synchronizer, so the data lines need
// no synchronizer of their own. src_load must be given only while src_busy is
// low, because every load toggles the request. After a reset of the destination alone, it
// copies the source register once its request synchronizer has settled, with
// no dst_update, because nothing new was sent. A reset of the source alone
// can deliver ResetValue with one dst_update.
module elt_sync_handshake #(
  parameter type data_t = logic [31:0],
  parameter data_t ResetValue = '0,
  // Destination copy of the bundle
  parameter bit HoldData = 1'b1,
  // Bundle registers through clock gates
  parameter bit GateData = 1'b0
) (
  input  logic  src_clk,
  input  logic  src_rst_n,
  input  logic  src_load,
  input  data_t src_data,
  output logic  src_busy,
  input  logic  dst_clk,
  input  logic  dst_rst_n,
  output data_t dst_data,
  output logic  dst_update
);

  localparam int unsigned Stages = 2;

  // Source side
  data_t src_hold_q;
  logic  src_req_q;
  logic  src_ack;
  logic  dst_ack_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_q <= 1'b0;
    end else if (src_load) begin
      src_req_q <= ~src_req_q;
    end
  end

  if (GateData) begin : g_src_gated
    logic src_hold_clk;

    elt_clock_gate u_src_gate (
      .clk        (src_clk),
      .enable     (src_load),
      .test_enable(1'b0),
      .gated_clk  (src_hold_clk)
    );

    always_ff @(posedge src_hold_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        src_hold_q <= ResetValue;
      end else begin
        src_hold_q <= src_data;
      end
    end
  end else begin : g_src_enabled
    always_ff @(posedge src_clk or negedge src_rst_n) begin
      if (!src_rst_n) begin
        src_hold_q <= ResetValue;
      end else if (src_load) begin
        src_hold_q <= src_data;
      end
    end
  end

  elt_sync_bit #(
    .Width (1),
    .Stages(Stages)
  ) u_ack_sync (
    .clk  (src_clk),
    .rst_n(src_rst_n),
    .d    (dst_ack_q),
    .q    (src_ack)
  );

  assign src_busy = src_req_q ^ src_ack;

  // Destination side
  logic              dst_req;
  logic [Stages-1:0] dst_settle_q;
  logic              dst_primed_q;
  logic              dst_take;

  elt_sync_bit #(
    .Width (1),
    .Stages(Stages)
  ) u_req_sync (
    .clk  (dst_clk),
    .rst_n(dst_rst_n),
    .d    (src_req_q),
    .q    (dst_req)
  );

  assign dst_take = dst_primed_q ? dst_req ^ dst_ack_q : dst_settle_q[Stages-1];

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_settle_q <= '0;
      dst_primed_q <= 1'b0;
      dst_ack_q    <= 1'b0;
    end else begin
      dst_settle_q <= {dst_settle_q[Stages-2:0], 1'b1};
      if (dst_take) begin
        dst_primed_q <= 1'b1;
        dst_ack_q    <= dst_req;
      end
    end
  end

  if (HoldData) begin : g_hold
    always_ff @(posedge dst_clk or negedge dst_rst_n) begin
      if (!dst_rst_n) begin
        dst_update <= 1'b0;
      end else begin
        dst_update <= dst_primed_q && dst_take;
      end
    end

    // The copy holds the complement, so that it takes the source register's
    // inverted outputs and gives the bundle from its own, with no inverters
    data_t dst_data_n_q;

    assign dst_data = ~dst_data_n_q;

    if (GateData) begin : g_dst_gated
      logic dst_data_clk;

      elt_clock_gate u_dst_gate (
        .clk        (dst_clk),
        .enable     (dst_take),
        .test_enable(1'b0),
        .gated_clk  (dst_data_clk)
      );

      always_ff @(posedge dst_data_clk or negedge dst_rst_n) begin
        if (!dst_rst_n) begin
          dst_data_n_q <= ~ResetValue;
        end else begin
          dst_data_n_q <= ~src_hold_q;
        end
      end
    end else begin : g_dst_enabled
      always_ff @(posedge dst_clk or negedge dst_rst_n) begin
        if (!dst_rst_n) begin
          dst_data_n_q <= ~ResetValue;
        end else if (dst_take) begin
          dst_data_n_q <= ~src_hold_q;
        end
      end
    end
  end else begin : g_pass
    // The update rises in the take cycle, before the acknowledge leaves, so
    // the source register cannot change until the destination has captured
    // the bundle at the next edge. dst_data is only good with dst_update.
    assign dst_update = dst_primed_q && dst_take;
    assign dst_data   = src_hold_q;
  end

`ifndef SYNTHESIS
  a_load_while_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_load |-> !src_busy)
  else $error("src_load given while the previous transfer is in flight");

  if (HoldData) begin : g_hold_check
    a_data_with_update :
    assert property (@(posedge dst_clk) disable iff (!dst_rst_n) 1'b1 ##1 !$stable(
        dst_data
    ) |-> dst_update || !$past(
        dst_primed_q
    ))
    else $error("dst_data changed without dst_update");
  end
`endif

endmodule
