// Proof harness of the handshake register: two free clocks, free loads
module fv_sync_handshake (
    input logic       src_clk,
    input logic       dst_clk,
    input logic       src_rst_n,
    input logic       dst_rst_n,
    input logic       src_load,
    input logic [2:0] src_data
);
  logic       src_busy;
  logic [2:0] dst_data;
  logic       dst_update;

  elt_sync_handshake #(
      .data_t    (logic [2:0]),
      .ResetValue(3'd5)
  ) u_handshake (
      .*
  );

  // The bind file's type parameter names the unit's own parameter, which the
  // proof's reader does not take in a bind, so the checks are placed here.
  elt_sync_handshake_props #(.data_t(logic [2:0])) u_props (.*);

  // Both resets hold at the start and are released for good, each on an edge
  // of its own clock
  logic [4:0] last;
  logic       started;
  logic       src_clk_last;
  logic       dst_clk_last;
  logic       src_rst_last;
  logic       dst_rst_last;

  fv_step_delay #(
      .Width(5)
  ) u_last (
      .d({1'b1, src_clk, dst_clk, src_rst_n, dst_rst_n}),
      .q(last)
  );
  assign {started, src_clk_last, dst_clk_last, src_rst_last, dst_rst_last} = last;

  // Loads start once the destination has run a few cycles out of reset
  localparam int unsigned SettleEdges = 15;
  logic [3:0] dst_edges;
  logic [3:0] src_edges;
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) dst_edges <= '0;
    else if (dst_edges != SettleEdges) dst_edges <= dst_edges + 1'b1;
  end
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) src_edges <= '0;
    else if (src_edges != SettleEdges && dst_edges == SettleEdges) src_edges <= src_edges + 1'b1;
  end

  // Source inputs change only with a rising source clock edge
  logic [3:0] src_inputs_last;
  fv_step_delay #(
      .Width(4)
  ) u_src_last (
      .d({src_load, src_data}),
      .q(src_inputs_last)
  );

  // The bundle stays put from a load until the source is free again
  logic load_last;
  always_ff @(posedge src_clk) load_last <= src_load && !src_busy;

  // Both resets hold for the first steps, while both clocks run, so that
  // flops with a synchronous reset are cleared as well
  localparam int unsigned ResetSteps = 6;
  logic [ResetSteps-1:0] early;
  fv_step_delay #(
      .Width(ResetSteps)
  ) u_early (
      .d({early[ResetSteps-2:0], 1'b1}),
      .q(early)
  );

  always @* begin
    if (!(src_clk && !src_clk_last)) assume ({src_load, src_data} == src_inputs_last);
    if (src_clk && !src_clk_last && (load_last || src_busy))
      assume (src_data == src_inputs_last[2:0]);
    if (src_edges != SettleEdges) assume (!src_load);
    // Loads only while the wrapper is free, its port rule
    if (src_clk && !src_clk_last && src_busy) assume (!src_load);
    if (!early[ResetSteps-1]) begin
      assume (!src_rst_n);
      assume (!dst_rst_n);
      assume (src_clk != src_clk_last);
      assume (dst_clk != dst_clk_last);
    end else begin
      assume (!src_rst_last || src_rst_n);
      assume (!dst_rst_last || dst_rst_n);
      if (src_rst_n != src_rst_last) assume (src_clk && !src_clk_last);
      if (dst_rst_n != dst_rst_last) assume (dst_clk && !dst_clk_last);
    end
  end
endmodule
